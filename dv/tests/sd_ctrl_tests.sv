// Register, counter, interrupt, reset and abort tests of sd_top

`timescale 1ns / 1ps

package sd_ctrl_tests_pkg;

  import sd_tb_pkg::*;
  import sd_top_tests_pkg::*;

  `include "sd_params.vh"
  `include "sd_regs.vh"

  typedef enum int {
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_RW,
    ACCESS_W1C
  } sd_access_e;

  class sd_reg_info;
    bit         [11:0] addr;
    string             name;
    sd_access_e        access;
    bit                is_config;
    bit                gear_only;
    bit         [31:0] reset_value;
  endclass

  // What the ports do, sampled at every falling edge
  class sd_port_watch;
    sd_vif_t         vif;

    // index traffic
    longint unsigned home_base;
    longint unsigned home_bytes;
    longint          reads;
    longint          home_reads;
    longint          overflow_reads;
    longint          full_writes;
    longint          link_writes;
    longint unsigned full_write_addresses[$];
    longint          full_write_cycles   [$];
    longint          ar_cycles           [$];
    int              aw_lengths          [$];
    longint unsigned aw_addresses        [$];
    longint          aw_cycles           [$];
    bit              w_full;

    // interrupt, reset and stray transfers
    longint          irq_rises           [$];
    int              edges_since_release;
    longint          quiet_cycles;
    bit              stray_watch;
    longint          stray_cycles;
    string           stray_first;

    function new(sd_vif_t vif);
      this.vif = vif;
      edges_since_release = 0;
      quiet_cycles = 0;
      stray_watch = 0;
      clear();
    endfunction

    function void clear();
      reads = 0;
      home_reads = 0;
      overflow_reads = 0;
      full_writes = 0;
      link_writes = 0;
      full_write_addresses.delete();
      full_write_cycles.delete();
      ar_cycles.delete();
      irq_rises.delete();
      stray_cycles = 0;
      stray_first = "";
    endfunction

    function void set_home(longint unsigned base, int bucket_bits);
      home_base = base;
      home_bytes = (longint'(1) << bucket_bits) * 128;
    endfunction

    function bit is_home(longint unsigned addr);
      return ((addr - home_base) & 48'hFFFF_FFFF_FFFF) < home_bytes;
    endfunction

    task run();
      fork
        count_edges();
        watch();
      join_none
    endtask

    // The logic leaves reset on the second rising edge after rst_n rises.
    task count_edges();
      forever begin
        @(posedge vif.clk or negedge vif.rst_n);
        if (!vif.rst_n) edges_since_release = 0;
        else if (edges_since_release < 8) edges_since_release++;
      end
    endtask

    function void check_quiet();
      if (vif.s_axis_tready || vif.pready || vif.m_axis_tvalid || vif.m_axi_arvalid ||
          vif.m_axi_awvalid || vif.m_axi_wvalid || vif.m_axi_rready || vif.m_axi_bready || vif.irq)
        fail($sformatf("output high in reset at cycle %0d: tready %0d pready %0d m_axis_tvalid %0d arvalid %0d awvalid %0d wvalid %0d rready %0d bready %0d irq %0d",
                       vif.cycle, vif.s_axis_tready, vif.pready, vif.m_axis_tvalid,
                       vif.m_axi_arvalid, vif.m_axi_awvalid, vif.m_axi_wvalid, vif.m_axi_rready,
                       vif.m_axi_bready, vif.irq));
      quiet_cycles++;
    endfunction

    task watch();
      bit last_irq = 0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n || edges_since_release < 2) begin
          if (vif.cycle >= 1) check_quiet();
          aw_lengths.delete();
          aw_addresses.delete();
          aw_cycles.delete();
          w_full = 1;
          last_irq = 0;
          continue;
        end

        if (stray_watch && (vif.m_axis_tvalid || vif.m_axi_arvalid || vif.m_axi_awvalid ||
                            vif.m_axi_wvalid)) begin
          if (stray_cycles == 0)
            stray_first = $sformatf("cycle %0d: m_axis_tvalid %0d arvalid %0d awvalid %0d wvalid %0d",
                                    vif.cycle, vif.m_axis_tvalid, vif.m_axi_arvalid,
                                    vif.m_axi_awvalid, vif.m_axi_wvalid);
          stray_cycles++;
        end

        if (vif.irq && !last_irq) irq_rises.push_back(vif.cycle);
        last_irq = vif.irq;

        if (vif.m_axi_arvalid && vif.m_axi_arready) begin
          reads++;
          if (is_home(longint'(vif.m_axi_araddr))) home_reads++;
          else overflow_reads++;
          ar_cycles.push_back(vif.cycle);
        end

        if (vif.m_axi_awvalid && vif.m_axi_awready) begin
          aw_lengths.push_back(int'(vif.m_axi_awlen));
          aw_addresses.push_back(longint'(vif.m_axi_awaddr));
          aw_cycles.push_back(vif.cycle);
        end
        if (vif.m_axi_wvalid && vif.m_axi_wready && aw_lengths.size() > 0) begin
          if (vif.m_axi_wstrb != 16'hFFFF) w_full = 0;
          if (vif.m_axi_wlast) begin
            if (aw_lengths[0] == 7 && w_full) begin
              full_writes++;
              full_write_addresses.push_back(aw_addresses[0]);
              full_write_cycles.push_back(aw_cycles[0]);
            end
            if (aw_lengths[0] == 0) link_writes++;
            void'(aw_lengths.pop_front());
            void'(aw_addresses.pop_front());
            void'(aw_cycles.pop_front());
            w_full = 1;
          end
        end
      end
    endtask
  endclass

  class sd_ctrl_tests;
    sd_vif_t             vif;
    sd_top_tests         top;
    sd_env               env;
    sd_port_watch        watch;
    sd_reg_info          regs   [$];
    bit           [31:0] shadow [bit [11:0]];
    bit                  apb_error;
    bit                  apb_stop;

    function new(sd_vif_t vif);
      this.vif = vif;
    endfunction

    function bit has(string name);
      case (name)
        "regs", "counters", "irq", "reset_alone", "reset_first_cycle", "reset_ports",
            "abort_idle", "abort_twice", "abort_stalled", "abort_digest", "abort_two_instances",
            "abort_offset_two", "aborts16", "abort_full", "release_edge", "config_busy",
            "free_push_spill":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // The bench classes are built here and not in new(), because the hook
    // objects of every test file are created before the test is chosen.
    task run(string name);
      top = new(vif);
      env = top.env;
      watch = new(vif);
      watch.run();
      build_map();
      case (name)
        "regs":                regs_test();
        "counters":            counters();
        "irq":                 irq();
        "reset_alone":         reset_alone();
        "reset_first_cycle":   reset_first_cycle();
        "reset_ports":         reset_ports();
        "abort_idle":          abort_idle();
        "abort_twice":         abort_twice();
        "abort_stalled":       abort_stalled();
        "abort_digest":        abort_digest();
        "abort_two_instances": abort_two_instances();
        "abort_offset_two":    abort_offset_two();
        "aborts16":            aborts16();
        "abort_full":          abort_full();
        "release_edge":        release_edge();
        "config_busy":         config_busy();
        "free_push_spill":     free_push_spill();
        default:               fail({"unknown test ", name});
      endcase
    endtask

    // Register map

    function void add_reg(bit [11:0] addr, string name, sd_access_e access, bit is_config,
                          bit [31:0] reset_value, bit gear_only = 0);
      sd_reg_info r = new();
      r.addr = addr;
      r.name = name;
      r.access = access;
      r.is_config = is_config;
      r.reset_value = reset_value;
      r.gear_only = gear_only;
      regs.push_back(r);
    endfunction

    function void build_map();
      string names[SD_NUM_COUNTERS] = '{
          "BYTES_IN", "CHUNKS", "NEW", "DUPLICATE", "MERGED", "PROBES", "BUCKET_READS",
          "CHAIN_READS", "SPILLS", "INDEX_ERRORS", "ABORTS", "FREE_EMPTY"
      };
      regs.delete();
      add_reg(SD_REG_ID, "ID", ACCESS_RO, 0, SD_ID_VALUE | 32'(env.gear_build));
      add_reg(SD_REG_CTRL, "CTRL", ACCESS_RW, 0, 0);
      add_reg(SD_REG_STATUS, "STATUS", ACCESS_RO, 0, 32'h1);
      add_reg(SD_REG_DROP, "DROP", ACCESS_RO, 0, 0);
      add_reg(SD_REG_ABORT, "ABORT", ACCESS_WO, 0, 0);
      add_reg(SD_REG_RELEASE, "RELEASE", ACCESS_WO, 0, 0);
      add_reg(SD_REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 0, 0);
      add_reg(SD_REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 0, 0);
      add_reg(SD_REG_MIN_SIZE, "MIN_SIZE", ACCESS_RW, 1, 2048);
      add_reg(SD_REG_AVG_SIZE, "AVG_SIZE", ACCESS_RW, 1, 8192);
      add_reg(SD_REG_MAX_SIZE, "MAX_SIZE", ACCESS_RW, 1, 65536);
      add_reg(SD_REG_MASK_STRICT_LO, "MASK_STRICT_LO", ACCESS_RW, 1, 0);
      add_reg(SD_REG_MASK_STRICT_HI, "MASK_STRICT_HI", ACCESS_RW, 1, 32'h7FFF_0000);
      add_reg(SD_REG_MASK_LOOSE_LO, "MASK_LOOSE_LO", ACCESS_RW, 1, 0);
      add_reg(SD_REG_MASK_LOOSE_HI, "MASK_LOOSE_HI", ACCESS_RW, 1, 32'h7FF0_0000);
      add_reg(SD_REG_INDEX_BASE_LO, "INDEX_BASE_LO", ACCESS_RW, 1, 0);
      add_reg(SD_REG_INDEX_BASE_HI, "INDEX_BASE_HI", ACCESS_RW, 1, 0);
      add_reg(SD_REG_BUCKETS, "BUCKETS", ACCESS_RW, 1, 10);
      add_reg(SD_REG_CHAIN_LIMIT, "CHAIN_LIMIT", ACCESS_RW, 1, 8);
      add_reg(SD_REG_LOCATOR_NEXT_LO, "LOCATOR_NEXT_LO", ACCESS_RW, 1, 0);
      add_reg(SD_REG_LOCATOR_NEXT_HI, "LOCATOR_NEXT_HI", ACCESS_RW, 1, 0);
      add_reg(SD_REG_FREE_PUSH_LO, "FREE_PUSH_LO", ACCESS_WO, 0, 0);
      add_reg(SD_REG_FREE_PUSH_HI, "FREE_PUSH_HI", ACCESS_WO, 0, 0);
      add_reg(SD_REG_FREE_LEVEL, "FREE_LEVEL", ACCESS_RO, 0, 0);
      add_reg(SD_REG_ABORT_FULL, "ABORT_FULL", ACCESS_RO, 0, 0);
      add_reg(SD_REG_GEAR_INDEX, "GEAR_INDEX", ACCESS_RW, 1, 0, 1);
      add_reg(SD_REG_GEAR_DATA_LO, "GEAR_DATA_LO", ACCESS_WO, 1, 0, 1);
      add_reg(SD_REG_GEAR_DATA_HI, "GEAR_DATA_HI", ACCESS_WO, 1, 0, 1);
      for (int n = 0; n < SD_NUM_COUNTERS; n++) begin
        add_reg(SD_REG_CNT_BASE + 12'(8 * n), {names[n], "_LO"}, ACCESS_RO, 0, 0);
        add_reg(SD_REG_CNT_BASE + 12'(8 * n + 4), {names[n], "_HI"}, ACCESS_RO, 0, 0);
      end
    endfunction

    function bit present(sd_reg_info r);
      return !r.gear_only || env.gear_build;
    endfunction

    function bit readable(sd_reg_info r);
      return present(r) && r.access != ACCESS_WO;
    endfunction

    function sd_reg_info find(bit [11:0] addr);
      foreach (regs[i]) if (regs[i].addr == addr && present(regs[i])) return regs[i];
      return null;
    endfunction

    function void shadow_reset();
      shadow.delete();
      foreach (regs[i]) if (readable(regs[i])) shadow[regs[i].addr] = regs[i].reset_value;
    endfunction

    // Every readable register against the shadow
    task check_registers(string when);
      bit [31:0] value;
      bit slverr;
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!readable(r)) continue;
        env.apb.read(r.addr, value, slverr);
        if (slverr) fail($sformatf("%s: PSLVERR on a read of %s", when, r.name));
        if (value != shadow[r.addr])
          fail($sformatf("%s: %s reads %08h, expected %08h", when, r.name, value, shadow[r.addr]));
      end
    endtask

    task read_into_shadow(bit [11:0] addr);
      bit [31:0] value;
      env.apb.read_ok(addr, value);
      shadow[addr] = value;
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] expected, string when);
      bit [31:0] value;
      env.apb.read_ok(addr, value);
      if (value != expected)
        fail($sformatf("%s: register %03h reads %08h, expected %08h", when, addr, value, expected));
    endtask

    // A legal value for a writable register. Variant 0 and 1 give the
    // bounds, others a random value.
    function bit [31:0] legal_value(bit [11:0] addr, int variant);
      bit [31:0] value = $urandom;
      case (addr)
        SD_REG_MIN_SIZE, SD_REG_AVG_SIZE, SD_REG_MAX_SIZE:
        value = variant == 0 ? 2048 : variant == 1 ? 65536 : $urandom_range(65536, 2048);
        SD_REG_INDEX_BASE_LO:
        value = variant == 0 ? 0 : variant == 1 ? 32'hFFFF_FF80 : value & ~32'h7F;
        SD_REG_INDEX_BASE_HI: value = variant == 0 ? 0 : variant == 1 ? 32'hFFFF : value & 32'hFFFF;
        SD_REG_BUCKETS: value = variant == 0 ? 0 : variant == 1 ? 32 : $urandom_range(32, 0);
        SD_REG_CHAIN_LIMIT: value = variant == 0 ? 1 : variant == 1 ? 255 : $urandom_range(255, 1);
        SD_REG_GEAR_INDEX: value = variant == 0 ? 0 : variant == 1 ? 255 : $urandom_range(255, 0);
        SD_REG_IRQ_ENABLE: value = variant == 0 ? 0 : variant == 1 ? 7 : $urandom_range(7, 0);
        default: value = variant == 0 ? 0 : variant == 1 ? 32'hFFFF_FFFF : value;
      endcase
      return value;
    endfunction

    function bit [31:0] other_value(bit [11:0] addr);
      bit [31:0] value;
      for (int tries = 0; tries < 100; tries++) begin
        value = legal_value(addr, 2);
        if (!shadow.exists(addr) || value != shadow[addr]) break;
      end
      return value;
    endfunction

    // Values outside each register's range, including stray upper bits
    function void illegal_values(bit [11:0] addr, ref bit [31:0] list[$]);
      list.delete();
      case (addr)
        SD_REG_MIN_SIZE, SD_REG_AVG_SIZE, SD_REG_MAX_SIZE:
        list = '{0, 1, 2047, 65537, 32'h1_FFFF, 32'h2_0800, 32'h8000_1000, 32'hFFFF_FFFF};
        SD_REG_INDEX_BASE_LO:
        list = '{32'h1, 32'h40, 32'h7F, ($urandom & ~32'h7F) | 32'($urandom_range(127, 1))};
        SD_REG_INDEX_BASE_HI: list = '{32'h1_0000, 32'h8000_0000, 32'hFFFF_FFFF};
        SD_REG_BUCKETS: list = '{33, 34, 63, 64, 32'h100, 32'hFFFF_FFFF};
        SD_REG_CHAIN_LIMIT: list = '{0, 256, 32'h1FF, 32'h1_0008, 32'hFFFF_FFFF};
        SD_REG_GEAR_INDEX: list = '{256, 32'h1_0001, 32'hFFFF_FFFF};
        default: ;
      endcase
    endfunction

    // Timing helpers

    task wait_cycle(longint target);
      if (vif.cycle >= target)
        fail($sformatf("bench missed cycle %0d, now at %0d", target, vif.cycle));
      do begin
        @(posedge vif.clk);
        #2;
      end while (vif.cycle < target);
    endtask

    // An APB write whose access phase falls in the given cycle
    task write_at(longint access_cycle, bit [11:0] addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      wait_cycle(access_cycle - 2);
      if (env.apb.busy) fail("APB driver busy when a timed write was due");
      env.apb.access(1'b1, addr, data, 4'hF, unused, slverr);
    endtask

    task cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    // Bench set-up

    function void steady_memory(int latency);
      env.mem.in_order = 1;
      env.mem.interleave_reads = 0;
      env.mem.read_latency_min = latency;
      env.mem.read_latency_max = latency;
      env.mem.write_latency_min = latency / 2;
      env.mem.write_latency_max = latency / 2;
      env.mem.ar_ready_percent = 100;
      env.mem.aw_ready_percent = 100;
      env.mem.w_ready_percent = 100;
      env.mem.r_valid_percent = 100;
      env.mem.b_valid_percent = 100;
    endfunction

    // Out of reset with no configuration
    task power_up();
      env.start();
      sd_model_reset(env.gear_build);
      cycles($urandom_range(12, 4));
      #2;
      vif.rst_n = 1'b1;
      cycles(4);
    endtask

    // Raise rst_n after a rising edge and return in the last cycle the logic
    // spends in reset, so an access started now has its setup phase in the
    // first cycle after the synchronized release.
    task leave_reset();
      @(posedge vif.clk);
      #2;
      env.reset_leave();
      @(posedge vif.clk);
      #2;
    endtask

    // A reset with the free-list refill stopped, so that no register access
    // of the bench is cut by it
    task quiet_reset(int low_cycles);
      env.cfg.free_refill = 0;
      while (env.free_lock || env.apb.busy) @(posedge vif.clk);
      env.reset_block(low_cycles);
    endtask

    // End checks that let the test go on afterwards
    task round_checks();
      env.end_checks();
      env.free_lock = 0;
    endtask

    task send_random(int s, int length, sd_seg_policy policy, bit last = 1);
      byte unsigned data[];
      top.fill_random(data, length);
      env.source.send(s, top.make_instance(data, policy, last));
    endtask

    task wait_until_taken(int s, int limit = 200000);
      longint start = vif.cycle;
      while (env.source.stream_busy(s)) begin
        @(posedge vif.clk);
        if (vif.cycle - start > limit) fail($sformatf("stream %0d beats not taken in %0d cycles", s, limit));
      end
    endtask

    function int other_stream(int s);
      return (s + $urandom_range(SD_NUM_STREAMS - 2, 1)) % SD_NUM_STREAMS;
    endfunction

    function int records_of(int s);
      return env.sb.received[s].size();
    endfunction

    function int chunks_from(int s, int first);
      int count = 0;
      for (int i = first; i < env.sb.received[s].size(); i++)
        if (env.sb.received[s][i].kind == SD_KIND_CHUNK) count++;
      return count;
    endfunction

    function sd_record last_abort(int s);
      for (int i = env.sb.received[s].size() - 1; i >= 0; i--)
        if (env.sb.received[s][i].kind == SD_KIND_ABORT) return env.sb.received[s][i];
      return null;
    endfunction

    task check_drop(bit [15:0] expected, string when);
      bit [31:0] value;
      env.apb.read_ok(SD_REG_DROP, value);
      if (value != {16'h0, expected}) fail($sformatf("%s: DROP reads %08h, expected %04h", when, value, expected));
    endtask

    task read_status(output bit [31:0] status);
      env.apb.read_ok(SD_REG_STATUS, status);
    endtask

    // Abort of one stream that stops its source, waits for the ABORT record
    // and releases the stream again.
    task abort_and_release(int s);
      bit [15:0] mask = 16'(1) << s;
      env.source.hold[s] = 1;
      env.apb.write_ok(SD_REG_ABORT, 32'(mask));
      env.source.flush(s);
      env.wait_stream_drained(s);
      env.apb.write_ok(SD_REG_RELEASE, 32'(mask));
      env.source.hold[s] = 0;
    endtask

    task check_counters_zero(string when);
      longint unsigned value;
      for (int n = 0; n < SD_NUM_COUNTERS; n++) begin
        env.apb.read_counter(n, value);
        if (value != 0) fail($sformatf("%s: counter %0d reads %0d", when, n, value));
      end
    endtask

    // ------------------------------------------------------------------
    // regs

    task regs_test();
      sd_cfg c = new();
      byte unsigned data[];

      power_up();
      shadow_reset();
      check_registers("after reset");
      write_only_reads();
      unmapped_sweep();
      check_registers("after the unmapped sweep");
      read_only_writes();
      check_registers("after writes to read-only registers");
      read_write_values();
      check_registers("after legal writes");
      out_of_range_writes();
      check_registers("after out-of-range writes");
      strobe_writes();
      check_registers("after writes with partial strobes");
      enable_rules();
      free_list_rules();
      drop_rules();
      if (env.gear_build) gear_window();
      check_registers("at the end of the register checks");

      // reset brings every register back, then the block must still chunk
      quiet_reset($urandom_range(10, 1));
      cycles(3);
      shadow_reset();
      check_registers("after the second reset");
      top.small_chunks(c);
      c.randomize_index();
      c.exact_index = 1;
      top.ordered_memory();
      env.sink.ready_percent = 100;
      env.configure(c);
      if (env.gear_build) gear_reload_with_noise();
      top.fill_with_repeats(data, top.scaled(96 * 1024));
      env.source.send($urandom_range(14, 0), top.make_instance(data, sd_seg_policy::mixed()));
      env.finish();
    endtask

    task write_only_reads();
      bit [31:0] value;
      bit slverr;
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!present(r) || r.access != ACCESS_WO) continue;
        env.apb.read(r.addr, value, slverr);
        if (!slverr) fail($sformatf("read of write-only %s gave no PSLVERR", r.name));
      end
    endtask

    // Every word address outside the map, read and written. The Gear window
    // is unmapped in the Rabin build.
    task unmapped_sweep();
      bit [31:0] value;
      bit slverr;
      int count = 0;
      for (int a = 0; a < 4096; a += 4) begin
        if (find(12'(a)) != null) continue;
        env.apb.read(12'(a), value, slverr);
        if (!slverr) fail($sformatf("read of unmapped %03h gave no PSLVERR", a));
        if (value != 0) fail($sformatf("read of unmapped %03h returned %08h", a, value));
        env.apb.write(12'(a), $urandom, slverr);
        if (!slverr) fail($sformatf("write to unmapped %03h gave no PSLVERR", a));
        count++;
      end
      note($sformatf("%0d unmapped word addresses refused", count));
    endtask

    task read_only_writes();
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!present(r) || r.access != ACCESS_RO) continue;
        env.apb.write_refused(r.addr, ~shadow[r.addr]);
        env.apb.write_refused(r.addr, $urandom);
      end
    endtask

    task read_write_values();
      bit [31:0] value;
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!present(r) || r.access != ACCESS_RW || r.addr == SD_REG_CTRL) continue;
        for (int variant = 0; variant < 5; variant++) begin
          value = legal_value(r.addr, variant);
          env.apb.write_ok(r.addr, value);
          shadow[r.addr] = value;
          expect_reg(r.addr, value, $sformatf("write of %s", r.name));
        end
      end

      // LOCATOR_NEXT as one 64-bit value
      for (int k = 0; k < 3; k++) begin
        longint unsigned locator = random64();
        longint unsigned back;
        env.apb.write64(SD_REG_LOCATOR_NEXT_LO, locator);
        env.apb.read64(SD_REG_LOCATOR_NEXT_LO, back);
        if (back != locator) fail($sformatf("LOCATOR_NEXT reads %016h after writing %016h", back, locator));
        shadow[SD_REG_LOCATOR_NEXT_LO] = locator[31:0];
        shadow[SD_REG_LOCATOR_NEXT_HI] = locator[63:32];
      end
    endtask

    task out_of_range_writes();
      bit [31:0] values[$];
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!present(r)) continue;
        illegal_values(r.addr, values);
        foreach (values[k]) env.apb.write_refused(r.addr, values[k]);
      end
    endtask

    // Every writable register with a strobe other than 4'hF. An ABORT taken
    // here would send a record the scoreboard does not expect.
    task strobe_writes();
      bit [31:0] unused;
      bit slverr;
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        bit [31:0] value;
        if (!present(r) || r.access == ACCESS_RO) continue;
        for (int k = 0; k < 3; k++) begin
          bit [3:0] strobe = k == 0 ? 4'h0 : 4'($urandom_range(14, 1));
          case (r.addr)
            SD_REG_CTRL: value = 1;
            SD_REG_ABORT, SD_REG_RELEASE: value = 32'($urandom_range(16'hFFFF, 1));
            SD_REG_IRQ_STATUS: value = 7;
            SD_REG_FREE_PUSH_LO, SD_REG_FREE_PUSH_HI, SD_REG_GEAR_DATA_LO, SD_REG_GEAR_DATA_HI:
            value = 0;
            default: value = other_value(r.addr);
          endcase
          env.apb.access(1'b1, r.addr, value, strobe, unused, slverr);
          if (!slverr) fail($sformatf("write to %s with PSTRB %h gave no PSLVERR", r.name, strobe));
        end
      end
      cycles(200);
    endtask

    // ENABLE needs ordered sizes, and configuration is refused while enabled.
    task enable_rules();
      bit [31:0] value;
      env.apb.write_ok(SD_REG_MIN_SIZE, 8192);
      env.apb.write_ok(SD_REG_AVG_SIZE, 4096);
      env.apb.write_ok(SD_REG_MAX_SIZE, 65536);
      shadow[SD_REG_MIN_SIZE] = 8192;
      shadow[SD_REG_AVG_SIZE] = 4096;
      shadow[SD_REG_MAX_SIZE] = 65536;
      env.apb.write_refused(SD_REG_CTRL, 1);
      check_registers("after ENABLE with MIN above AVG");
      env.apb.write_ok(SD_REG_AVG_SIZE, 16384);
      env.apb.write_ok(SD_REG_MAX_SIZE, 12288);
      shadow[SD_REG_AVG_SIZE] = 16384;
      shadow[SD_REG_MAX_SIZE] = 12288;
      env.apb.write_refused(SD_REG_CTRL, 1);
      env.apb.write_ok(SD_REG_CTRL, 0);
      check_registers("after ENABLE with AVG above MAX");

      // equal sizes are legal
      env.apb.write_ok(SD_REG_MIN_SIZE, 4096);
      env.apb.write_ok(SD_REG_AVG_SIZE, 4096);
      env.apb.write_ok(SD_REG_MAX_SIZE, 4096);
      shadow[SD_REG_MIN_SIZE] = 4096;
      shadow[SD_REG_AVG_SIZE] = 4096;
      shadow[SD_REG_MAX_SIZE] = 4096;
      env.apb.write_ok(SD_REG_CTRL, 1);
      shadow[SD_REG_CTRL] = 1;
      shadow[SD_REG_STATUS] = 32'h3;
      check_registers("after ENABLE");
      refuse_config("while enabled", 0);
      check_registers("after configuration writes while enabled");

      // the registers that work at any time
      value = other_value(SD_REG_IRQ_ENABLE);
      env.apb.write_ok(SD_REG_IRQ_ENABLE, value);
      shadow[SD_REG_IRQ_ENABLE] = value;
      env.apb.write_ok(SD_REG_IRQ_STATUS, 7);

      env.apb.write_ok(SD_REG_CTRL, 0);
      shadow[SD_REG_CTRL] = 0;
      shadow[SD_REG_STATUS] = 32'h1;
      value = other_value(SD_REG_CHAIN_LIMIT);
      env.apb.write_ok(SD_REG_CHAIN_LIMIT, value);
      shadow[SD_REG_CHAIN_LIMIT] = value;
      check_registers("after ENABLE is cleared again");
    endtask

    // Legal writes to every configuration register that must all be refused.
    // LOCATOR_NEXT is left out of the read-back when it moves with traffic.
    task refuse_config(string when, bit busy);
      bit [31:0] value;
      bit slverr;
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!present(r) || !r.is_config) continue;
        value = r.access == ACCESS_WO ? $urandom : other_value(r.addr);
        env.apb.write(r.addr, value, slverr);
        if (!slverr) fail($sformatf("write of %08h to %s %s gave no PSLVERR", value, r.name, when));
      end
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!readable(r) || !r.is_config) continue;
        if (busy && (r.addr == SD_REG_LOCATOR_NEXT_LO || r.addr == SD_REG_LOCATOR_NEXT_HI)) continue;
        expect_reg(r.addr, shadow[r.addr], $sformatf("%s after a refused write %s", r.name, when));
      end
    endtask

    task push_address(longint unsigned addr, bit expect_refused, string when);
      bit slverr;
      env.apb.write_ok(SD_REG_FREE_PUSH_LO, addr[31:0]);
      env.apb.write(SD_REG_FREE_PUSH_HI, addr[63:32], slverr);
      if (slverr != expect_refused)
        fail($sformatf("%s: push of %012h %s", when, addr, slverr ? "refused" : "accepted"));
    endtask

    task free_list_rules();
      bit [31:0] level;
      env.apb.read_ok(SD_REG_FREE_LEVEL, level);
      if (level != 0) fail($sformatf("FREE_LEVEL %0d before any push", level));
      for (int i = 0; i < SD_FREE_DEPTH; i++) begin
        longint unsigned addr = random64() & 64'h0000_FFFF_FFFF_FF80;
        if (i == 3) begin
          push_address(addr | 64'($urandom_range(127, 1)), 1, "bucket address with bits 6:0 set");
          push_address(addr | (64'($urandom_range(65535, 1)) << 48), 1, "bucket address above bit 47");
          expect_reg(SD_REG_FREE_LEVEL, i, "after refused pushes");
        end
        push_address(addr, 0, "free list not full");
        expect_reg(SD_REG_FREE_LEVEL, i + 1, "after a push");
      end
      push_address(random64() & 64'h0000_FFFF_FFFF_FF80, 1, "free list full");
      expect_reg(SD_REG_FREE_LEVEL, SD_FREE_DEPTH, "after a push into a full list");
      shadow[SD_REG_FREE_LEVEL] = SD_FREE_DEPTH;
    endtask

    // ABORT and RELEASE work with the block disabled. Every stream bit gives
    // one ABORT record, which the scoreboard matches.
    task drop_rules();
      bit [15:0] mask = 16'($urandom_range(16'hFFFF, 1));
      bit [15:0] part;
      bit [31:0] unused;
      bit slverr;
      longint earlier = env.sb.abort_records;

      env.apb.write_ok(SD_REG_ABORT, 32'(mask));
      check_drop(mask, "after ABORT");
      env.wait_drained();
      if (env.sb.abort_records - earlier != $countones(mask))
        fail($sformatf("%0d ABORT records for mask %04h", env.sb.abort_records - earlier, mask));
      shadow[SD_REG_DROP] = {16'h0, mask};
      shadow[12'(SD_REG_CNT_BASE+8*SD_CNT_ABORTS)] = 32'(env.sb.abort_records);

      env.apb.access(1'b1, SD_REG_RELEASE, 32'(mask), 4'h3, unused, slverr);
      if (!slverr) fail("RELEASE with PSTRB 3 gave no PSLVERR");
      check_drop(mask, "after a refused RELEASE");
      part = mask & 16'($urandom);
      env.apb.write_ok(SD_REG_RELEASE, 32'(part));
      check_drop(mask & ~part, "after RELEASE of some streams");
      env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
      check_drop(0, "after RELEASE of every stream");
      shadow[SD_REG_DROP] = 0;

      // a zero mask aborts nothing
      env.apb.write_ok(SD_REG_ABORT, 0);
      cycles(300);
      check_drop(0, "after ABORT of no stream");
      if (env.sb.abort_records - earlier != $countones(mask)) fail("ABORT of no stream sent a record");
      check_registers("after ABORT and RELEASE");
    endtask

    task gear_window();
      int index = $urandom_range(250, 0);
      bit [31:0] unused;
      bit slverr;
      env.apb.write_ok(SD_REG_GEAR_INDEX, index);
      expect_reg(SD_REG_GEAR_INDEX, index, "GEAR_INDEX write");
      env.apb.write_ok(SD_REG_GEAR_DATA_LO, $urandom);
      expect_reg(SD_REG_GEAR_INDEX, index, "GEAR_DATA_LO write");
      env.apb.write_ok(SD_REG_GEAR_DATA_HI, $urandom);
      expect_reg(SD_REG_GEAR_INDEX, index + 1, "GEAR_DATA_HI write");
      env.apb.write_ok(SD_REG_GEAR_DATA_HI, $urandom);
      expect_reg(SD_REG_GEAR_INDEX, index + 2, "second GEAR_DATA_HI write");
      env.apb.access(1'b1, SD_REG_GEAR_DATA_HI, $urandom, 4'h7, unused, slverr);
      if (!slverr) fail("GEAR_DATA_HI with PSTRB 7 gave no PSLVERR");
      expect_reg(SD_REG_GEAR_INDEX, index + 2, "refused GEAR_DATA_HI write");
      env.apb.write_ok(SD_REG_GEAR_INDEX, 255);
      env.apb.write_ok(SD_REG_GEAR_DATA_HI, $urandom);
      expect_reg(SD_REG_GEAR_INDEX, 0, "GEAR_DATA_HI write at entry 255");
      shadow[SD_REG_GEAR_INDEX] = 0;
    endtask

    // The table written again entry by entry, with refused partial-strobe
    // writes of other words in between. Traffic then shows whether any of
    // them reached the table.
    task gear_reload_with_noise();
      bit [31:0] unused;
      bit slverr;
      env.apb.write_ok(SD_REG_CTRL, 0);
      env.wait_idle();
      for (int i = 0; i < SD_GEAR_ENTRIES; i++) begin
        longint unsigned word = random64();
        env.gear_table[i] = word;
        env.apb.write_ok(SD_REG_GEAR_INDEX, i);
        env.apb.write_ok(SD_REG_GEAR_DATA_LO, word[31:0]);
        env.apb.access(1'b1, SD_REG_GEAR_DATA_LO, $urandom, 4'($urandom_range(14, 0)), unused, slverr);
        if (!slverr) fail("GEAR_DATA_LO with a partial strobe gave no PSLVERR");
        env.apb.access(1'b1, SD_REG_GEAR_DATA_HI, $urandom, 4'($urandom_range(14, 0)), unused, slverr);
        if (!slverr) fail("GEAR_DATA_HI with a partial strobe gave no PSLVERR");
        expect_reg(SD_REG_GEAR_INDEX, i, "refused GEAR_DATA_HI");
        env.apb.write_ok(SD_REG_GEAR_DATA_HI, word[63:32]);
        sd_model_gear_write(i, word);
      end
      expect_reg(SD_REG_GEAR_INDEX, 0, "after a full table");
      env.apb.write_ok(SD_REG_CTRL, 1);

      // refused while enabled, and the table must not change
      for (int k = 0; k < 8; k++) begin
        env.apb.write_refused(SD_REG_GEAR_DATA_LO, $urandom);
        env.apb.write_refused(SD_REG_GEAR_DATA_HI, $urandom);
      end
      expect_reg(SD_REG_GEAR_INDEX, 0, "after GEAR_DATA_HI writes while enabled");
    endtask

    // ------------------------------------------------------------------
    // counters

    // Counters against the bench's own counts at the index port. A probe
    // reads its home bucket once, so PROBES is the number of home reads, and
    // every other chunk record came from a merge. A spill writes a whole
    // bucket with every strobe, an insert never does.
    task exact_counters(string label);
      longint unsigned v[SD_NUM_COUNTERS] = env.counters;
      note($sformatf("%s: home reads %0d, chain reads %0d, whole-bucket writes %0d, link writes %0d, %0d read and %0d write errors injected",
                     label, watch.home_reads, watch.overflow_reads, watch.full_writes, watch.link_writes,
                     env.mem.read_errors, env.mem.write_errors));
      if (v[SD_CNT_BUCKET_READS] != watch.reads)
        fail($sformatf("%s: BUCKET_READS %0d, port saw %0d", label, v[SD_CNT_BUCKET_READS], watch.reads));
      if (v[SD_CNT_PROBES] != watch.home_reads)
        fail($sformatf("%s: PROBES %0d, home bucket reads %0d", label, v[SD_CNT_PROBES], watch.home_reads));
      if (v[SD_CNT_MERGED] != env.sb.chunk_records - watch.home_reads)
        fail($sformatf("%s: MERGED %0d, chunk records %0d less home reads %0d", label,
                       v[SD_CNT_MERGED], env.sb.chunk_records, watch.home_reads));
      if (v[SD_CNT_CHAIN_READS] != watch.overflow_reads)
        fail($sformatf("%s: CHAIN_READS %0d, overflow bucket reads %0d", label,
                       v[SD_CNT_CHAIN_READS], watch.overflow_reads));
      if (v[SD_CNT_SPILLS] != watch.full_writes)
        fail($sformatf("%s: SPILLS %0d, whole-bucket writes %0d", label, v[SD_CNT_SPILLS], watch.full_writes));
      if (v[SD_CNT_FREE_EMPTY] > v[SD_CNT_SPILLS])
        fail($sformatf("%s: FREE_EMPTY %0d above SPILLS %0d", label, v[SD_CNT_FREE_EMPTY], v[SD_CNT_SPILLS]));
    endtask

    // Reading LO captures the high half that a later HI read returns. The
    // counters stay far below 2^32 here, so the captured half is 0.
    task capture_check();
      bit [31:0] low, high, again;
      longint bench_bytes;
      env.apb.read_ok(SD_REG_CNT_BASE + 12'(8 * SD_CNT_BYTES_IN), low);
      bench_bytes = env.sb.bytes_in;
      if (low > bench_bytes) fail($sformatf("BYTES_IN LO %0d above the %0d bytes taken so far", low, bench_bytes));
      cycles(400);
      env.apb.read_ok(SD_REG_CNT_BASE + 12'(8 * SD_CNT_BYTES_IN + 4), high);
      if (high != 32'(bench_bytes >> 32))
        fail($sformatf("BYTES_IN HI %08h, captured half at the LO read %08h", high, 32'(bench_bytes >> 32)));
      env.apb.read_ok(SD_REG_CNT_BASE + 12'(8 * SD_CNT_CHUNKS + 4), high);
      if (high != 32'(bench_bytes >> 32)) fail($sformatf("CHUNKS HI %08h without its own LO read", high));
      env.apb.read_ok(SD_REG_CNT_BASE + 12'(8 * SD_CNT_BYTES_IN), again);
      if (again < low) fail($sformatf("BYTES_IN went back from %0d to %0d", low, again));
      note($sformatf("BYTES_IN LO %0d, then %0d, HI %0d", low, again, high));
    endtask

    // Pairs of streams carry the same data in lockstep, so equal digests
    // meet in flight.
    task lockstep_pairs(int pairs);
      for (int pair = 0; pair < pairs; pair++) begin
        byte unsigned data[];
        top.fill_random(data, top.scaled($urandom_range(24 * 1024, 12 * 1024)));
        env.source.send(2 * pair, top.make_instance(data, sd_seg_policy::full()));
        env.source.send(2 * pair + 1, top.make_instance(data, sd_seg_policy::full()));
      end
    endtask

    task counters();
      sd_cfg c = new();
      sd_cfg quiet = new();
      byte unsigned data[];
      int events = 0;
      longint unsigned pushed[$];
      bit [31:0] status;
      int s;

      // merges, chains, spills, index errors and aborts
      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(3, 1);
      c.chain_limit = 64;
      top.busy_memory();
      env.mem.read_latency_min = 150;
      env.mem.read_latency_max = 300;
      env.mem.read_error_permille = 10;
      env.mem.write_error_permille = 10;
      env.mem.read_error_numbers = '{7, 60, 150};
      env.mem.write_error_numbers = '{5, 30};
      env.sink.ready_percent = 100;
      env.source.round_robin = 1;
      watch.set_home(c.index_base, c.bucket_bits);
      top.bring_up(c);
      check_counters_zero("after configuration");
      lockstep_pairs(4);
      env.wait_drained();

      top.random_backpressure();
      env.source.round_robin = 0;
      env.source.max_burst = 8;
      top.multi_traffic(top.scaled(192 * 1024), 2);
      for (int i = 0; i < 4; i++) begin
        cycles($urandom_range(5000, 1000));
        s = $urandom_range(15, 0);
        for (int k = 0; k < SD_NUM_STREAMS; k++)
          if (env.source.stream_busy((s + k) % SD_NUM_STREAMS)) begin
            s = (s + k) % SD_NUM_STREAMS;
            break;
          end
        top.abort_once(16'(1) << s);
        if (i == 1) capture_check();
      end
      env.end_checks();
      env.free_lock = 0;
      exact_counters("mixed traffic");
      if (env.counters[SD_CNT_MERGED] == 0 || env.counters[SD_CNT_CHAIN_READS] == 0 ||
          env.counters[SD_CNT_SPILLS] == 0 || env.counters[SD_CNT_INDEX_ERRORS] == 0 ||
          env.counters[SD_CNT_ABORTS] == 0)
        fail("the mixed traffic left a counter at zero");

      // An empty free list and one home bucket. Each FREE_EMPTY event gets
      // exactly one bucket, so every spill waited once. A refused write of
      // another low word sits between the two halves of each push.
      quiet_reset($urandom_range(8, 1));
      watch.clear();
      top.small_chunks(quiet);
      quiet.randomize_index();
      quiet.bucket_bits = 0;
      quiet.chain_limit = 255;
      quiet.free_initial = 0;
      quiet.free_refill = 0;
      quiet.exact_index = 1;
      steady_memory(40);
      env.mem.read_error_permille = 0;
      env.mem.write_error_permille = 0;
      env.mem.read_error_numbers.delete();
      env.mem.write_error_numbers.delete();
      env.sink.ready_percent = 100;
      env.sink.stall_percent = 0;
      env.source.idle_percent = 0;
      watch.set_home(quiet.index_base, 0);
      cycles(4);
      env.configure(quiet);
      check_counters_zero("after reset");
      s = $urandom_range(14, 0);
      top.fill_random(data, top.scaled(112 * 1024));
      env.source.send(s, top.make_instance(data, sd_seg_policy::full()));
      while (env.source.busy() || !env.sb.drained()) begin
        cycles(50);
        if (!vif.irq) continue;
        env.apb.read_ok(SD_REG_IRQ_STATUS, status);
        if (status != 32'(1) << SD_IRQ_FREE_EMPTY) fail($sformatf("irq high with IRQ_STATUS %08h", status));
        push_with_noise(pushed);
        for (int k = 0; k < 100; k++) begin
          bit [31:0] level;
          env.apb.read_ok(SD_REG_FREE_LEVEL, level);
          if (level == 0) break;
          if (k == 99) fail("the pushed bucket was not taken by the waiting spill");
        end
        env.apb.write_ok(SD_REG_IRQ_STATUS, 32'(1) << SD_IRQ_FREE_EMPTY);
        events++;
        if (events == 2) capture_check();
      end
      env.irq_checks = 0;
      env.end_checks();
      env.free_lock = 0;
      exact_counters("empty free list");
      if (events < 3) fail($sformatf("only %0d FREE_EMPTY events", events));
      if (env.counters[SD_CNT_FREE_EMPTY] != events || env.counters[SD_CNT_SPILLS] != events)
        fail($sformatf("FREE_EMPTY %0d and SPILLS %0d after %0d waits, each served by one push",
                       env.counters[SD_CNT_FREE_EMPTY], env.counters[SD_CNT_SPILLS], events));
      if (watch.full_write_addresses.size() != pushed.size())
        fail($sformatf("%0d spills for %0d pushes", watch.full_write_addresses.size(), pushed.size()));
      foreach (pushed[i])
        if (watch.full_write_addresses[i] != pushed[i])
          fail($sformatf("spill %0d wrote %012h, bucket pushed was %012h", i,
                         watch.full_write_addresses[i], pushed[i]));
      note($sformatf("%0d FREE_EMPTY waits, %0d spills", events, env.counters[SD_CNT_SPILLS]));
      env.end_test();
    endtask

    task push_with_noise(ref longint unsigned pushed[$]);
      bit [31:0] unused;
      bit slverr;
      while (env.free_lock) @(posedge vif.clk);
      env.free_lock = 1;
      env.apb.write_ok(SD_REG_FREE_PUSH_LO, env.next_free[31:0]);
      env.apb.access(1'b1, SD_REG_FREE_PUSH_LO, $urandom & ~32'h7F, 4'($urandom_range(14, 0)), unused, slverr);
      if (!slverr) fail("FREE_PUSH_LO with a partial strobe gave no PSLVERR");
      env.apb.write_ok(SD_REG_FREE_PUSH_HI, {16'h0, env.next_free[47:32]});
      sd_model_audit_allow(env.next_free);
      env.sb.free_backlog.push_back(env.next_free);
      pushed.push_back(env.next_free);
      env.next_free += 128;
      env.free_pushes++;
      env.free_lock = 0;
    endtask

    // A FREE_PUSH_HI write placed cycle by cycle around the moment a spill
    // takes a bucket, first with room in the list, then with the list full.
    // The take is dated by the spill's whole-bucket write, which follows it.
    // With room every push must land. With a full list the pushes before the
    // take are refused and those after it land, with one change-over. In
    // every round FREE_LEVEL must equal pushes less spills, and each spill
    // must write the bucket at the head of the list.
    localparam int PUSH_WINDOW = 18;

    task free_push_spill();
      sd_cfg c = new();
      int s = $urandom_range(14, 0);
      int inserts = 0;
      longint offset = 0;
      longint last_refused = -1000;
      longint first_taken = 1000;
      int refused = 0;
      int taken = 0;
      longint unsigned pushed[$];

      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = 0;
      c.chain_limit = 255;
      c.free_initial = 0;
      c.free_refill = 0;
      c.exact_index = 1;
      steady_memory(30);
      env.sink.ready_percent = 100;
      env.source.idle_percent = 0;
      top.bring_up(c);
      for (int i = 0; i < 12; i++) push_counted(pushed);

      for (int round = 0; round <= 2 * PUSH_WINDOW; round++) begin
        bit full = round > PUSH_WINDOW;
        int shift = round == 0 ? 0 : (round - 1) % PUSH_WINDOW - PUSH_WINDOW + 2;
        int reads;
        int writes;
        longint anchor;
        longint start;
        bit [31:0] level;

        // inserts until the last bucket is full, so the next digest spills
        while (inserts < 3 || (inserts - 3) % 3 != 0) begin
          one_chunk(s);
          inserts++;
        end
        if (full) while (pushed.size() - watch.full_writes < SD_FREE_DEPTH) push_counted(pushed);

        // the spill reads the whole chain, one bucket more than spills so far
        reads = watch.ar_cycles.size() + 1 + int'(watch.full_writes);
        writes = int'(watch.full_writes);
        start = vif.cycle;
        send_random(s, $urandom_range(1500, 200), sd_seg_policy::full());
        while (watch.ar_cycles.size() < reads) begin
          @(posedge vif.clk);
          #2;
          if (vif.cycle - start > 50000) fail("the chain was not read");
        end
        anchor = watch.ar_cycles[reads-1];
        if (round == 0) begin
          while (watch.full_write_cycles.size() == writes) @(posedge vif.clk);
          offset = watch.full_write_cycles[writes] - anchor;
          note($sformatf("whole-bucket write %0d cycles after the last bucket read", offset));
        end else begin
          bit slverr;
          longint at = anchor + offset + shift;
          env.apb.write_ok(SD_REG_FREE_PUSH_LO, env.next_free[31:0]);
          write_at(at, SD_REG_FREE_PUSH_HI, {16'h0, env.next_free[47:32]}, slverr);
          if (!slverr) book_push(pushed);
          else if (!full) fail($sformatf("push refused with room in the list, %0d cycles from the write", shift));
          if (full) begin
            if (slverr) begin
              refused++;
              if (shift > last_refused) last_refused = shift;
            end else begin
              taken++;
              if (shift < first_taken) first_taken = shift;
            end
          end
        end
        env.wait_drained();
        inserts++;
        if (watch.full_writes != writes + 1) fail($sformatf("round %0d: %0d spills", round, watch.full_writes - writes));
        if (watch.full_write_cycles[writes] - anchor != offset)
          fail($sformatf("round %0d: whole-bucket write %0d cycles after the last read, earlier rounds %0d", round,
                         watch.full_write_cycles[writes] - anchor, offset));
        env.apb.read_ok(SD_REG_FREE_LEVEL, level);
        if (longint'(level) != pushed.size() - watch.full_writes)
          fail($sformatf("round %0d: FREE_LEVEL %0d after %0d pushes and %0d spills", round, level, pushed.size(),
                         watch.full_writes));
        foreach (watch.full_write_addresses[i])
          if (watch.full_write_addresses[i] != pushed[i])
            fail($sformatf("spill %0d wrote bucket %012h, list head was %012h", i, watch.full_write_addresses[i],
                           pushed[i]));
      end
      note($sformatf("full list: %0d pushes refused up to %0d cycles from the write, %0d taken from %0d", refused,
                     last_refused, taken, first_taken));
      if (refused == 0 || taken == 0) fail("the pushes into a full list did not straddle the take");
      if (last_refused >= first_taken) fail("a push into the full list was refused after one had landed");
      env.finish();
    endtask

    task push_counted(ref longint unsigned pushed[$]);
      bit refused;
      longint unsigned addr = env.next_free;
      env.push_free(refused);
      if (refused) fail("FREE_PUSH refused with room in the list");
      pushed.push_back(addr);
    endtask

    // The bookkeeping of env.push_free for a push the test wrote itself
    function void book_push(ref longint unsigned pushed[$]);
      sd_model_audit_allow(env.next_free);
      env.sb.free_backlog.push_back(env.next_free);
      pushed.push_back(env.next_free);
      env.next_free += 128;
      env.free_pushes++;
    endfunction

    // ------------------------------------------------------------------
    // irq

    task expect_status(bit [31:0] expected, string when);
      expect_reg(SD_REG_IRQ_STATUS, expected, when);
    endtask

    // The pin may follow IRQ_STATUS a cycle later.
    task expect_irq(bit expected, string when);
      cycles(3);
      #1;
      if (vif.irq != expected) fail($sformatf("irq %0d %s", vif.irq, when));
    endtask

    task one_chunk(int s);
      send_random(s, $urandom_range(1500, 200), sd_seg_policy::full());
      env.wait_drained();
    endtask

    task clear_bit(int bit_index);
      bit [31:0] status;
      env.apb.write_ok(SD_REG_IRQ_STATUS, 32'(1) << bit_index);
      env.apb.read_ok(SD_REG_IRQ_STATUS, status);
      if (status[bit_index]) fail($sformatf("IRQ_STATUS %08h after clearing bit %0d", status, bit_index));
      cycles(3);
    endtask

    // Sends a one-chunk instance and returns the cycle of its bucket read.
    task start_chunk(int s, output longint probe);
      int earlier = watch.ar_cycles.size();
      longint start = vif.cycle;
      send_random(s, $urandom_range(1500, 200), sd_seg_policy::full());
      while (watch.ar_cycles.size() == earlier) begin
        @(posedge vif.clk);
        #2;
        if (vif.cycle - start > 20000) fail("no bucket read for a one-chunk instance");
      end
      probe = watch.ar_cycles[earlier];
    endtask

    // A clear of one IRQ_STATUS bit placed cycle by cycle around the event
    // that sets it. The bound register checker holds irq exactly one cycle
    // behind IRQ_STATUS & IRQ_ENABLE, so irq rising in cycle r dates the
    // event to cycle r - 2 (the bit is set from r - 1 on). A clear in the
    // event's cycle or before must leave the bit set.
    task same_cycle_sweep(int bit_index, int s);
      bit [31:0] mask = 32'(1) << bit_index;
      longint offset = 0;
      int same_cycle = 0;
      env.apb.write_ok(SD_REG_IRQ_ENABLE, mask);
      for (int round = 0; round < 3; round++) begin
        longint probe;
        int first = watch.irq_rises.size();
        clear_bit(bit_index);
        first = watch.irq_rises.size();
        start_chunk(s, probe);
        env.wait_drained();
        cycles(10);
        if (watch.irq_rises.size() == first) fail($sformatf("no irq for IRQ_STATUS bit %0d", bit_index));
        if (round == 0) offset = watch.irq_rises[first] - 2 - probe;
        else if (watch.irq_rises[first] - 2 - probe != offset)
          fail($sformatf("bit %0d set %0d cycles after the bucket read, earlier rounds %0d", bit_index,
                         watch.irq_rises[first] - 2 - probe, offset));
      end
      note($sformatf("IRQ_STATUS bit %0d set %0d cycles after its bucket read", bit_index, offset));

      for (int pass = 0; pass < 2; pass++)
        for (int shift = -3; shift <= 3; shift++) begin
          longint probe;
          longint event_cycle;
          bit [31:0] status;
          bit slverr;
          int first;
          clear_bit(bit_index);
          first = watch.irq_rises.size();
          start_chunk(s, probe);
          event_cycle = probe + offset;
          write_at(event_cycle + shift, SD_REG_IRQ_STATUS, mask, slverr);
          if (slverr) fail("PSLVERR on an IRQ_STATUS write");
          env.wait_drained();
          cycles(10);
          env.apb.read_ok(SD_REG_IRQ_STATUS, status);
          if (watch.irq_rises.size() > first && watch.irq_rises[first] != event_cycle + 2)
            fail($sformatf("irq rose in cycle %0d, expected %0d from the bucket read", watch.irq_rises[first],
                           event_cycle + 2));
          if (shift <= 0 && !status[bit_index])
            fail($sformatf("bit %0d lost: clear in cycle %0d, event in cycle %0d (IRQ_STATUS %08h)",
                           bit_index, event_cycle + shift, event_cycle, status));
          if (shift > 0 && status[bit_index])
            fail($sformatf("bit %0d still set: clear in cycle %0d after the event in cycle %0d",
                           bit_index, event_cycle + shift, event_cycle));
          if (shift == 0) same_cycle++;
        end
      note($sformatf("bit %0d: %0d clears in the event's own cycle kept the bit", bit_index, same_cycle));
    endtask

    task irq();
      sd_cfg c = new();
      bit [31:0] unused;
      bit [31:0] status;
      bit slverr;
      int s = $urandom_range(14, 0);
      int tries;

      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = 0;
      c.chain_limit = 1;
      c.free_initial = 0;
      c.free_refill = 0;
      steady_memory(60);
      env.sink.ready_percent = 100;
      env.sb.keep_log = 1;
      top.bring_up(c);
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 0);

      // INDEX_ERROR from a read, enables and write-one-to-clear
      env.mem.read_error_permille = 1000;
      one_chunk(s);
      expect_status(32'h1, "after a read error");
      expect_irq(0, "with every enable clear");
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h6);
      expect_irq(0, "with only the other enables set");
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h1);
      expect_irq(1, "with INDEX_ERROR set and enabled");
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h0);
      expect_irq(0, "after the enable is cleared");
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h7);
      expect_irq(1, "after the enable is set again");
      env.apb.write_ok(SD_REG_IRQ_STATUS, 32'h0);
      expect_status(32'h1, "after writing 0");
      env.apb.write_ok(SD_REG_IRQ_STATUS, 32'h6);
      expect_status(32'h1, "after writing ones to the other bits");
      env.apb.access(1'b1, SD_REG_IRQ_STATUS, 32'h7, 4'h0, unused, slverr);
      if (!slverr) fail("IRQ_STATUS write with PSTRB 0 gave no PSLVERR");
      expect_status(32'h1, "after a refused clear");
      env.apb.write_ok(SD_REG_IRQ_STATUS, 32'h1);
      expect_status(32'h0, "after clearing INDEX_ERROR");
      expect_irq(0, "after clearing INDEX_ERROR");
      one_chunk(s);
      expect_status(32'h1, "after a second read error");
      expect_irq(1, "on a read error while enabled");
      same_cycle_sweep(SD_IRQ_INDEX_ERROR, s);
      clear_bit(SD_IRQ_INDEX_ERROR);

      // INDEX_ERROR from a write
      env.mem.read_error_permille = 0;
      env.mem.write_error_permille = 1000;
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h1);
      one_chunk(s);
      if (env.sb.write_error_records == 0) fail("no WRITE_ERROR record");
      expect_status(32'h1, "after a write error");
      expect_irq(1, "on a write error");
      clear_bit(SD_IRQ_INDEX_ERROR);
      env.mem.write_error_permille = 0;

      // CHAIN_ERROR once the one-bucket chain is full
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h5);
      tries = 0;
      do begin
        one_chunk(s);
        env.apb.read_ok(SD_REG_IRQ_STATUS, status);
        if (++tries > 6) fail("no CHAIN_ERROR after six distinct chunks into one bucket");
      end while (status == 0);
      if (status != 32'h2) fail($sformatf("IRQ_STATUS %08h after a chain error", status));
      if (env.sb.chain_error_records != 1) fail("chain error bit without a CHAIN_ERROR record");
      expect_irq(0, "with CHAIN_ERROR set and its enable clear");
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h2);
      expect_irq(1, "with CHAIN_ERROR set and enabled");
      env.apb.write_ok(SD_REG_IRQ_STATUS, 32'h5);
      expect_status(32'h2, "after clearing the other bits");
      same_cycle_sweep(SD_IRQ_CHAIN_ERROR, s);
      clear_bit(SD_IRQ_CHAIN_ERROR);
      expect_irq(0, "after clearing CHAIN_ERROR");

      // FREE_EMPTY on a fresh index with room for one overflow bucket
      env.apb.write_ok(SD_REG_CTRL, 0);
      env.wait_idle();
      c.chain_limit = 2;
      env.setup_index();
      env.apb.write_ok(SD_REG_CTRL, 1);
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h3);
      tries = 0;
      forever begin
        longint start = vif.cycle;
        send_random(s, $urandom_range(1500, 200), sd_seg_policy::full());
        while ((env.source.busy() || !env.sb.drained()) && vif.cycle - start < 5000) @(posedge vif.clk);
        env.apb.read_ok(SD_REG_IRQ_STATUS, status);
        if (status != 0) break;
        begin
          bit [31:0] block_status;
          read_status(block_status);
          note($sformatf("chunk %0d: %0d beats taken, %0d bucket reads, STATUS %08h, last record %s", tries,
                         env.source.accept_count[s], watch.reads, block_status,
                         env.sb.received[s].size() > 0 ? env.sb.received[s][$].describe() : "none"));
        end
        if (++tries > 5) fail("no FREE_EMPTY after five distinct chunks into one bucket");
      end
      if (status != 32'h4) fail($sformatf("IRQ_STATUS %08h when a spill found the free list empty", status));
      if (env.sb.drained()) fail("the spill did not wait for the free list");
      expect_irq(0, "with FREE_EMPTY set and its enable clear");
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h4);
      expect_irq(1, "with FREE_EMPTY set and enabled");
      begin
        bit refused;
        env.push_free(refused);
        if (refused) fail("FREE_PUSH refused on an empty list");
      end
      env.wait_drained();
      clear_bit(SD_IRQ_FREE_EMPTY);
      expect_irq(0, "after clearing FREE_EMPTY");
      env.irq_checks = 0;
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // resets

    // Registers away from their reset values, a dropping stream and a set
    // interrupt, all with the block idle.
    task leave_marks(int s);
      env.apb.write_ok(SD_REG_IRQ_ENABLE, 32'h7);
      env.mem.read_error_numbers.push_back(int'(env.mem.read_bursts));
      one_chunk(s);
      env.mem.read_error_numbers.delete();
      env.apb.write_ok(SD_REG_ABORT, 32'(16'(1) << s));
      env.wait_drained();
      env.wait_idle();
      cycles(5);
      if (!vif.irq) fail("irq low before the reset, so the reset check would prove nothing");
    endtask

    task reset_alone();
      sd_cfg c = new();
      byte unsigned data[];
      int s = $urandom_range(14, 0);
      longint quiet_before;

      top.small_chunks(c);
      c.randomize_index();
      top.ordered_memory();
      env.sink.ready_percent = 100;
      top.bring_up(c);
      if (watch.quiet_cycles == 0) fail("no cycle of the power-up reset was checked");

      for (int round = 0; round < 3; round++) begin
        int low = round == 0 ? 1 : $urandom_range(40, 2);
        top.fill_with_repeats(data, top.scaled(48 * 1024));
        env.source.send(other_stream(s), top.make_instance(data, sd_seg_policy::random_policy()));
        env.wait_drained();
        leave_marks(s);

        quiet_before = watch.quiet_cycles;
        quiet_reset(low);
        cycles(3);
        if (watch.quiet_cycles - quiet_before < low + 1)
          fail($sformatf("%0d cycles checked in a reset of %0d", watch.quiet_cycles - quiet_before, low));
        watch.clear();
        watch.stray_watch = 1;
        shadow_reset();
        check_registers($sformatf("after reset %0d", round));
        cycles(200);
        watch.stray_watch = 0;
        if (watch.stray_cycles != 0) fail({"transfer after a reset without traffic, ", watch.stray_first});
        note($sformatf("reset %0d: %0d cycles low, outputs quiet", round, low));

        c.free_refill = 1;
        c.randomize_index();
        env.configure(c);
      end
      top.fill_with_repeats(data, top.scaled(64 * 1024));
      env.source.send(s, top.make_instance(data, sd_seg_policy::mixed()));
      env.finish();
    endtask

    // The held beat must stay at the port with TREADY low, and nothing may
    // leave the block, until software sets CTRL.ENABLE.
    task check_first_beat(int s, int span);
      for (int i = 0; i < span; i++) begin
        @(negedge vif.clk);
        if (!vif.s_axis_tvalid || vif.s_axis_tid != 4'(s))
          fail($sformatf("beat of stream %0d not at the port %0d cycles after reset", s, i));
        if (vif.s_axis_tready) fail($sformatf("TREADY high %0d cycles after reset, before CTRL.ENABLE", i));
      end
      if (watch.stray_cycles != 0) fail({"transfer after reset before CTRL.ENABLE, ", watch.stray_first});
    endtask

    task reset_first_cycle();
      sd_cfg c = new();
      byte unsigned data[];
      bit [31:0] value;
      bit slverr;
      int s;

      env.start();
      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      top.random_backpressure();
      cycles($urandom_range(10, 3));

      for (int round = 0; round < 4; round++) begin
        s = $urandom_range(14, 0);
        if (round > 0) begin
          top.multi_traffic(top.scaled(200 * 1024), 2);
          cycles($urandom_range(6000, 1500));
          c.free_refill = 0;
          while (env.free_lock || env.apb.busy) @(posedge vif.clk);
          @(posedge vif.clk);
          #3;
          env.reset_enter();
          cycles($urandom_range(20, 1));
        end

        // a beat and register accesses in the first cycle after release
        env.source.hold[s] = 1;
        top.fill_with_repeats(data, top.scaled(32 * 1024));
        env.source.send(s, top.make_instance(data, sd_seg_policy::mixed()));
        watch.clear();
        watch.stray_watch = 1;
        case (round)
          0, 1: begin
            leave_reset();
            env.source.hold[s] = 0;
            env.apb.read(SD_REG_ID, value, slverr);
            if (slverr || value != (SD_ID_VALUE | 32'(env.gear_build)))
              fail($sformatf("ID read in the first cycle after reset: %08h, PSLVERR %0d", value, slverr));
            env.apb.write(SD_REG_IRQ_ENABLE, 32'h5, slverr);
            if (slverr) fail("PSLVERR on a write right after reset");
            expect_reg(SD_REG_IRQ_ENABLE, 32'h5, "write right after reset");
          end
          2: begin
            // setup phase in the last cycle of reset: PSLVERR and no effect
            @(posedge vif.clk);
            #2;
            env.reset_leave();
            fork
              begin
                @(posedge vif.clk);
                #2;
                env.source.hold[s] = 0;
              end
            join_none
            env.apb.write(SD_REG_CTRL, 32'h1, slverr);
            if (!slverr) fail("write set up in reset completed without PSLVERR");
            expect_reg(SD_REG_CTRL, 0, "CTRL after a write set up in reset");
          end
          default: begin
            // a whole access held in reset for several cycles
            fork
              env.apb.write(SD_REG_IRQ_ENABLE, 32'h7, apb_error);
            join_none
            cycles($urandom_range(6, 2));
            leave_reset();
            env.source.hold[s] = 0;
            while (env.apb.busy) @(posedge vif.clk);
            if (!apb_error) fail("write set up in reset completed without PSLVERR");
            expect_reg(SD_REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a write set up in reset");
          end
        endcase
        check_first_beat(s, 150);
        watch.stray_watch = 0;
        note($sformatf("round %0d: first beat held, register access right after reset correct", round));

        // software clears the index and configures again
        c.free_refill = 1;
        c.randomize_index();
        env.configure(c);
        env.wait_drained();
        if (round < 3) round_checks();
      end
      env.finish();
    endtask

    // True when every interface has work in flight.
    function bit all_busy(output string state);
      bit record_waiting = vif.m_axis_tvalid && !vif.m_axis_tready;
      bit input_busy = vif.s_axis_tvalid;
      bit reads_open = env.mem.reads.size() > 0;
      bit writes_open = vif.m_axi_awvalid || env.mem.writes_data.size() > 0 || env.mem.responses.size() > 0;
      state = $sformatf("record waiting %0d, input beat %0d (TREADY %0d), reads open %0d, writes open %0d",
                        record_waiting, input_busy, vif.s_axis_tready, env.mem.reads.size(),
                        env.mem.writes_data.size() + env.mem.responses.size());
      return record_waiting && input_busy && reads_open && writes_open;
    endfunction

    task reset_ports();
      sd_cfg c = new();
      byte unsigned data[];
      bit [31:0] value;
      bit slverr;
      string state;

      top.small_chunks(c);
      c.randomize_index();
      top.bring_up(c);
      for (int round = 0; round < 3; round++) begin
        int s = $urandom_range(14, 0);
        longint start;
        bit hit = 0;
        top.busy_memory();
        env.mem.read_latency_min = 150;
        env.mem.read_latency_max = 300;
        env.mem.write_latency_min = 100;
        env.mem.write_latency_max = 200;
        top.random_backpressure();
        env.source.idle_percent = 0;
        env.source.max_burst = 8;
        top.multi_traffic(top.scaled(400 * 1024), 2);
        cycles($urandom_range(5000, 1500));

        // back-to-back register writes, so one is in its access phase when
        // every other port is busy
        c.free_refill = 0;
        while (env.free_lock || env.apb.busy) @(posedge vif.clk);
        env.sink.ready_percent = 0;
        apb_stop = 0;
        fork
          while (!apb_stop) env.apb.write(SD_REG_IRQ_ENABLE, 32'h7, apb_error);
        join_none
        start = vif.cycle;
        while (!hit) begin
          @(posedge vif.clk);
          #2;
          if (vif.cycle - start > 100000) fail({"interfaces never all busy at once, ", state});
          if (vif.psel && vif.penable && all_busy(state)) hit = 1;
        end
        #1;
        apb_stop = 1;
        env.reset_enter();
        note($sformatf("round %0d: reset at cycle %0d in an APB access phase, %s", round, vif.cycle, state));
        cycles($urandom_range(25, 2));

        env.sink.ready_percent = 100;
        env.source.hold[s] = 1;
        top.fill_with_repeats(data, top.scaled(32 * 1024));
        env.source.send(s, top.make_instance(data, sd_seg_policy::mixed()));
        watch.clear();
        watch.stray_watch = 1;
        leave_reset();
        env.source.hold[s] = 0;

        // The interrupted write ends when PREADY rises after the release,
        // with PSLVERR and IRQ_ENABLE still at its reset value.
        while (env.apb.busy) @(posedge vif.clk);
        if (!apb_error)
          fail($sformatf("round %0d: write cut by reset in its access phase completed without PSLVERR", round));
        env.apb.read(SD_REG_IRQ_ENABLE, value, slverr);
        if (slverr) fail("PSLVERR on a read right after reset");
        if (value != 0)
          fail($sformatf("round %0d: IRQ_ENABLE reads %08h after a write of 7 cut by reset, expected 0", round, value));
        env.apb.read(SD_REG_ID, value, slverr);
        if (slverr || value[31:8] != SD_ID_VALUE[31:8]) fail($sformatf("ID %08h after reset", value));
        check_first_beat(s, 150);
        watch.stray_watch = 0;

        // with a cleared index, traffic goes end to end again
        c.free_refill = 1;
        c.randomize_index();
        env.configure(c);
        top.multi_traffic(top.scaled(96 * 1024), 1);
        env.wait_drained();
        if (round < 2) round_checks();
      end
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // aborts

    task abort_idle();
      sd_cfg c = new();
      byte unsigned data[];
      int s = $urandom_range(15, 0);
      int done = other_stream(s);
      bit [15:0] mask;
      longint earlier;

      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      env.sb.keep_log = 1;
      top.bring_up(c);

      // other streams run exact checks meanwhile
      for (int t = 0; t < SD_NUM_STREAMS; t++)
        if (t != s && t != done && chance(50)) begin
          top.fill_with_repeats(data, $urandom_range(60000, 8000));
          env.source.send(t, top.make_instance(data, sd_seg_policy::random_policy()));
        end

      // a stream never used
      earlier = env.sb.abort_records;
      env.apb.write_ok(SD_REG_ABORT, 32'(16'(1) << s));
      env.wait_stream_drained(s);
      check_one_abort(s, earlier, "stream never opened");
      env.apb.write_ok(SD_REG_RELEASE, 32'(16'(1) << s));

      // a stream whose instance has ended
      send_random(done, $urandom_range(9000, 100), sd_seg_policy::random_policy());
      env.wait_stream_drained(done);
      earlier = env.sb.abort_records;
      env.apb.write_ok(SD_REG_ABORT, 32'(16'(1) << done));
      env.wait_stream_drained(done);
      check_one_abort(done, earlier, "stream after its END");
      env.apb.write_ok(SD_REG_RELEASE, 32'(16'(1) << done));

      // several idle streams in one write
      mask = 0;
      for (int t = 0; t < SD_NUM_STREAMS; t++)
        if (!env.source.stream_busy(t) && env.sb.expected[t].size() == 0 && chance(40)) mask[t] = 1'b1;
      mask[s] = 1'b1;
      earlier = env.sb.abort_records;
      env.apb.write_ok(SD_REG_ABORT, 32'(mask));
      for (int t = 0; t < SD_NUM_STREAMS; t++) if (mask[t]) env.wait_stream_drained(t);
      cycles(500);
      if (env.sb.abort_records - earlier != $countones(mask))
        fail($sformatf("%0d ABORT records for idle mask %04h", env.sb.abort_records - earlier, mask));
      for (int t = 0; t < SD_NUM_STREAMS; t++)
        if (mask[t] && (last_abort(t) == null || last_abort(t).count != 0))
          fail($sformatf("stream %0d: no ABORT record with count 0 for an idle stream", t));
      env.apb.write_ok(SD_REG_RELEASE, 32'(mask));

      // every aborted stream is used again
      for (int t = 0; t < SD_NUM_STREAMS; t++)
        if (mask[t] || t == done) send_random(t, $urandom_range(20000, 1), sd_seg_policy::random_policy());
      env.finish();
    endtask

    // Exactly one new ABORT record, count 0, offset 0, and nothing after it
    task check_one_abort(int s, longint earlier, string when);
      sd_record r;
      cycles(500);
      if (env.sb.abort_records - earlier != 1)
        fail($sformatf("%s: %0d ABORT records for one abort", when, env.sb.abort_records - earlier));
      r = env.sb.received[s][$];
      if (r.kind != SD_KIND_ABORT || r.count != 0 || r.offset != 0)
        fail($sformatf("%s: last record %s", when, r.describe()));
    endtask

    task abort_twice();
      sd_cfg c = new();
      byte unsigned data[];
      bit [11:0] addresses[$];
      bit [31:0] values[$];
      bit errors[$];
      int s = $urandom_range(15, 0);
      int t = other_stream(s);

      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      env.sb.keep_log = 1;
      env.sink.ready_percent = 100;
      top.bring_up(c);

      for (int round = 0; round < 8; round++) begin
        int first = records_of(s);
        bit busy = round % 4 != 3;
        bit back_to_back = round % 2 == 1;
        bit [15:0] second = 16'(1) << s;
        sd_record a, b;
        if (round >= 4) second[t] = 1'b1;
        if (busy) begin
          top.fill_with_repeats(data, $urandom_range(60000, 20000));
          env.source.send(s, top.make_instance(data, sd_seg_policy::random_policy()));
          cycles($urandom_range(4000, 300));
        end
        if (back_to_back) begin
          addresses = '{SD_REG_ABORT, SD_REG_ABORT};
          values = '{32'(16'(1) << s), 32'(second)};
          env.apb.write_burst(addresses, values, errors);
          if (errors[0] || errors[1]) fail("PSLVERR on back-to-back ABORT writes");
        end else begin
          env.apb.write_ok(SD_REG_ABORT, 32'(16'(1) << s));
          env.apb.write_ok(SD_REG_ABORT, 32'(second));
        end
        env.source.hold[s] = 1;
        env.source.flush(s);
        env.wait_stream_drained(s);
        if (second[t]) env.wait_stream_drained(t);
        cycles(300);

        // the last two records of the stream are the two markers
        if (records_of(s) - first < 2) fail($sformatf("round %0d: %0d records after two aborts", round, records_of(s) - first));
        a = env.sb.received[s][$-1];
        b = env.sb.received[s][$];
        if (a.kind != SD_KIND_ABORT || b.kind != SD_KIND_ABORT || b.count != 0 || b.offset != 0)
          fail($sformatf("round %0d: last records %s and %s", round, a.describe(), b.describe()));
        if (busy && a.count == 0) fail($sformatf("round %0d: first ABORT of an open stream has count 0", round));
        note($sformatf("round %0d: ABORT counts %0d and %0d%s", round, a.count, b.count,
                       back_to_back ? ", writes back to back" : ""));
        env.apb.write_ok(SD_REG_RELEASE, 32'(second));
        env.source.hold[s] = 0;
      end
      send_random(s, $urandom_range(30000, 1), sd_seg_policy::random_policy());
      send_random(t, $urandom_range(30000, 1), sd_seg_policy::random_policy());
      env.finish();
    endtask

    // A beat of the stream stalls at the port because its queue is full,
    // and ABORT is written while it waits.
    task abort_stalled();
      sd_cfg c = new();
      byte unsigned data[];
      int s = $urandom_range(15, 0);
      int dropped_stalls = 0;

      top.small_chunks(c);
      c.randomize_index();
      top.ordered_memory();
      env.sink.ready_percent = 100;
      env.source.idle_percent = 0;
      top.bring_up(c);

      for (int round = 0; round < 8; round++) begin
        int run_length = 0;
        int wanted = round % 2 == 0 ? $urandom_range(3, 1) : $urandom_range(6, 2);
        longint start = vif.cycle;
        longint dropped;
        bit [15:0] mask = 16'(1) << s;
        if (round % 2 == 1) send_random(s, $urandom_range(7000, 3000), sd_seg_policy::full());
        top.fill_random(data, $urandom_range(40000, 12000));
        env.source.send(s, top.make_instance(data, sd_seg_policy::full()));

        while (run_length < wanted) begin
          @(negedge vif.clk);
          if (vif.s_axis_tvalid && !vif.s_axis_tready && vif.s_axis_tid == 4'(s)) run_length++;
          else run_length = 0;
          if (vif.cycle - start > 100000)
            fail($sformatf("the stream's beat never stalled at the port: TVALID %0d TREADY %0d TID %0d, %0d beats taken, %0d instances queued",
                           vif.s_axis_tvalid, vif.s_axis_tready, vif.s_axis_tid, env.source.accept_count[s],
                           env.source.pending[s].size()));
        end
        @(posedge vif.clk);
        #2;
        env.source.hold[s] = 1;
        dropped = env.source.beats_dropped;
        env.apb.write_ok(SD_REG_ABORT, 32'(mask));
        env.source.flush(s);
        start = vif.cycle;
        while (env.source.presenting && env.source.present_stream == s) begin
          @(posedge vif.clk);
          if (vif.cycle - start > 2000) fail("the stalled beat was not taken after ABORT");
        end
        if (env.source.beats_dropped - dropped == 1) dropped_stalls++;
        check_drop(mask, "after ABORT of a stalled stream");
        env.wait_stream_drained(s);
        note($sformatf("round %0d: stalled %0d cycles, beat %s", round, wanted,
                       env.source.beats_dropped - dropped == 1 ? "discarded" : "taken in the access phase"));

        // the next instance starts at offset 0
        env.apb.write_ok(SD_REG_RELEASE, 32'(mask));
        env.source.hold[s] = 0;
        send_random(s, $urandom_range(9000, 1), sd_seg_policy::random_policy());
        env.wait_stream_drained(s);
      end
      if (dropped_stalls == 0) fail("no stalled beat was discarded by the drop state");
      env.finish();
    endtask

    // The abort is swept over two windows: around the cycle the first
    // chunk's cut beat is taken, and around the bucket read of its digest.
    // Every outcome must be a prefix, which the scoreboard checks. In the
    // first window the chunk survives from some abort position on and never
    // drops again. In the second its cut is long done, so it must always
    // keep its record.
    localparam int CUT_ROUNDS = 44;
    localparam int PROBE_ROUNDS = 17;

    task abort_digest();
      sd_cfg c = new();
      byte unsigned data[];
      byte unsigned head[];
      sd_record list[$];
      int s = $urandom_range(14, 0);
      bit [15:0] mask = 16'(1) << s;
      int cut = 0;
      int cut_beat;
      longint cut_delay;
      longint probe_delay;
      longint last_dropped = -1000000;
      longint first_kept = 1000000;
      int kept = 0;
      int dropped = 0;

      // a strict mask of few bits puts the first cut soon after MIN_SIZE,
      // while the ring still has room
      c.min_size = 2048;
      c.avg_size = 4096;
      c.max_size = 8192;
      c.mask_strict = random_mask(8, 62, 40);
      c.mask_loose = random_mask(6, 62, 40);
      c.randomize_index();
      c.exact_index = 1;
      c.free_refill = 0;
      steady_memory(80);
      env.sink.ready_percent = 100;
      env.source.idle_percent = 0;
      env.source.log_accepts = 1;
      env.sb.keep_log = 1;
      top.bring_up(c);

      // one cut, then fewer than MIN_SIZE bytes and no TLAST
      for (int tries = 0; tries < 50 && (cut == 0 || cut > 3072); tries++) begin
        top.fill_random(data, 9000);
        top.model_chunks(data, list);
        cut = int'(list[0].length);
      end
      if (cut > 3072) fail($sformatf("no data with a first cut below 3072 bytes (%0d)", cut));
      cut_beat = (cut - 1) / 8;
      head = new[cut + $urandom_range(1500, 100)];
      foreach (head[i]) head[i] = data[i];
      note($sformatf("first chunk of %0d bytes, cut in beat %0d", cut, cut_beat));

      for (int round = 0; round <= CUT_ROUNDS + PROBE_ROUNDS; round++) begin
        longint first_beat;
        longint cut_taken = -1;
        longint probe = -1;
        longint target;
        longint position;
        int first = records_of(s);
        int reads = watch.ar_cycles.size();
        bit slverr;
        bit survived;

        env.source.accept_cycles[s].delete();
        env.source.send(s, top.make_instance(head, sd_seg_policy::full(), 0));
        while (env.source.accept_cycles[s].size() == 0) @(posedge vif.clk);
        #2;
        first_beat = env.source.accept_cycles[s][0];
        if (round == 0) begin
          // calibration, with the abort after the chunk's record
          while (chunks_from(s, first) == 0) @(posedge vif.clk);
          #2;
          cut_delay = env.source.accept_cycles[s][cut_beat] - first_beat;
          probe_delay = watch.ar_cycles[reads] - first_beat;
          note($sformatf("cut beat taken %0d cycles after the first beat, bucket read after %0d",
                         cut_delay, probe_delay));
          target = vif.cycle + 3;
        end else if (round <= CUT_ROUNDS) target = first_beat + cut_delay + 3 * (round - 1) - 15;
        else target = first_beat + probe_delay + (round - CUT_ROUNDS - 1) - 12;
        write_at(target, SD_REG_ABORT, 32'(mask), slverr);
        if (slverr) fail("PSLVERR on ABORT");
        env.source.hold[s] = 1;
        env.source.flush(s);
        env.wait_stream_drained(s);
        cycles(20);

        // positions count from the cycle the cut beat was taken to the
        // abort cycle, which follows the access phase
        survived = chunks_from(s, first) > 0;
        if (env.source.accept_cycles[s].size() > cut_beat) cut_taken = env.source.accept_cycles[s][cut_beat];
        if (watch.ar_cycles.size() > reads) probe = watch.ar_cycles[reads];
        position = cut_taken < 0 ? -1000 : target + 1 - cut_taken;
        note($sformatf("round %0d: abort cycle %0d, %0d beats taken, %0d after the cut beat, %0d after the bucket read, chunk %s",
                       round, target + 1, env.source.accept_cycles[s].size(), position,
                       probe < 0 ? -1 : target + 1 - probe, survived ? "kept" : "dropped"));
        if (survived && cut_taken < 0) fail($sformatf("round %0d: chunk kept without its cut beat", round));
        if (round > 0 && round <= CUT_ROUNDS) begin
          if (survived) begin
            kept++;
            if (position < first_kept) first_kept = position;
          end else begin
            dropped++;
            if (position > last_dropped) last_dropped = position;
          end
        end else if (round > CUT_ROUNDS && !survived)
          fail($sformatf("round %0d: chunk dropped by an abort %0d cycles from its bucket read, %0d after its cut beat",
                         round, target + 1 - probe, position));
        env.apb.write_ok(SD_REG_RELEASE, 32'(mask));
        env.source.hold[s] = 0;
      end
      note($sformatf("cut window: %0d dropped up to position %0d, %0d kept from position %0d", dropped,
                     last_dropped, kept, first_kept));
      if (kept == 0 || dropped == 0) fail("the cut window did not reach both outcomes");
      if (last_dropped >= first_kept)
        fail($sformatf("chunk dropped by an abort %0d cycles after its cut beat, but kept at %0d", last_dropped,
                       first_kept));
      env.finish();
    endtask

    // An instance taken up to TLAST with its tail still queued behind a full
    // ring, a second instance open behind it, then ABORT.
    task abort_two_instances();
      sd_cfg c = new();
      int s = $urandom_range(15, 0);
      int two_counts = 0;

      top.small_chunks(c);
      c.randomize_index();
      top.ordered_memory();
      env.sink.ready_percent = 100;
      env.source.idle_percent = 0;
      env.sb.keep_log = 1;
      top.bring_up(c);

      for (int round = 0; round < 6; round++) begin
        longint start = vif.cycle;
        sd_record marker;
        send_random(s, $urandom_range(24000, 12000), sd_seg_policy::full());
        send_random(s, $urandom_range(8000, 100), sd_seg_policy::full(), chance(50));
        while (env.sb.inst_since_abort[s] < 2) begin
          @(posedge vif.clk);
          if (vif.cycle - start > 200000) fail("the second instance never opened");
        end
        #2;
        abort_and_release(s);
        marker = last_abort(s);
        if (marker == null) fail("no ABORT record");
        if (marker.count == 2) two_counts++;
        note($sformatf("round %0d: ABORT count %0d offset %0d", round, marker.count, marker.offset));
      end
      if (two_counts == 0) fail("no abort squashed two instances");
      send_random(s, $urandom_range(20000, 1), sd_seg_policy::random_policy());
      env.finish();
    endtask

    // With MIN_SIZE and AVG_SIZE of 2048 and both masks 0, every chunk is cut
    // at exactly 2048 bytes. One stream gets whole chunks and a tail of 12
    // or more beats closed by TLAST, in some rounds a short closed instance,
    // then one beat of an open instance, all back to back. The stream queues
    // at most 8 beats and the input buffer 2, so when the open beat is taken
    // the beat of the last cut has left the chunker and the TLAST beat is
    // still queued. The ABORT written right then squashes every instance
    // from the one with the tail on, and its offset lies in that instance.
    task abort_offset_two();
      sd_cfg c = new();
      int max_sizes[3] = '{2048, 4096, 65536};
      int rounds = 8;

      c.min_size = 2048;
      c.avg_size = 2048;
      c.max_size = max_sizes[$urandom % 3];
      c.mask_strict = 0;
      c.mask_loose = 0;
      c.randomize_index();
      top.ordered_memory();
      env.sink.ready_percent = 100;
      env.source.idle_percent = 0;
      env.sb.keep_log = 1;
      top.bring_up(c);

      for (int round = 0; round < rounds; round++) begin
        int s = $urandom_range(15, 0);
        int first = records_of(s);
        int chunks;
        int tail;
        int closed[$];
        int squashed;
        longint offset;
        byte unsigned data[];
        sd_record marker;
        string sizes;

        // round 0 is the example of the specification
        case (round)
          0: begin
            chunks = 1;
            tail = 96;
          end
          1: begin
            chunks = 3;
            tail = $urandom_range(400, 96);
          end
          2: begin
            chunks = 1;
            tail = 96;
            closed = '{$urandom_range(8, 1)};
          end
          3: begin
            chunks = 2;
            tail = $urandom_range(200, 96);
            closed = '{0};
          end
          default: begin
            chunks = $urandom_range(5, 1);
            tail = $urandom_range(400, 96);
            repeat ($urandom_range(2, 0)) closed.push_back($urandom_range(16, 0));
          end
        endcase
        squashed = 2 + closed.size();
        offset = 2048 * chunks;

        top.fill_random(data, int'(offset) + tail);
        env.source.send(s, top.make_instance(data, sd_seg_policy::full()));
        foreach (closed[i]) send_random(s, closed[i], sd_seg_policy::full());
        send_random(s, 8, sd_seg_policy::full(), 0);
        wait_until_taken(s);
        abort_and_release(s);
        cycles(50);

        sizes = "";
        foreach (closed[i]) sizes = {sizes, $sformatf(" %0d", closed[i])};
        note($sformatf("round %0d: stream %0d, %0d bytes in chunks of 2048 and %0d more closed by TLAST, %0d closed instances (bytes:%s) and one open beat",
                       round, s, offset, tail, closed.size(), sizes));
        if (records_of(s) - first != chunks + 1)
          fail($sformatf("round %0d: %0d records on stream %0d, expected %0d chunks and an ABORT", round,
                         records_of(s) - first, s, chunks));
        for (int i = 0; i < chunks; i++) begin
          sd_record r = env.sb.received[s][first+i];
          if (r.kind != SD_KIND_CHUNK || r.offset != 2048 * i || r.length != 2048 || r.reason != SD_REASON_MATCH)
            fail($sformatf("round %0d: record %0d is %s, expected a MATCH chunk of 2048 bytes at %0d", round, i,
                           r.describe(), 2048 * i));
        end
        marker = env.sb.received[s][first+chunks];
        if (marker.kind != SD_KIND_ABORT || marker.count != squashed || marker.offset != offset)
          fail($sformatf("round %0d: last record %s, expected ABORT with count %0d and offset %0d", round,
                         marker.describe(), squashed, offset));
      end

      // every stream used above starts again at offset 0
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        if (records_of(s) > 0) send_random(s, $urandom_range(9000, 1), sd_seg_policy::random_policy());
      env.finish();
    endtask

    task aborts16();
      sd_cfg c = new();
      bit aborted[SD_NUM_STREAMS];
      int count = top.scaled(24);

      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = 8;
      top.busy_memory();
      top.random_backpressure();
      env.source.max_burst = 8;
      top.bring_up(c);
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        for (int i = 0; i < 3; i++) begin
          byte unsigned data[];
          top.fill_with_repeats(data, $urandom_range(60000, 2000));
          env.source.send(s, top.make_instance(data, sd_seg_policy::random_policy()));
        end

      for (int i = 0; i < count + SD_NUM_STREAMS; i++) begin
        bit [15:0] mask = 0;
        if (i < count) begin
          int picks = $urandom_range(3, 1);
          for (int k = 0; k < picks; k++) mask[$urandom % SD_NUM_STREAMS] = 1'b1;
          cycles($urandom_range(5000, 200));
        end else if (!aborted[i-count]) mask[i-count] = 1'b1;
        if (mask == 0) continue;
        for (int s = 0; s < SD_NUM_STREAMS; s++) if (mask[s]) aborted[s] = 1;
        top.abort_once(mask, chance(50), 1);
      end
      note($sformatf("%0d ABORT records, %0d with an offset, %0d squashing two or more instances",
                     env.sb.abort_records, env.sb.nonzero_abort_offsets, env.sb.multi_instance_aborts));
      env.finish();
    endtask

    // ABORT write after a read of ABORT_FULL, which decides the PSLVERR due
    task abort_checked(bit [15:0] mask, ref bit [15:0] dropped, output bit refused);
      bit [31:0] full;
      bit slverr;
      env.apb.read_ok(SD_REG_ABORT_FULL, full);
      env.apb.write(SD_REG_ABORT, 32'(mask), slverr);
      if (slverr != ((full[15:0] & mask) != 0))
        fail($sformatf("ABORT write of %04h with ABORT_FULL %04h %s", mask, full[15:0],
                       slverr ? "refused" : "accepted"));
      refused = slverr;
      if (!refused) begin
        for (int t = 0; t < SD_NUM_STREAMS; t++)
          if (mask[t]) begin
            env.source.hold[t] = 1;
            env.source.flush(t);
          end
        dropped |= mask;
      end
      check_drop(dropped, $sformatf("after ABORT write of %04h", mask));
    endtask

    // ABORT writes with the record port stalled, after traffic on every
    // stream has filled the chunk table. Six writes to one stream, then masks
    // over all sixteen until every stream holds four ABORT records. ABORT_FULL
    // is read before each write and decides whether PSLVERR is due, and the
    // port monitor checks both against the model. The second round writes
    // the six back to back. Then the records go out and are checked.
    task abort_full();
      sd_cfg c = new();
      int refusals = 0;

      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      env.sb.keep_log = 1;
      env.source.idle_percent = 0;
      env.source.max_burst = 8;
      top.bring_up(c);

      for (int round = 0; round < 2; round++) begin
        int s = $urandom_range(15, 0);
        int first[SD_NUM_STREAMS];
        int accepted[SD_NUM_STREAMS];
        bit [15:0] dropped = 0;
        bit [15:0] full = 0;
        bit [31:0] value;
        int waiting = 0;
        int opened = 0;
        int taken = 0;
        bit refused;
        longint start = vif.cycle;

        // fill the block behind a stalled record port
        env.sink.ready_percent = 0;
        for (int t = 0; t < SD_NUM_STREAMS; t++) begin
          first[t] = records_of(t);
          accepted[t] = 0;
          send_random(t, $urandom_range(60000, 20000), sd_seg_policy::random_policy());
          send_random(t, $urandom_range(20000, 1), sd_seg_policy::random_policy(), chance(50));
        end
        while (vif.cycle - env.source.last_accept_cycle < 2000 || vif.cycle - start < 4000) begin
          @(posedge vif.clk);
          if (vif.cycle - start > 300000) fail("the input port never blocked behind the stalled record port");
        end
        // The port blocks only once the block is full behind the record port.
        // Every waiting record and open chunk holds a chunk tag.
        for (int t = 0; t < SD_NUM_STREAMS; t++) begin
          waiting += env.sb.expected[t].size();
          if (sd_model_chunk_length(t) > 0) opened++;
        end
        note($sformatf("round %0d: input blocked at cycle %0d, %0d records and %0d open chunks wait for the record port (%0d chunk tags)",
                       round, env.source.last_accept_cycle, waiting, opened, SD_NUM_TAGS));
        if (waiting < SD_NUM_TAGS / 2)
          fail($sformatf("only %0d records wait with the input blocked", waiting));

        // six writes to one stream
        if (round == 0) begin
          for (int k = 0; k < 6; k++) begin
            abort_checked(16'(1) << s, dropped, refused);
            if (refused != (k >= SD_ABORT_DEPTH))
              fail($sformatf("write %0d of six to stream %0d %s", k, s, refused ? "refused" : "accepted"));
            if (!refused) accepted[s]++;
          end
        end else begin
          bit [11:0] addresses[$];
          bit [31:0] values[$];
          bit errors[$];
          for (int k = 0; k < 6; k++) begin
            addresses.push_back(SD_REG_ABORT);
            values.push_back(32'(16'(1) << s));
          end
          env.source.hold[s] = 1;
          env.apb.write_burst(addresses, values, errors);
          env.source.flush(s);
          foreach (errors[k]) begin
            if (errors[k] != (k >= SD_ABORT_DEPTH))
              fail($sformatf("write %0d of six back to back to stream %0d %s", k, s,
                             errors[k] ? "refused" : "accepted"));
            if (!errors[k]) accepted[s]++;
          end
          dropped[s] = 1'b1;
          check_drop(dropped, "after six ABORT writes back to back");
        end
        env.apb.read_ok(SD_REG_ABORT_FULL, value);
        if (value != 32'(16'(1) << s)) fail($sformatf("ABORT_FULL reads %08h after six writes to stream %0d", value, s));

        // every stream, until all sixteen are full
        abort_checked(16'hFFFF, dropped, refused);
        if (!refused) fail("ABORT write of FFFF accepted with a stream full");
        full = 16'(1) << s;
        for (int k = 0; k < 80 && full != 16'hFFFF; k++) begin
          bit [15:0] mask = ~full & 16'($urandom);
          if (k % 3 == 0) mask = ~full;
          if (k % 4 == 1) mask = ~full | (16'(1) << s);
          if (chance(25)) mask[$urandom % SD_NUM_STREAMS] = 1'b1;
          abort_checked(mask, dropped, refused);
          if (refused) refusals++;
          else
            for (int t = 0; t < SD_NUM_STREAMS; t++)
              if (mask[t]) begin
                accepted[t]++;
                if (accepted[t] == SD_ABORT_DEPTH) full[t] = 1'b1;
              end
        end
        env.apb.read_ok(SD_REG_ABORT_FULL, value);
        if (value != 32'h0000_FFFF || full != 16'hFFFF)
          fail($sformatf("ABORT_FULL reads %08h, the test counted %04h full", value, full));
        abort_checked(16'(1) << $urandom_range(15, 0), dropped, refused);
        if (!refused) fail("ABORT write accepted with every stream full");
        refusals += 2;

        // let the records out, then release every stream
        env.sink.ready_percent = 100;
        for (int t = 0; t < SD_NUM_STREAMS; t++) env.wait_stream_drained(t);
        cycles(10);
        env.apb.read_ok(SD_REG_ABORT_FULL, value);
        if (value != 0) fail($sformatf("ABORT_FULL reads %08h with every record sent", value));
        env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
        dropped = 0;
        check_drop(dropped, "after RELEASE");
        for (int t = 0; t < SD_NUM_STREAMS; t++) begin
          int markers = 0;
          int chunks = chunks_from(t, first[t]);
          for (int i = first[t]; i < records_of(t); i++)
            if (env.sb.received[t][i].kind == SD_KIND_ABORT) markers++;
            else if (markers > 0) fail($sformatf("stream %0d: %s after an ABORT record", t,
                                                 env.sb.received[t][i].describe()));
          if (markers != accepted[t])
            fail($sformatf("stream %0d: %0d ABORT records for %0d accepted writes", t, markers, accepted[t]));
          taken += chunks;
          env.source.hold[t] = 0;
        end
        note($sformatf("round %0d: stream %0d aborted six times, %0d chunk records and %0d ABORT records sent",
                       round, s, taken, 16 * SD_ABORT_DEPTH));
      end
      note($sformatf("%0d ABORT writes refused by the test's count, %0d seen by the port monitor", refusals + 4,
                     env.source.abort_refusals));
      if (env.source.abort_refusals != refusals + 4)
        fail("the port monitor saw another number of refused ABORT writes");

      // every stream used again
      for (int t = 0; t < SD_NUM_STREAMS; t++) send_random(t, $urandom_range(20000, 1), sd_seg_policy::random_policy());
      env.finish();
    endtask

    // Beats flow one byte each through the RELEASE write. The beat taken in
    // its access phase is still dropped, the next one opens a new instance.
    task release_edge();
      sd_cfg c = new();
      sd_seg_policy trickle = new();
      byte unsigned data[];
      int s = $urandom_range(15, 0);
      int t = other_stream(s);
      bit [15:0] mask = 16'(1) << s;
      longint earlier;

      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      env.sink.ready_percent = 100;
      trickle.full_percent = 0;
      trickle.max_bytes = 1;
      top.bring_up(c);

      for (int round = 0; round < 6; round++) begin
        if (round % 2 == 0) send_random(s, 6000, trickle);
        else for (int k = 0; k < 1500; k++) send_random(s, $urandom_range(3, 1), trickle);
        cycles($urandom_range(1500, 200));
        earlier = env.source.beats_dropped_at_release;
        if (round % 4 == 3) begin
          // drop state of two cycles, ABORT record still to come
          bit [11:0] addresses[$] = '{SD_REG_ABORT, SD_REG_RELEASE};
          bit [31:0] values[$] = '{32'(mask), 32'(mask)};
          bit errors[$];
          env.apb.write_burst(addresses, values, errors);
          if (errors[0] || errors[1]) fail("PSLVERR on ABORT and RELEASE back to back");
        end else begin
          env.apb.write_ok(SD_REG_ABORT, 32'(mask));
          cycles(round % 4 == 1 ? $urandom_range(4, 1) : $urandom_range(600, 50));
          env.apb.write_ok(SD_REG_RELEASE, 32'(mask));
        end
        cycles(2);
        note($sformatf("round %0d: %s beat taken in the access phase of RELEASE", round,
                       env.source.beats_dropped_at_release > earlier ? "a" : "no"));
        env.wait_drained();

        // RELEASE of a stream that is not dropping changes nothing
        top.fill_with_repeats(data, $urandom_range(30000, 5000));
        env.source.send(t, top.make_instance(data, sd_seg_policy::random_policy()));
        cycles($urandom_range(3000, 100));
        env.apb.write_ok(SD_REG_RELEASE, 32'(16'(1) << t) | 32'(mask));
        env.wait_drained();
      end
      if (env.source.beats_dropped_at_release < 4)
        fail($sformatf("only %0d beats taken in the access phase of RELEASE", env.source.beats_dropped_at_release));
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // config_busy

    task config_busy();
      sd_cfg c = new();
      byte unsigned data[];
      bit [31:0] status;
      bit [31:0] earlier, after;
      bit slverr;
      int s = $urandom_range(15, 0);
      int t = other_stream(s);
      int refused_in_flight = 0;
      int accepted_idle = 0;

      top.small_chunks(c);
      c.randomize_index();
      c.exact_index = 1;
      steady_memory(300);
      env.sink.ready_percent = 100;
      top.bring_up(c);
      foreach (regs[i]) if (readable(regs[i]) && regs[i].is_config) read_into_shadow(regs[i].addr);
      refuse_config("while enabled and idle", 0);

      // an open stream with input stopped
      top.fill_with_repeats(data, $urandom_range(30000, 12000));
      env.source.send(s, top.make_instance(data, sd_seg_policy::random_policy(), 0));
      wait_until_taken(s);
      env.apb.write_ok(SD_REG_CTRL, 0);
      read_status(status);
      if (status[SD_STATUS_IDLE] || status[SD_STATUS_ENABLED] || !status[SD_STATUS_OPEN_LSB+s])
        fail($sformatf("STATUS %08h with stream %0d open and ENABLE clear", status, s));
      refuse_config("with a stream open and work in flight", 1);
      while (env.sb.expected[s].size() > 0) @(posedge vif.clk);
      cycles(2000);
      read_status(status);
      if (status[SD_STATUS_IDLE] || status[31:16] != 16'(1) << s)
        fail($sformatf("STATUS %08h with only an open instance left", status));
      refuse_config("with only an open instance", 1);

      // enable again, and the instance goes on where it stopped
      env.apb.write_ok(SD_REG_CTRL, 1);
      top.fill_with_repeats(data, $urandom_range(20000, 1));
      env.source.send(s, top.make_instance(data, sd_seg_policy::random_policy()));
      env.wait_drained();

      // no stream open, work in flight and records held back
      top.fill_with_repeats(data, $urandom_range(40000, 20000));
      env.source.send(t, top.make_instance(data, sd_seg_policy::full()));
      wait_until_taken(t);
      env.sink.ready_percent = 20;
      env.apb.write_ok(SD_REG_CTRL, 0);
      for (int i = 0; i < 5000; i++) begin
        bit [31:0] first_status;
        read_status(first_status);
        env.apb.write(SD_REG_CHAIN_LIMIT, shadow[SD_REG_CHAIN_LIMIT], slverr);
        read_status(status);
        if (!status[SD_STATUS_IDLE] && !slverr)
          fail($sformatf("configuration write taken while STATUS reads %08h", status));
        if (first_status[SD_STATUS_IDLE] && slverr)
          fail($sformatf("configuration write refused with STATUS %08h before it", first_status));
        if (slverr && first_status[31:16] == 0) refused_in_flight++;
        if (!slverr) accepted_idle++;
        if (i == 200) env.sink.ready_percent = 100;
        if (status[SD_STATUS_IDLE] && accepted_idle > 0) break;
        if (i == 4999) fail("STATUS.IDLE never set after the work drained");
      end
      if (refused_in_flight == 0) fail("no write was refused while work was in flight with no stream open");
      note($sformatf("%0d writes refused with work in flight and no stream open", refused_in_flight));
      env.wait_drained();

      // once idle, new sizes and masks take, and traffic follows them
      top.small_chunks(c);
      env.reconfigure(c.min_size, c.avg_size, c.max_size, c.mask_strict, c.mask_loose);
      foreach (regs[i]) if (readable(regs[i]) && regs[i].is_config) read_into_shadow(regs[i].addr);
      top.fill_with_repeats(data, $urandom_range(40000, 8000));
      env.source.send(t, top.make_instance(data, sd_seg_policy::random_policy()));
      env.wait_drained();

      // an open instance closed by ABORT makes the block idle
      top.fill_with_repeats(data, $urandom_range(20000, 3000));
      env.source.send(s, top.make_instance(data, sd_seg_policy::random_policy(), 0));
      wait_until_taken(s);
      env.apb.write_ok(SD_REG_CTRL, 0);
      refuse_config("with a stream open before ABORT", 1);
      env.apb.write_ok(SD_REG_ABORT, 32'(16'(1) << s));
      env.wait_stream_drained(s);
      env.wait_idle();
      env.apb.read_ok(SD_REG_AVG_SIZE, earlier);
      env.apb.write_ok(SD_REG_AVG_SIZE, earlier);
      env.apb.read_ok(SD_REG_AVG_SIZE, after);
      if (after != earlier) fail("AVG_SIZE changed by a write of its own value");
      env.apb.write_ok(SD_REG_RELEASE, 32'(16'(1) << s));
      env.apb.write_ok(SD_REG_CTRL, 1);
      send_random(s, $urandom_range(20000, 1), sd_seg_policy::random_policy());
      env.finish();
    endtask
  endclass

endpackage
