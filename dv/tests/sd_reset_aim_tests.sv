// Reset-aimed tests of sd_top

`timescale 1ns / 1ps

package sd_reset_aim_tests_pkg;

  import sd_tb_pkg::*;
  import sd_top_tests_pkg::*;
  import sd_ctrl_tests_pkg::*;
  import sd_control_tests_pkg::*;

  `include "sd_params.vh"
  `include "sd_regs.vh"
  `include "sd_bucket.vh"

  // Points a reset is aimed at
  typedef enum int {
    AIM_GEAR_LO_SETUP,
    AIM_GEAR_LO_ACCESS,
    AIM_GEAR_BETWEEN,
    AIM_GEAR_HI_SETUP,
    AIM_GEAR_HI_ACCESS,
    AIM_FREE_LO_SETUP,
    AIM_FREE_LO_ACCESS,
    AIM_FREE_BETWEEN,
    AIM_FREE_HI_SETUP,
    AIM_FREE_HI_ACCESS,
    AIM_CONFIG_ACCESS,
    AIM_WRITE_GAP,
    AIM_WRITE_GAP_STALLED,
    AIM_RESPONSES,
    AIM_RESPONSES_B_VALID,
    AIM_LINK_AW,
    AIM_LINK_W,
    AIM_LINK_B,
    AIM_KINDS
  } sd_aim_e;

  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    int        gap;
  } sd_load_op;

  class sd_reset_aim_tests extends sd_control_tests;
    sd_vif_t         spare;

    int              hits            [AIM_KINDS];
    int              release_checks;
    int              first_cycle_reads;
    int              lost_entries;
    int              bucket_bits_kept = -1;

    // configuration load cut by a reset
    sd_load_op       load_ops        [$];
    int              load_current;
    bit              load_stop;
    bit              load_running;
    int              cut_op;
    bit              cut_refused;

    // rising edges of clk since rst_n rose, -1 while it is low
    int              release_edges = -1;

    function new(sd_vif_t vif);
      super.new(vif);
    endfunction

    function bit has(string name);
      case (name)
        "reset_gear_load", "reset_write_gap", "reset_write_responses", "reset_link_write",
            "memory_w_ahead", "first_access_status", "first_access_config":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    task run(string name);
      if (name == "memory_w_ahead") begin
        memory_w_ahead();
        return;
      end
      top = new(vif);
      env = top.env;
      watch = new(vif);
      watch.run();
      build_map();
      case (name)
        "reset_gear_load":       reset_gear_load();
        "reset_write_gap":       reset_write_gap();
        "reset_write_responses": reset_write_responses();
        "reset_link_write":      reset_link_write();
        "first_access_status":   first_access_status();
        "first_access_config":   first_access_config();
        default:                 fail({"unknown test ", name});
      endcase
    endtask

    // ------------------------------------------------------------------
    // Checks around a reset

    // Runs from the last cycle in reset. In the first cycle out of reset
    // every output is still low, PREADY, RREADY and BREADY included, and an
    // access set up now is in its setup phase. From the third edge RREADY and
    // BREADY are high and an access phase ends without a wait state.
    task release_check(bit apb_first);
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) fail("rst_n low in the last cycle of reset");
      @(negedge vif.clk);
      if (vif.s_axis_tready || vif.pready || vif.m_axis_tvalid || vif.m_axi_arvalid ||
          vif.m_axi_awvalid || vif.m_axi_wvalid || vif.m_axi_rready || vif.m_axi_bready || vif.irq)
        fail($sformatf("output high in the first cycle after reset: tready %0d pready %0d m_axis_tvalid %0d arvalid %0d awvalid %0d wvalid %0d rready %0d bready %0d irq %0d",
                       vif.s_axis_tready, vif.pready, vif.m_axis_tvalid, vif.m_axi_arvalid,
                       vif.m_axi_awvalid, vif.m_axi_wvalid, vif.m_axi_rready, vif.m_axi_bready,
                       vif.irq));
      if (apb_first) begin
        if (!vif.psel || vif.penable) fail("first register access not in its setup phase in the first cycle after reset");
        first_cycle_reads++;
      end
      @(negedge vif.clk);
      if (!vif.m_axi_rready || !vif.m_axi_bready)
        fail($sformatf("RREADY %0d BREADY %0d after the third edge", vif.m_axi_rready, vif.m_axi_bready));
      if (vif.psel && vif.penable && !vif.pready) fail("PREADY low in the access phase after the third edge");
      release_checks++;
    endtask

    // The index image after a reset holds every digest whose NEW record was
    // delivered, under its locator. Entries whose record the reset lost are
    // counted.
    task check_index_image(string when);
      bit found[string];
      int entries = 0;
      int lost = 0;
      for (int home = 0; home < (1 << env.cfg.bucket_bits); home++) begin
        longint unsigned bucket = env.cfg.index_base + 128 * longint'(home);
        for (int hop = 0; hop < 256 && bucket != 0; hop++) begin
          longint unsigned control = env.mem.read64(bucket + SD_BKT_CONTROL_OFFSET);
          for (int e = 0; e < int'(control[SD_BKT_COUNT_LSB+:SD_BKT_COUNT_W]) && e < 3; e++) begin
            bit [255:0] digest;
            longint unsigned locator = env.mem.read64(bucket + SD_BKT_LOCATOR_OFFSET + 8 * e);
            string key;
            for (int w = 0; w < 4; w++)
              digest[64*w+:64] = env.mem.read64(bucket + SD_BKT_DIGEST_BYTES * e + 8 * w);
            key = hex256(digest);
            entries++;
            found[key] = 1;
            if (env.sb.book.exists(key) && env.sb.book[key].news > 0) begin
              if (env.sb.book[key].locator != locator)
                fail($sformatf("%s: digest %s stored with locator %016h, its NEW record gave %016h", when,
                               digest_text(digest), locator, env.sb.book[key].locator));
            end else lost++;
          end
          bucket = control & 64'h0000_FFFF_FFFF_FF80;
        end
      end
      foreach (env.sb.book[key])
        if (env.sb.book[key].news > 0 && !found.exists(key))
          fail($sformatf("%s: digest %s reported NEW before the reset is not in memory", when,
                         digest_text(env.sb.book[key].digest)));
      lost_entries += lost;
      note($sformatf("%s: index holds %0d entries, %0d without a delivered NEW record", when, entries, lost));
    endtask

    // A FREE_PUSH_HI write of 0 pushes the held low word. With the word
    // cleared by the reset that is address 0, which must be refused. A cut
    // FREE_PUSH_LO write that took effect would show here.
    task free_word_check(string when);
      bit slverr;
      bit [31:0] level;
      env.apb.write(SD_REG_FREE_PUSH_HI, 0, slverr);
      if (!slverr) fail($sformatf("%s: FREE_PUSH_HI of 0 accepted, so the reset left a low word held", when));
      env.apb.read_ok(SD_REG_FREE_LEVEL, level);
      if (level != shadow[SD_REG_FREE_LEVEL])
        fail($sformatf("%s: FREE_LEVEL %0d, expected %0d", when, level, shadow[SD_REG_FREE_LEVEL]));
    endtask

    // Reset at the current point, then the checks that follow every reset.
    // A write that the reset cut in a load still ends after the release, so
    // the first read follows it, and its outcome goes into the expected
    // register values.
    task aimed_reset(int round, int length, bit apb_cut, string label);
      byte unsigned data[];
      bit [31:0] value;
      bit slverr;
      int s = $urandom_range(15, 0);
      longint quiet_before = watch.quiet_cycles;
      int checks_before = release_checks;

      note($sformatf("round %0d: reset of %0d cycles at cycle %0d, %s, after %0d records", round, length,
                     vif.cycle, label, env.sink.records_taken));
      reset_now(length);
      fork
        release_check(!apb_cut);
      join_none
      top.fill_with_repeats(data, top.scaled(16 * 1024));
      env.source.send(s, top.make_instance(data, sd_seg_policy::mixed()));
      env.sink.ready_percent = 100;
      env.sink.stall_percent = 0;
      watch.clear();
      watch.stray_watch = 1;
      if (!apb_cut) begin
        env.apb.read(SD_REG_ID, value, slverr);
        if (slverr || value != (SD_ID_VALUE | 32'(env.gear_build)))
          fail($sformatf("ID read in the first cycle after reset: %08h, PSLVERR %0d", value, slverr));
      end
      while (env.apb.busy || load_running) @(posedge vif.clk);
      if (release_checks == checks_before) fail("release checks did not finish");
      if (watch.quiet_cycles - quiet_before < 2)
        fail($sformatf("only %0d cycles of the reset were checked", watch.quiet_cycles - quiet_before));
      shadow_reset();
      cut_outcome(round);
      check_registers($sformatf("round %0d after reset", round));
      free_word_check($sformatf("round %0d", round));
      check_first_beat(s, 150);
      watch.stray_watch = 0;
      check_index_image($sformatf("round %0d", round));
    endtask

    function int reset_length(int pick);
      case (pick % 3)
        0: return 0;
        1: return 1;
        default: return $urandom_range(30, 2);
      endcase
    endfunction

    // ------------------------------------------------------------------
    // Traffic

    task send_traffic(int streams, int bytes_max);
      for (int k = 0; k < streams; k++) begin
        byte unsigned data[];
        top.fill_with_repeats(data, $urandom_range(bytes_max, bytes_max / 4));
        env.source.send($urandom_range(15, 0), top.make_instance(data, sd_seg_policy::random_policy()));
      end
    endtask

    function bit traffic_aim(sd_aim_e aim, output string state);
      sd_axi_memory m = env.mem;
      bit only_responses = m.reads.size() == 0 && !vif.m_axi_arvalid && !vif.m_axi_awvalid &&
                           !vif.m_axi_wvalid && m.writes_data.size() == 0 && m.held_data.size() == 0 &&
                           m.responses.size() > 0;
      bit link_response = 0;
      bit link_waiting = 0;
      bit gap = m.writes_data.size() > 0 && m.writes_data[0].beat == 0 &&
                m.writes_data[0].len == int'(SD_BKT_BURST_LEN) && m.held_data.size() == 0;
      bit hit;
      foreach (m.responses[i]) if (m.responses[i].len == 0) link_response = 1;
      foreach (m.writes_data[i]) if (m.writes_data[i].len == 0 && m.writes_data[i].beat == 0) link_waiting = 1;
      case (aim)
        AIM_WRITE_GAP:         hit = gap && !vif.m_axi_wvalid;
        AIM_WRITE_GAP_STALLED: hit = gap && vif.m_axi_wvalid;
        AIM_RESPONSES:         hit = only_responses && !vif.m_axi_bvalid;
        AIM_RESPONSES_B_VALID: hit = only_responses && vif.m_axi_bvalid;
        AIM_LINK_AW:           hit = vif.m_axi_awvalid && vif.m_axi_awlen == 0;
        AIM_LINK_W:            hit = link_waiting;
        AIM_LINK_B:            hit = link_response;
        default:               hit = 0;
      endcase
      state = $sformatf("%0d reads, %0d writes waiting for data, %0d responses, AW %0d (AWLEN %0d) W %0d B %0d, next W burst beat %0d of %0d",
                        m.reads.size(), m.writes_data.size(), m.responses.size(), vif.m_axi_awvalid,
                        vif.m_axi_awlen, vif.m_axi_wvalid, vif.m_axi_bvalid,
                        m.writes_data.size() > 0 ? m.writes_data[0].beat : -1,
                        m.writes_data.size() > 0 ? m.writes_data[0].len + 1 : 0);
      return hit;
    endfunction

    // Each round: traffic until the aim point, reset there, the checks
    // after reset, then a cleared index and new traffic checked end to end.
    // Every other round keeps INDEX_BASE, so a stale hazard on an old bucket
    // address would stall the new probes.
    task traffic_rounds(sd_cfg c, sd_aim_e aims[$], int bytes);
      int lengths[$];
      foreach (aims[i]) lengths.push_back(i);
      lengths.shuffle();
      aims.shuffle();
      foreach (aims[round]) begin
        sd_aim_e aim = aims[round];
        longint start;
        string state;

        send_traffic(6, bytes);
        cycles($urandom_range(4000, 300));
        start = vif.cycle;
        forever begin
          @(posedge vif.clk);
          #3;
          if (!env.apb.busy && !env.free_lock && traffic_aim(aim, state)) break;
          if (!env.source.busy()) send_traffic(4, bytes);
          if (vif.cycle - start > 300000)
            fail($sformatf("round %0d: %s not reached in 300000 cycles, %s", round, aim.name(), state));
        end
        hits[aim]++;
        cut_op = -1;
        aimed_reset(round, reset_length(lengths[round]), 0, {aim.name(), ", ", state});

        if (round % 2 == 0) c.randomize_index();
        else c.locator_next = random64() >> 2;
        if (bucket_bits_kept >= 0) c.bucket_bits = bucket_bits_kept;
        env.configure(c);
        send_traffic(4, bytes);
        env.wait_drained();
        round_checks();
      end
    endtask

    function void report_hits();
      string text = "";
      for (int k = 0; k < AIM_KINDS; k++) begin
        sd_aim_e aim = sd_aim_e'(k);
        if (hits[k] > 0) text = {text, $sformatf(" %s %0d", aim.name(), hits[k])};
      end
      note($sformatf("resets at:%s, %0d release checks, %0d first reads in the first cycle, %0d index entries left without their NEW record",
                     text, release_checks, first_cycle_reads, lost_entries));
    endfunction

    function void require_hits(sd_aim_e aim, int minimum);
      if (hits[aim] < minimum) fail($sformatf("%0d resets at %s, at least %0d needed", hits[aim], aim.name(), minimum));
    endfunction

    // ------------------------------------------------------------------
    // reset_write_gap

    // The reset comes after the AW of a bucket write was taken and before
    // its first W beat, either before the block presents the beat or while
    // WREADY, held low for up to 60 cycles at a time, stalls it.
    task reset_write_gap();
      sd_cfg c = new();
      sd_aim_e aims[$];
      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(5, 3);
      c.chain_limit = 32;
      top.busy_memory();
      env.mem.ready_mode[2] = READY_STRETCH;
      env.mem.stretch_low_max = 60;
      env.mem.stretch_high_max = 10;
      top.random_backpressure();
      env.source.max_burst = 8;
      top.bring_up(c);
      repeat (3) begin
        aims.push_back(AIM_WRITE_GAP);
        aims.push_back(AIM_WRITE_GAP_STALLED);
      end
      traffic_rounds(c, aims, top.scaled(24 * 1024));
      report_hits();
      require_hits(AIM_WRITE_GAP, 3);
      require_hits(AIM_WRITE_GAP_STALLED, 3);
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // reset_write_responses

    // Reads return within 60 cycles and write responses take 300 to 1,500,
    // so between chunks only write responses are open.
    task reset_write_responses();
      sd_cfg c = new();
      sd_aim_e aims[$];
      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      env.mem.read_latency_min = 10;
      env.mem.read_latency_max = 60;
      env.mem.write_latency_min = 300;
      env.mem.write_latency_max = 1500;
      top.random_backpressure();
      top.bring_up(c);
      repeat (3) begin
        aims.push_back(AIM_RESPONSES);
        aims.push_back(AIM_RESPONSES_B_VALID);
      end
      traffic_rounds(c, aims, top.scaled(24 * 1024));
      report_hits();
      require_hits(AIM_RESPONSES, 3);
      require_hits(AIM_RESPONSES_B_VALID, 3);
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // reset_link_write

    // Four to eight home buckets, so every third insert of a bucket spills
    // and a link write follows. W ready stretches and write responses are
    // slow, so the link waits at AW, at W and for its response.
    task reset_link_write();
      sd_cfg c = new();
      sd_aim_e aims[$];
      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(3, 2);
      c.chain_limit = 64;
      bucket_bits_kept = c.bucket_bits;
      top.busy_memory();
      env.mem.write_latency_min = 100;
      env.mem.write_latency_max = 800;
      env.mem.ready_mode[2] = READY_STRETCH;
      env.mem.stretch_low_max = 40;
      env.mem.stretch_high_max = 10;
      top.random_backpressure();
      env.source.max_burst = 8;
      top.bring_up(c);
      repeat (2) begin
        aims.push_back(AIM_LINK_AW);
        aims.push_back(AIM_LINK_W);
        aims.push_back(AIM_LINK_B);
      end
      traffic_rounds(c, aims, top.scaled(24 * 1024));
      report_hits();
      require_hits(AIM_LINK_AW, 2);
      require_hits(AIM_LINK_W, 2);
      require_hits(AIM_LINK_B, 2);
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // reset_gear_load

    function void add_load(bit [11:0] addr, bit [31:0] data);
      sd_load_op op;
      op.addr = addr;
      op.data = data;
      op.gap = $urandom_range(2, 0);
      load_ops.push_back(op);
    endfunction

    // The writes software makes before ENABLE: sizes, masks, in the Gear
    // build the whole table, the index registers and free-list pushes.
    function void build_load(sd_cfg c, int pushes);
      longint unsigned free_addr = c.index_base + (longint'(1) << c.bucket_bits) * 128 + 128 * 64;
      load_ops.delete();
      add_load(SD_REG_MIN_SIZE, c.min_size);
      add_load(SD_REG_AVG_SIZE, c.avg_size);
      add_load(SD_REG_MAX_SIZE, c.max_size);
      add_load(SD_REG_MASK_STRICT_LO, c.mask_strict[31:0]);
      add_load(SD_REG_MASK_STRICT_HI, c.mask_strict[63:32]);
      add_load(SD_REG_MASK_LOOSE_LO, c.mask_loose[31:0]);
      add_load(SD_REG_MASK_LOOSE_HI, c.mask_loose[63:32]);
      if (env.gear_build) begin
        add_load(SD_REG_GEAR_INDEX, 0);
        for (int i = 0; i < SD_GEAR_ENTRIES; i++) begin
          longint unsigned word = random64();
          add_load(SD_REG_GEAR_DATA_LO, word[31:0]);
          add_load(SD_REG_GEAR_DATA_HI, word[63:32]);
        end
      end
      add_load(SD_REG_INDEX_BASE_LO, c.index_base[31:0]);
      add_load(SD_REG_INDEX_BASE_HI, c.index_base[63:32]);
      add_load(SD_REG_BUCKETS, c.bucket_bits);
      add_load(SD_REG_CHAIN_LIMIT, c.chain_limit);
      add_load(SD_REG_LOCATOR_NEXT_LO, c.locator_next[31:0]);
      add_load(SD_REG_LOCATOR_NEXT_HI, c.locator_next[63:32]);
      for (int k = 0; k < pushes; k++) begin
        add_load(SD_REG_FREE_PUSH_LO, free_addr[31:0]);
        add_load(SD_REG_FREE_PUSH_HI, {16'h0, free_addr[47:32]});
        free_addr += 128;
      end
    endfunction

    // One write of the load. The bench stops before the setup phase once
    // the reset has come, and an access already under way runs to its end.
    task load_one(int index, output bit started, output bit refused);
      sd_load_op op = load_ops[index];
      started = 0;
      refused = 0;
      while (env.apb.busy) @(posedge vif.clk);
      env.apb.busy = 1;
      load_current = index;
      for (int g = 0; g <= op.gap && !load_stop; g++) begin
        @(posedge vif.clk);
        #1;
      end
      if (!load_stop) begin
        started = 1;
        vif.psel = 1'b1;
        vif.penable = 1'b0;
        vif.pwrite = 1'b1;
        vif.paddr = op.addr;
        vif.pwdata = op.data;
        vif.pstrb = 4'hF;
        vif.pprot = 3'($urandom);
        @(posedge vif.clk);
        #1;
        vif.penable = 1'b1;
        forever begin
          @(negedge vif.clk);
          if (vif.pready) begin
            refused = vif.pslverr;
            break;
          end
          @(posedge vif.clk);
          #1;
        end
        @(posedge vif.clk);
        #1;
      end
      env.apb.idle();
      env.apb.busy = 0;
    endtask

    // A push into a full list is refused before the reset, which does not
    // matter here, because the reset empties the list.
    task run_load();
      load_running = 1;
      cut_op = -1;
      foreach (load_ops[i]) begin
        bit started, refused;
        load_one(i, started, refused);
        if (load_stop) begin
          if (started) begin
            cut_op = i;
            cut_refused = refused;
          end
          break;
        end
        if (refused && load_ops[i].addr != SD_REG_FREE_PUSH_HI)
          fail($sformatf("load write of %08h to %03h refused before the reset", load_ops[i].data,
                         load_ops[i].addr));
      end
      load_running = 0;
    endtask

    // Index of the n-th load write to an address
    function int find_op(bit [11:0] addr, int nth);
      int seen = 0;
      foreach (load_ops[i])
        if (load_ops[i].addr == addr) begin
          if (seen == nth) return i;
          seen++;
        end
      return -1;
    endfunction

    function int aim_target(sd_aim_e aim);
      int entry = $urandom_range(SD_GEAR_ENTRIES - 1, 0);
      int push = $urandom_range(5, 0);
      int configs[$];
      case (aim)
        AIM_GEAR_LO_SETUP, AIM_GEAR_LO_ACCESS: return find_op(SD_REG_GEAR_DATA_LO, entry);
        AIM_GEAR_BETWEEN, AIM_GEAR_HI_SETUP, AIM_GEAR_HI_ACCESS: return find_op(SD_REG_GEAR_DATA_HI, entry);
        AIM_FREE_LO_SETUP, AIM_FREE_LO_ACCESS: return find_op(SD_REG_FREE_PUSH_LO, push);
        AIM_FREE_BETWEEN, AIM_FREE_HI_SETUP, AIM_FREE_HI_ACCESS: return find_op(SD_REG_FREE_PUSH_HI, push);
        default: begin
          // only a value that differs from the reset value shows a lost refusal
          foreach (load_ops[i]) begin
            sd_reg_info r = find(load_ops[i].addr);
            if (r != null && r.access == ACCESS_RW && load_ops[i].data != r.reset_value) configs.push_back(i);
          end
          if (configs.size() == 0) fail("no configuration write in the load differs from its reset value");
          return configs[$urandom % configs.size()];
        end
      endcase
    endfunction

    function bit load_aim(sd_aim_e aim, int target);
      if (load_current != target) return 0;
      case (aim)
        AIM_GEAR_LO_SETUP, AIM_GEAR_HI_SETUP, AIM_FREE_LO_SETUP, AIM_FREE_HI_SETUP:
        return vif.psel && !vif.penable;
        AIM_GEAR_BETWEEN, AIM_FREE_BETWEEN: return !vif.psel;
        default: return vif.psel && vif.penable;
      endcase
    endfunction

    // A write cut by the reset, in its setup or its access phase, must end
    // with PSLVERR once PREADY rises. That it had no effect shows in the
    // register reads after the reset (GEAR_INDEX and FREE_LEVEL included),
    // in the held FREE_PUSH_LO word and in the low word of the first table
    // entry loaded after it.
    function void cut_outcome(int round);
      sd_load_op op;
      if (cut_op < 0) return;
      op = load_ops[cut_op];
      note($sformatf("round %0d: write of %08h to %03h cut by the reset ended with PSLVERR %0d", round,
                     op.data, op.addr, cut_refused));
      if (!cut_refused)
        fail($sformatf("round %0d: write of %08h to %03h cut by the reset completed without PSLVERR", round,
                       op.data, op.addr));
    endfunction

    // Configuration after a reset in a load. The first table write is a
    // GEAR_DATA_HI with no GEAR_DATA_LO since the reset, so its entry takes
    // the low word 0 that the reset left, and a cut GEAR_DATA_LO write that
    // took effect would change the chunks after it. The other 255 entries
    // follow from the next index on, wrapping past 255.
    task configure_after_load(sd_cfg c);
      bit [31:0] value;
      longint unsigned word;
      int first;
      env.cfg = c;
      note(c.describe());
      env.apb.write_ok(SD_REG_CTRL, 0);
      env.wait_idle();
      sd_model_reset(env.gear_build);
      env.write_sizes(c.min_size, c.avg_size, c.max_size);
      env.apb.write64(SD_REG_MASK_STRICT_LO, c.mask_strict);
      env.apb.write64(SD_REG_MASK_LOOSE_LO, c.mask_loose);
      sd_model_config(c.min_size, c.avg_size, c.max_size, c.mask_strict, c.mask_loose);
      if (env.gear_build) begin
        env.apb.read_ok(SD_REG_GEAR_INDEX, value);
        first = int'(value);
        word = {$urandom, 32'h0};
        env.apb.write_ok(SD_REG_GEAR_DATA_HI, word[63:32]);
        env.gear_table[first] = word;
        sd_model_gear_write(first, word);
        for (int k = 1; k < SD_GEAR_ENTRIES; k++) begin
          int entry = (first + k) % SD_GEAR_ENTRIES;
          word = random64();
          env.apb.write_ok(SD_REG_GEAR_DATA_LO, word[31:0]);
          env.apb.write_ok(SD_REG_GEAR_DATA_HI, word[63:32]);
          env.gear_table[entry] = word;
          sd_model_gear_write(entry, word);
        end
        expect_reg(SD_REG_GEAR_INDEX, 32'(first), "GEAR_INDEX after 256 table writes");
      end else env.apb.write_refused(SD_REG_GEAR_INDEX, 0);

      env.setup_index();
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h7);
      env.apb.write_ok(SD_REG_CTRL, 32'h1);
      env.apb.read_ok(SD_REG_STATUS, value);
      if (!value[SD_STATUS_ENABLED]) fail($sformatf("STATUS.ENABLED clear after enable (%08h)", value));
    endtask

    // Traffic runs and drains, ENABLE is cleared and a beat waits at the
    // input, and software reloads the configuration. The reset comes at a
    // chosen phase of one GEAR_DATA or FREE_PUSH write, or of another
    // configuration write. In the Rabin build the Gear window is unmapped,
    // so the aims are the FREE_PUSH pairs and the other configuration
    // writes, which both builds load after every reset.
    task reset_gear_load();
      sd_cfg c = new();
      sd_aim_e aims[$];
      int lengths[$];
      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      top.random_backpressure();
      top.bring_up(c);
      if (env.gear_build) begin
        aims = '{AIM_GEAR_LO_SETUP, AIM_GEAR_LO_ACCESS, AIM_GEAR_BETWEEN, AIM_GEAR_HI_SETUP,
                 AIM_GEAR_HI_ACCESS, AIM_FREE_BETWEEN};
      end else begin
        aims = '{AIM_FREE_LO_SETUP, AIM_FREE_LO_ACCESS, AIM_FREE_BETWEEN, AIM_FREE_HI_SETUP,
                 AIM_FREE_HI_ACCESS, AIM_CONFIG_ACCESS};
      end
      aims.shuffle();
      foreach (aims[i]) lengths.push_back(i);
      lengths.shuffle();

      foreach (aims[round]) begin
        sd_aim_e aim = aims[round];
        sd_cfg next;
        int target;
        int s = $urandom_range(15, 0);
        longint start;
        bit apb_cut;
        byte unsigned data[];

        // The free-list refill is stopped and let finish first, because a
        // refill that pushes on after the reset would fill the list and
        // change the held FREE_PUSH_LO word.
        send_traffic(4, top.scaled(24 * 1024));
        env.wait_drained();
        env.cfg.free_refill = 0;
        env.apb.write_ok(SD_REG_CTRL, 0);
        env.wait_idle();
        cycles(600);
        while (env.free_lock || env.apb.busy) @(posedge vif.clk);
        top.fill_random(data, 4096);
        env.source.send(s, top.make_instance(data, sd_seg_policy::full()));

        next = new();
        top.small_chunks(next);
        next.randomize_index();
        build_load(next, 6);
        target = aim_target(aim);
        load_stop = 0;
        load_current = -1;
        fork
          run_load();
        join_none
        start = vif.cycle;
        forever begin
          @(posedge vif.clk);
          #3;
          if (load_aim(aim, target)) break;
          if (!load_running || vif.cycle - start > 100000)
            fail($sformatf("round %0d: %s at write %0d of the load never reached", round, aim.name(), target));
        end
        load_stop = 1;
        hits[aim]++;
        apb_cut = aim != AIM_GEAR_BETWEEN && aim != AIM_FREE_BETWEEN;
        aimed_reset(round, reset_length(lengths[round]), apb_cut,
                    $sformatf("%s, write %0d of %0d (%03h)", aim.name(), target, load_ops.size(),
                              load_ops[target].addr));
        if (apb_cut && cut_op != target)
          fail($sformatf("round %0d: the reset cut write %0d, aimed at %0d", round, cut_op, target));

        next.randomize_index();
        configure_after_load(next);
        send_traffic(4, top.scaled(24 * 1024));
        env.wait_drained();
        round_checks();
      end
      report_hits();
      foreach (aims[i]) require_hits(aims[i], 1);
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // first_access_status, first_access_config

    task follow_release();
      fork
        forever begin
          @(vif.rst_n);
          release_edges = vif.rst_n === 1'b1 ? 0 : -1;
        end
        forever begin
          @(posedge vif.clk);
          if (vif.rst_n === 1'b1 && release_edges >= 0 && release_edges < 100) release_edges++;
        end
      join_none
    endtask

    // The first valid transfer after reset. The logic leaves reset at edge 2
    // after rst_n rose and PREADY rises at edge 3, so the setup phase is in
    // the cycle ending at edge 3 and the access phase in the one ending at
    // edge 4. The ports are checked at each of those cycles, so an access
    // that slips by a cycle fails here rather than passing late.
    task first_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                      output bit slverr);
      if (release_edges != 1 || env.apb.busy)
        fail($sformatf("first access started %0d edges after rst_n rose, APB busy %0d", release_edges,
                       env.apb.busy));
      fork
        env.apb.access(write, addr, wdata, write ? 4'hF : 4'h0, rdata, slverr);
        begin
          @(negedge vif.clk);
          if (release_edges != 1 || vif.psel)
            fail($sformatf("PSEL %0d in the cycle ending at edge %0d", vif.psel, release_edges + 1));
          @(negedge vif.clk);
          if (release_edges != 2 || !vif.psel || vif.penable || vif.paddr != addr || vif.pwrite != write)
            fail($sformatf("no setup phase of the access to %03h in the cycle ending at edge 3 (edge %0d, PSEL %0d PENABLE %0d PADDR %03h)",
                           addr, release_edges + 1, vif.psel, vif.penable, vif.paddr));
          @(negedge vif.clk);
          if (release_edges != 3 || !vif.psel || !vif.penable || vif.paddr != addr)
            fail($sformatf("no access phase of the access to %03h in the cycle ending at edge 4 (edge %0d, PSEL %0d PENABLE %0d)",
                           addr, release_edges + 1, vif.psel, vif.penable));
          if (!vif.pready) fail("PREADY low in the access phase ending at edge 4");
        end
      join
    endtask

    // Traffic on every stream until an input beat is at the port while the
    // memory holds a read or write it has taken, then a reset of the given
    // length. Returns in the last cycle the logic spends in reset.
    task reset_in_traffic(int round, int length);
      sd_axi_memory m = env.mem;
      longint start;
      string state;
      top.multi_traffic(top.scaled(200 * 1024), 2);
      cycles($urandom_range(4000, 1000));
      env.cfg.free_refill = 0;
      start = vif.cycle;
      forever begin
        bit index_open;
        @(posedge vif.clk);
        #3;
        index_open = m.reads.size() > 0 || m.writes_outstanding() > 0;
        state = $sformatf("input beat %0d (TREADY %0d), %0d reads and %0d writes open, AR %0d AW %0d W %0d",
                          vif.s_axis_tvalid, vif.s_axis_tready, m.reads.size(), m.writes_outstanding(),
                          vif.m_axi_arvalid, vif.m_axi_awvalid, vif.m_axi_wvalid);
        if (!env.apb.busy && !env.free_lock && vif.s_axis_tvalid && index_open) break;
        if (vif.cycle - start > 200000) fail($sformatf("round %0d: no input and index traffic at once, %s", round, state));
      end
      note($sformatf("round %0d: reset of %0d cycles at cycle %0d after %0d records, %s", round, length, vif.cycle,
                     env.sink.records_taken, state));
      reset_now(length);
    endtask

    // Power-up in round 0, then resets in traffic as a pulse between two
    // edges, for one clock and for 2 to 30 clocks.
    task release_round(int round, int lengths[$]);
      if (round == 0) leave_reset();
      else reset_in_traffic(round, lengths[round-1]);
    endtask

    task first_access_status();
      sd_cfg c = new();
      bit [31:0] status;
      bit slverr;
      int lengths[$];
      lengths = '{0, 1, $urandom_range(30, 2)};
      lengths.shuffle();
      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      top.random_backpressure();
      env.source.max_burst = 8;
      follow_release();
      env.start();
      cycles($urandom_range(10, 3));

      for (int round = 0; round < 4; round++) begin
        release_round(round, lengths);
        first_access(1'b0, SD_REG_STATUS, 0, status, slverr);
        if (slverr || status != 32'h1)
          fail($sformatf("round %0d: STATUS read in the first access after reset: %08h, PSLVERR %0d", round,
                         status, slverr));
        note($sformatf("round %0d: STATUS %08h in the access phase ending at edge 4", round, status));

        c.free_refill = 1;
        c.randomize_index();
        env.configure(c);
        top.multi_traffic(top.scaled(96 * 1024), 1);
        env.wait_drained();
        if (round < 3) round_checks();
      end
      env.finish();
    endtask

    // Configuration after the first access, with MIN_SIZE left as that
    // access wrote it
    task configure_kept_min(sd_cfg c);
      bit [31:0] value;
      env.cfg = c;
      note(c.describe());
      env.apb.write_ok(SD_REG_CTRL, 0);
      env.wait_idle();
      sd_model_reset(env.gear_build);
      env.apb.write_ok(SD_REG_AVG_SIZE, c.avg_size);
      env.apb.write_ok(SD_REG_MAX_SIZE, c.max_size);
      env.apb.write64(SD_REG_MASK_STRICT_LO, c.mask_strict);
      env.apb.write64(SD_REG_MASK_LOOSE_LO, c.mask_loose);
      sd_model_config(c.min_size, c.avg_size, c.max_size, c.mask_strict, c.mask_loose);
      if (env.gear_build) env.load_gear_table();
      else env.apb.write_refused(SD_REG_GEAR_INDEX, 0);
      env.setup_index();
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h7);
      env.apb.write_ok(SD_REG_CTRL, 32'h1);
      env.apb.read_ok(SD_REG_STATUS, value);
      if (!value[SD_STATUS_ENABLED]) fail($sformatf("STATUS.ENABLED clear after enable (%08h)", value));
    endtask

    // Masks of 10 and 8 bits put most cuts soon after MIN_SIZE. The model
    // cuts the data with 4096, and the same data cut with 2048 must give
    // MATCH chunks shorter than 4096, so a write that was lost shows as a
    // record mismatch.
    task cut_with_kept_min(sd_cfg c, int round);
      byte unsigned data[4][];
      int streams[$];
      int shorter = 0;
      c.randomize_index();
      c.min_size = 4096;
      c.avg_size = 4096 * $urandom_range(2, 1);
      c.max_size = 65536;
      c.mask_strict = random_mask(10, 62, 40);
      c.mask_loose = random_mask(8, 62, 40);
      c.free_refill = 1;
      configure_kept_min(c);

      // the model's stream 15 cuts the data ahead, so it carries no traffic
      for (int s = 0; s < SD_NUM_STREAMS - 1; s++) streams.push_back(s);
      streams.shuffle();
      sd_model_config(2048, c.avg_size, c.max_size, c.mask_strict, c.mask_loose);
      foreach (data[k]) begin
        sd_record list[$];
        top.fill_random(data[k], top.scaled($urandom_range(40 * 1024, 16 * 1024)));
        top.model_chunks(data[k], list);
        foreach (list[i]) if (list[i].reason == SD_REASON_MATCH && list[i].length < 4096) shorter++;
      end
      sd_model_config(c.min_size, c.avg_size, c.max_size, c.mask_strict, c.mask_loose);
      if (shorter == 0) fail($sformatf("round %0d: the data cuts the same with MIN_SIZE 2048 and 4096", round));

      foreach (data[k]) env.source.send(streams[k], top.make_instance(data[k], sd_seg_policy::random_policy()));
      env.wait_drained();
      note($sformatf("round %0d: %0d chunks cut with MIN_SIZE 4096, %0d MATCH chunks below 4096 with 2048",
                     round, env.sb.chunk_records, shorter));
    endtask

    // Before each reset in traffic MIN_SIZE is set to 3072, so a reset that
    // kept it and a write that was lost read back differently from 4096.
    task first_access_config();
      sd_cfg c = new();
      bit [31:0] unused;
      bit slverr;
      int lengths[$];
      lengths = '{0, 1, $urandom_range(30, 2)};
      lengths.shuffle();
      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      top.random_backpressure();
      env.source.max_burst = 8;
      follow_release();
      env.start();
      cycles($urandom_range(10, 3));

      for (int round = 0; round < 4; round++) begin
        if (round > 0) env.reconfigure(3072, c.avg_size, c.max_size, c.mask_strict, c.mask_loose);
        release_round(round, lengths);
        first_access(1'b1, SD_REG_MIN_SIZE, 4096, unused, slverr);
        if (slverr)
          fail($sformatf("round %0d: write of 4096 to MIN_SIZE in the first access after reset ended with PSLVERR",
                         round));
        expect_reg(SD_REG_MIN_SIZE, 4096, $sformatf("round %0d, MIN_SIZE after the first access", round));
        cut_with_kept_min(c, round);
        if (round < 3) round_checks();
      end
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // memory_w_ahead

    // A master on the spare bundle presents AW and all W beats of a burst
    // together while AWREADY is held low, so the bench memory takes the
    // data ahead of the address, as AXI4 lets a slave do. The writes are a
    // new bucket, an insert into it and a link, each checked in memory, and
    // a reset that comes with eight beats held drops them.
    sd_axi_memory bench_memory;

    task spare_write(longint unsigned addr, int id, bit [127:0] data[$], bit [15:0] strobes[$],
                     int aw_hold, bit cut);
      int beat = 0;
      int held = 0;
      bit aw_done = 0;
      bit w_done = 0;
      bit b_done = 0;
      bench_memory.aw_ready_percent = 0;
      @(posedge spare.clk);
      #1;
      spare.m_axi_awvalid = 1'b1;
      spare.m_axi_awaddr = addr;
      spare.m_axi_awid = 4'(id);
      spare.m_axi_awlen = 8'(data.size() - 1);
      spare.m_axi_awsize = SD_BKT_BURST_SIZE;
      spare.m_axi_awburst = SD_AXI_BURST_INCR;
      spare.m_axi_wvalid = 1'b1;
      spare.m_axi_wdata = data[0];
      spare.m_axi_wstrb = strobes[0];
      spare.m_axi_wlast = data.size() == 1;
      spare.m_axi_bready = 1'b1;
      while (!b_done) begin
        bit aw_fire, w_fire, b_fire;
        @(negedge spare.clk);
        aw_fire = spare.m_axi_awvalid && spare.m_axi_awready;
        w_fire = spare.m_axi_wvalid && spare.m_axi_wready;
        b_fire = spare.m_axi_bvalid && spare.m_axi_bready;
        if (b_fire && (spare.m_axi_bid != 4'(id) || spare.m_axi_bresp != SD_AXI_RESP_OKAY))
          fail($sformatf("write to %012h answered with BID %0d BRESP %0d", addr, spare.m_axi_bid,
                         spare.m_axi_bresp));
        if (w_fire && !aw_done && !aw_fire) held++;
        @(posedge spare.clk);
        #1;
        if (aw_fire) begin
          aw_done = 1;
          spare.m_axi_awvalid = 1'b0;
        end
        if (w_fire) begin
          beat++;
          if (beat == data.size()) begin
            w_done = 1;
            spare.m_axi_wvalid = 1'b0;
          end else begin
            spare.m_axi_wdata = data[beat];
            spare.m_axi_wstrb = strobes[beat];
            spare.m_axi_wlast = beat == data.size() - 1;
          end
        end
        if (b_fire) b_done = 1;
        if (w_done && !aw_done) begin
          if (cut) begin
            #1;
            if (bench_memory.held_data.size() != data.size())
              fail($sformatf("%0d W beats held ahead of the AW, %0d sent", bench_memory.held_data.size(),
                             data.size()));
            spare.rst_n = 1'b0;
            spare.m_axi_awvalid = 1'b0;
            repeat (3) @(posedge spare.clk);
            #2;
            spare.rst_n = 1'b1;
            @(posedge spare.clk);
            #1;
            if (bench_memory.held_data.size() != 0) fail("reset left W beats held in the bench memory");
            return;
          end
          if (aw_hold == 0) bench_memory.aw_ready_percent = 100;
          else aw_hold--;
        end
      end
      if (held != data.size())
        fail($sformatf("%0d of %0d W beats taken before the AW of the write to %012h", held, data.size(), addr));
    endtask

    function void expect_lines(longint unsigned addr, bit [127:0] data[$], bit [15:0] strobes[$],
                               bit [127:0] old_lines[$], string what);
      foreach (data[i]) begin
        bit [127:0] line = bench_memory.lines.exists((addr >> 4) + i) ? bench_memory.lines[(addr>>4)+i] : '0;
        bit [127:0] expected = old_lines[i];
        for (int b = 0; b < 16; b++) if (strobes[i][b]) expected[8*b+:8] = data[i][8*b+:8];
        if (line != expected)
          fail($sformatf("%s: line %0d at %012h holds %032h, expected %032h", what, i, addr + 16 * i, line,
                         expected));
      end
    endfunction

    function void snapshot(longint unsigned addr, int beats, ref bit [127:0] lines[$]);
      lines.delete();
      for (int i = 0; i < beats; i++)
        lines.push_back(bench_memory.lines.exists((addr >> 4) + i) ? bench_memory.lines[(addr>>4)+i] : '0);
    endfunction

    task memory_w_ahead();
      longint unsigned home = {4'h3, 44'({$urandom, $urandom})} & ~48'h7F;
      longint unsigned spill = home + 128 * longint'($urandom_range(4096, 1));
      bit [127:0] data[$];
      bit [15:0] strobes[$];
      bit [127:0] old_lines[$];
      bit [15:0] none[$];
      longint writes;

      if (spare == null) fail("no spare port bundle");
      spare.rst_n = 1'b0;
      spare.m_axi_arvalid = 1'b0;
      spare.m_axi_awvalid = 1'b0;
      spare.m_axi_wvalid = 1'b0;
      spare.m_axi_rready = 1'b0;
      spare.m_axi_bready = 1'b0;
      bench_memory = new(spare);
      bench_memory.w_before_aw = 1;
      bench_memory.w_ready_percent = 100;
      bench_memory.b_valid_percent = 100;
      fork
        bench_memory.run();
      join_none
      repeat (4) @(posedge spare.clk);
      #2;
      spare.rst_n = 1'b1;
      repeat (2) @(posedge spare.clk);

      // new bucket, written whole with entry 0 and count 1
      data.delete();
      strobes.delete();
      for (int i = 0; i < 8; i++) begin
        data.push_back(i < 2 ? {random64(), random64()} : '0);
        strobes.push_back(16'hFFFF);
      end
      data[6] = {64'h0, random64()};
      data[7] = 128'h1 << 64;
      snapshot(home, 8, old_lines);
      spare_write(home, 3, data, strobes, $urandom_range(20, 0), 0);
      expect_lines(home, data, strobes, old_lines, "new bucket written ahead of its AW");

      // insert into entry 1 of it
      data.delete();
      strobes.delete();
      for (int i = 0; i < 8; i++) begin
        data.push_back({random64(), random64()});
        strobes.push_back(bench_memory.insert_strobe(1, i));
      end
      data[7] = {64'h2, random64()};
      snapshot(home, 8, old_lines);
      spare_write(home, 5, data, strobes, $urandom_range(20, 0), 0);
      expect_lines(home, data, strobes, old_lines, "insert written ahead of its AW");

      // a write whose eight beats are held when the reset comes leaves
      // memory as it was, and the next write lands whole
      data.delete();
      strobes.delete();
      for (int i = 0; i < 8; i++) begin
        data.push_back({random64(), random64()});
        strobes.push_back(16'hFFFF);
      end
      snapshot(spill, 8, old_lines);
      writes = bench_memory.write_bursts;
      spare_write(spill, 7, data, strobes, 0, 1);
      repeat (8) none.push_back(16'h0);
      expect_lines(spill, data, none, old_lines, "write dropped by the reset");
      if (bench_memory.write_bursts != writes) fail("write cut by the reset was counted");
      repeat (3) @(posedge spare.clk);

      data.delete();
      strobes.delete();
      for (int i = 0; i < 8; i++) begin
        data.push_back(i < 2 ? {random64(), random64()} : '0);
        strobes.push_back(16'hFFFF);
      end
      data[6] = {64'h0, random64()};
      data[7] = 128'h1 << 64;
      spare_write(spill, 7, data, strobes, $urandom_range(20, 0), 0);
      expect_lines(spill, data, strobes, old_lines, "new bucket written after the reset");

      // the link from the home bucket, a single beat
      data.delete();
      strobes.delete();
      data.push_back({64'(spill) | 64'h2, 64'h0});
      strobes.push_back(16'hFF00);
      snapshot(home + 112, 1, old_lines);
      spare_write(home + 112, 9, data, strobes, $urandom_range(20, 0), 0);
      expect_lines(home + 112, data, strobes, old_lines, "link written ahead of its AW");

      note($sformatf("%0d W beats taken ahead of their AW, %0d writes, %0d links", bench_memory.early_w_beats,
                     bench_memory.write_bursts, bench_memory.link_writes));
      if (bench_memory.early_w_beats != 33)
        fail($sformatf("%0d W beats taken ahead of their AW, 33 sent so", bench_memory.early_w_beats));
      if (bench_memory.write_bursts != 4 || bench_memory.link_writes != 1)
        fail($sformatf("%0d writes and %0d links, 4 and 1 sent", bench_memory.write_bursts,
                       bench_memory.link_writes));
      pass();
      $finish;
    endtask

  endclass

endpackage
