// Reset, register, interrupt and abort tests at the edges of the control path

`timescale 1ns / 1ps

package sd_control_tests_pkg;

  import sd_tb_pkg::*;
  import sd_top_tests_pkg::*;
  import sd_ctrl_tests_pkg::*;

  `include "sd_params.vh"
  `include "sd_regs.vh"

  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit [2:0]  prot;
    int        gap;
  } sd_apb_op;

  // Places where a reset can cut traffic
  typedef enum int {
    CUT_READ_BURST,
    CUT_WRITE_BURST,
    CUT_RECORD,
    CUT_APB_SETUP,
    CUT_APB_ACCESS,
    CUT_INPUT_STALL,
    CUT_KINDS
  } sd_cut_e;

  class sd_control_tests extends sd_ctrl_tests;

    // beats with TLAST around ABORT and RELEASE writes
    int tlast_in_abort_access;
    int tlast_in_abort_cycle;
    int tlast_in_release_access;
    int tlast_after_release;
    byte unsigned data_buffer[];

    function new(sd_vif_t vif);
      super.new(vif);
    endfunction

    function bit has(string name);
      case (name)
        "reset_storm", "apb_edges", "abort_every", "irq_races": return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    task run(string name);
      top = new(vif);
      env = top.env;
      watch = new(vif);
      watch.run();
      build_map();
      case (name)
        "reset_storm": reset_storm();
        "apb_edges":   apb_edges();
        "abort_every": abort_every();
        "irq_races":   irq_races();
        default:       fail({"unknown test ", name});
      endcase
    endtask

    // ------------------------------------------------------------------
    // APB transfers with chosen gaps, strobes and protection bits

    function sd_apb_op apb_op(bit write, bit [11:0] addr, bit [31:0] data = 0, int gap = 0,
                              bit [3:0] strb = 4'hF);
      sd_apb_op op;
      op.write = write;
      op.addr = addr;
      op.data = data;
      op.strb = write ? strb : 4'h0;
      op.prot = 3'($urandom);
      op.gap = gap;
      return op;
    endfunction

    // A gap of 0 puts the setup phase in the cycle right after the previous
    // access phase.
    task apb_run(sd_apb_op ops[$], output bit [31:0] rdata[$], output bit slverr[$]);
      while (env.apb.busy) @(posedge vif.clk);
      env.apb.busy = 1;
      rdata.delete();
      slverr.delete();
      foreach (ops[i]) begin
        repeat (ops[i].gap) begin
          @(posedge vif.clk);
          #1;
          env.apb.idle();
        end
        @(posedge vif.clk);
        #1;
        vif.psel = 1'b1;
        vif.penable = 1'b0;
        vif.pwrite = ops[i].write;
        vif.paddr = ops[i].addr;
        vif.pwdata = ops[i].write ? ops[i].data : $urandom;
        vif.pstrb = ops[i].strb;
        vif.pprot = ops[i].prot;
        @(posedge vif.clk);
        #1;
        vif.penable = 1'b1;
        forever begin
          @(negedge vif.clk);
          if (vif.pready) begin
            rdata.push_back(vif.prdata);
            slverr.push_back(vif.pslverr);
            break;
          end
          @(posedge vif.clk);
          #1;
        end
      end
      @(posedge vif.clk);
      #1;
      env.apb.idle();
      env.apb.busy = 0;
    endtask

    // Runs the transfers and checks each response against the expectation
    // given with it: refused or not, and for reads the value.
    task apb_expect(sd_apb_op ops[$], bit refused[$], bit [31:0] values[$], string when);
      bit [31:0] rdata[$];
      bit slverr[$];
      apb_run(ops, rdata, slverr);
      foreach (ops[i]) begin
        string what = $sformatf("%s, transfer %0d (%s %03h, data %08h, PSTRB %h, PPROT %0d, gap %0d)", when, i,
                                ops[i].write ? "write" : "read", ops[i].addr, ops[i].data, ops[i].strb,
                                ops[i].prot, ops[i].gap);
        if (slverr[i] != refused[i]) fail($sformatf("%s: PSLVERR %0d, expected %0d", what, slverr[i], refused[i]));
        if (!ops[i].write && !slverr[i] && rdata[i] != values[i])
          fail($sformatf("%s: read %08h, expected %08h", what, rdata[i], values[i]));
        if (!ops[i].write && slverr[i] && rdata[i] != 0)
          fail($sformatf("%s: refused read returned %08h", what, rdata[i]));
      end
    endtask

    // Transfers planned with their expected responses, run as one sequence
    sd_apb_op  plan_ops     [$];
    bit        plan_refused [$];
    bit [31:0] plan_values  [$];

    function void plan_write(bit [11:0] addr, bit [31:0] data, bit refused = 0, int gap = 0,
                             bit [3:0] strb = 4'hF, int prot = -1);
      sd_apb_op op = apb_op(1, addr, data, gap, strb);
      if (prot >= 0) op.prot = 3'(prot);
      plan_ops.push_back(op);
      plan_refused.push_back(refused);
      plan_values.push_back(0);
    endfunction

    function void plan_read(bit [11:0] addr, bit [31:0] value, bit refused = 0, int gap = 0,
                            int prot = -1);
      sd_apb_op op = apb_op(0, addr, 0, gap);
      if (prot >= 0) op.prot = 3'(prot);
      plan_ops.push_back(op);
      plan_refused.push_back(refused);
      plan_values.push_back(value);
    endfunction

    task run_plan(string when);
      apb_expect(plan_ops, plan_refused, plan_values, when);
      plan_ops.delete();
      plan_refused.delete();
      plan_values.delete();
    endtask

    // ------------------------------------------------------------------
    // apb_edges

    task apb_edges();
      sd_cfg c = new();
      byte unsigned data[];

      power_up();
      shadow_reset();
      check_registers("after reset");
      every_prot();
      check_registers("after accesses with every PPROT");
      every_strobe();
      check_registers("after writes with every partial strobe");
      back_to_back_registers();
      check_registers("after back-to-back register accesses");
      back_to_back_enable();
      check_registers("after back-to-back CTRL and configuration writes");
      back_to_back_free_list();
      back_to_back_drop();
      check_registers("after back-to-back ABORT and RELEASE");

      // back to reset values, then traffic with back-to-back reads beside it
      quiet_reset($urandom_range(6, 1));
      cycles(3);
      shadow_reset();
      check_registers("after the reset");
      top.small_chunks(c);
      c.randomize_index();
      c.exact_index = 1;
      top.ordered_memory();
      top.random_backpressure();
      env.configure(c);
      top.fill_with_repeats(data, top.scaled(64 * 1024));
      env.source.send($urandom_range(15, 0), top.make_instance(data, sd_seg_policy::mixed()));
      top.fill_with_repeats(data, top.scaled(32 * 1024));
      env.source.send($urandom_range(15, 0), top.make_instance(data, sd_seg_policy::random_policy()));
      busy_reads();
      idle_edge();
      env.finish();
    endtask

    // STATUS reads and configuration writes alternate with no idle cycle
    // while the last records drain with ENABLE clear. IDLE cannot fall again
    // once set, so a write right behind a read that shows IDLE must be
    // accepted, and a read right behind an accepted write must show IDLE.
    task idle_edge();
      int s = $urandom_range(15, 0);
      int refused = 0;
      bit accepted = 0;
      top.fill_with_repeats(data_buffer, $urandom_range(30000, 12000));
      env.sink.ready_percent = 0;
      env.source.send(s, top.make_instance(data_buffer, sd_seg_policy::full()));
      wait_until_taken(s);
      env.apb.write_ok(SD_REG_CTRL, 0);
      cycles($urandom_range(400, 100));
      env.sink.ready_percent = 100;
      for (int round = 0; round < 2000 && !accepted; round++) begin
        sd_apb_op ops[$];
        bit [31:0] rdata[$];
        bit slverr[$];
        ops.push_back(apb_op(0, SD_REG_STATUS));
        for (int k = 0; k < 8; k++) begin
          ops.push_back(apb_op(1, SD_REG_CHAIN_LIMIT, env.cfg.chain_limit));
          ops.push_back(apb_op(0, SD_REG_STATUS));
        end
        apb_run(ops, rdata, slverr);
        for (int i = 1; i < ops.size(); i += 2) begin
          bit idle_before = rdata[i-1][SD_STATUS_IDLE];
          bit idle_after = rdata[i+1][SD_STATUS_IDLE];
          if (idle_before && slverr[i])
            fail($sformatf("configuration write refused right behind a STATUS read of %08h", rdata[i-1]));
          if (!slverr[i] && !idle_after)
            fail($sformatf("configuration write accepted, STATUS right behind it reads %08h", rdata[i+1]));
          if (slverr[i]) refused++;
          else accepted = 1;
        end
      end
      if (!accepted) fail("no configuration write accepted after the records drained");
      if (refused == 0) fail("no configuration write was refused before the block went idle");
      note($sformatf("%0d configuration writes refused back to back before the first one accepted", refused));
      env.apb.write_ok(SD_REG_CTRL, 1);
    endtask

    // Every legal access with each of the eight PPROT values
    task every_prot();
      for (int prot = 0; prot < 8; prot++) begin
        foreach (regs[i]) begin
          sd_reg_info r = regs[i];
          if (!present(r)) continue;
          if (r.access == ACCESS_RW && r.addr != SD_REG_CTRL) begin
            bit [31:0] value = other_value(r.addr);
            plan_write(r.addr, value, 0, 0, 4'hF, prot);
            shadow[r.addr] = value;
          end
          if (readable(r)) plan_read(r.addr, shadow[r.addr], 0, $urandom_range(1, 0), prot);
        end
        run_plan($sformatf("PPROT %0d", prot));
      end
    endtask

    // Each of the fifteen strobes other than 4'hF on every register that
    // can be written, each with a value that would change what the block
    // shows. DROP is set first, so that a RELEASE taken by mistake shows.
    task every_strobe();
      bit [15:0] dropped = 16'($urandom_range(16'hFFFE, 1));
      env.apb.write_ok(SD_REG_ABORT, 32'(dropped));
      cycles(2);
      env.wait_drained();
      env.wait_idle();
      shadow[SD_REG_DROP] = {16'h0, dropped};
      shadow[12'(SD_REG_CNT_BASE+8*SD_CNT_ABORTS)] = 32'(env.sb.abort_records);
      check_registers("after ABORT");
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!present(r) || r.access == ACCESS_RO) continue;
        for (int k = 0; k < 15; k++) begin
          bit [31:0] value;
          case (r.addr)
            SD_REG_CTRL: value = 1;
            SD_REG_ABORT: value = 32'(~dropped);
            SD_REG_RELEASE: value = 32'hFFFF;
            SD_REG_IRQ_STATUS: value = 7;
            SD_REG_FREE_PUSH_HI: value = $urandom_range(16'hFFFF, 1);
            SD_REG_FREE_PUSH_LO, SD_REG_GEAR_DATA_LO, SD_REG_GEAR_DATA_HI: value = $urandom;
            default: value = other_value(r.addr);
          endcase
          plan_write(r.addr, value, 1, k % 2, 4'(k), k % 8);
        end
        run_plan($sformatf("partial strobes on %s", r.name));
        check_registers($sformatf("after partial-strobe writes to %s", r.name));
      end
      cycles(100);
      if (env.sb.abort_records != longint'($countones(dropped)))
        fail($sformatf("%0d ABORT records after partial-strobe ABORT writes, expected %0d", env.sb.abort_records,
                       $countones(dropped)));
      env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
      shadow[SD_REG_DROP] = 0;
    endtask

    // A write and the read right behind it, with no idle cycle, for every
    // register that reads back what is written. GEAR_INDEX also moves on a
    // GEAR_DATA_HI write, and a read of an unmapped or write-only register
    // or a refused write must leave nothing behind for the next transfer.
    task back_to_back_registers();
      foreach (regs[i]) begin
        sd_reg_info r = regs[i];
        if (!present(r) || r.access != ACCESS_RW || r.addr == SD_REG_CTRL) continue;
        for (int k = 0; k < 3; k++) begin
          bit [31:0] value = legal_value(r.addr, k);
          plan_write(r.addr, value);
          plan_read(r.addr, value);
          shadow[r.addr] = value;
        end
      end
      run_plan("write and read right behind it");

      for (int k = 0; k < 12; k++) begin
        bit [11:0] unmapped;
        do unmapped = 12'($urandom_range(1023, 0) * 4); while (find(unmapped) != null);
        case (k % 4)
          0: plan_read(unmapped, 0, 1);
          1: plan_write(unmapped, $urandom, 1);
          2: plan_read(k % 8 == 2 ? SD_REG_ABORT : SD_REG_FREE_PUSH_HI, 0, 1);
          default: plan_write(k % 8 == 3 ? SD_REG_STATUS : SD_REG_ID, $urandom, 1);
        endcase
        plan_read(SD_REG_ID, shadow[SD_REG_ID]);
        plan_write(SD_REG_IRQ_ENABLE, 32'(k % 8));
        plan_read(SD_REG_IRQ_ENABLE, 32'(k % 8));
      end
      shadow[SD_REG_IRQ_ENABLE] = 32'(11 % 8);
      run_plan("refused transfer followed by legal ones");

      // LOCATOR_NEXT in both halves, read straight back
      for (int k = 0; k < 4; k++) begin
        longint unsigned locator = random64();
        plan_write(SD_REG_LOCATOR_NEXT_LO, locator[31:0]);
        plan_write(SD_REG_LOCATOR_NEXT_HI, locator[63:32]);
        plan_read(SD_REG_LOCATOR_NEXT_LO, locator[31:0]);
        plan_read(SD_REG_LOCATOR_NEXT_HI, locator[63:32]);
        shadow[SD_REG_LOCATOR_NEXT_LO] = locator[31:0];
        shadow[SD_REG_LOCATOR_NEXT_HI] = locator[63:32];
      end
      run_plan("LOCATOR_NEXT written and read back to back");

      if (env.gear_build) begin
        int index = $urandom_range(250, 0);
        plan_write(SD_REG_GEAR_INDEX, index);
        plan_read(SD_REG_GEAR_INDEX, index);
        for (int k = 1; k <= 4; k++) begin
          plan_write(SD_REG_GEAR_DATA_LO, $urandom);
          plan_write(SD_REG_GEAR_DATA_HI, $urandom);
          plan_read(SD_REG_GEAR_INDEX, index + k);
        end
        plan_write(SD_REG_GEAR_INDEX, 255);
        plan_write(SD_REG_GEAR_DATA_HI, $urandom);
        plan_write(SD_REG_GEAR_DATA_HI, $urandom);
        plan_read(SD_REG_GEAR_INDEX, 1);
        shadow[SD_REG_GEAR_INDEX] = 1;
        run_plan("GEAR_DATA_HI and GEAR_INDEX back to back");
      end
    endtask

    // ENABLE takes effect for the very next transfer, in both directions,
    // and a refused ENABLE leaves configuration open.
    task back_to_back_enable();
      int size = 1024 * $urandom_range(63, 16);

      // sizes out of order, so ENABLE is refused
      plan_write(SD_REG_MIN_SIZE, 8192);
      plan_write(SD_REG_AVG_SIZE, 4096);
      plan_write(SD_REG_MAX_SIZE, 65536);
      plan_write(SD_REG_CTRL, 1, 1);
      plan_write(SD_REG_AVG_SIZE, 16384);
      plan_read(SD_REG_CTRL, 0);

      // enabled, so the next configuration write is refused
      plan_write(SD_REG_CTRL, 1);
      plan_write(SD_REG_MAX_SIZE, size, 1);
      plan_write(SD_REG_BUCKETS, 3, 1);
      plan_read(SD_REG_CTRL, 1);
      plan_read(SD_REG_MAX_SIZE, 65536);

      // disabled again with the block idle, so the next one is accepted
      plan_write(SD_REG_CTRL, 0);
      plan_write(SD_REG_MAX_SIZE, size);
      plan_read(SD_REG_MAX_SIZE, size);
      plan_write(SD_REG_CTRL, 1);
      plan_write(SD_REG_CTRL, 0);
      plan_write(SD_REG_MIN_SIZE, 2048);
      plan_read(SD_REG_MIN_SIZE, 2048);
      run_plan("CTRL and configuration writes back to back");
      shadow[SD_REG_MIN_SIZE] = 2048;
      shadow[SD_REG_AVG_SIZE] = 16384;
      shadow[SD_REG_MAX_SIZE] = size;
      shadow[SD_REG_CTRL] = 0;
    endtask

    // FREE_PUSH_HI writes back to back push the held low word each time.
    // The push into a full list is refused, also when it follows the
    // thirty-second push with no idle cycle, and FREE_LEVEL read right
    // behind a push already counts it.
    task back_to_back_free_list();
      bit [31:0] low = $urandom & ~32'h7F;
      bit [31:0] level;
      env.apb.read_ok(SD_REG_FREE_LEVEL, level);
      plan_write(SD_REG_FREE_PUSH_LO, low);
      for (int k = int'(level); k <= SD_FREE_DEPTH; k++) begin
        plan_write(SD_REG_FREE_PUSH_HI, 32'(k + 1), k == SD_FREE_DEPTH);
        if (k % 4 == 0 || k >= SD_FREE_DEPTH - 1)
          plan_read(SD_REG_FREE_LEVEL, 32'(k < SD_FREE_DEPTH ? k + 1 : SD_FREE_DEPTH));
      end
      plan_write(SD_REG_FREE_PUSH_HI, 32'h77, 1);
      plan_read(SD_REG_FREE_LEVEL, SD_FREE_DEPTH);
      run_plan("FREE_PUSH_HI writes back to back");
      shadow[SD_REG_FREE_LEVEL] = SD_FREE_DEPTH;
    endtask

    // DROP changes three cycles after the access phase of ABORT or RELEASE,
    // so the read right behind returns the old bits and a read one idle
    // cycle later the new ones. ABORT_FULL read right behind ABORT writes
    // already counts them, which the port monitor checks against the model.
    task back_to_back_drop();
      bit [15:0] dropped = 0;
      for (int k = 0; k < 8; k++) begin
        bit [15:0] mask = 16'($urandom_range(16'hFFFF, 1));
        bit [15:0] after_abort = dropped | mask;
        bit [15:0] freed = after_abort & 16'($urandom);
        bit [15:0] after_release = after_abort & ~freed;
        int gap = k % 2;
        plan_write(SD_REG_ABORT, mask);
        plan_read(SD_REG_DROP, gap ? after_abort : dropped, 0, gap);
        plan_read(SD_REG_DROP, after_abort);
        plan_write(SD_REG_RELEASE, freed);
        plan_read(SD_REG_DROP, gap ? after_release : after_abort, 0, gap);
        plan_read(SD_REG_DROP, after_release);
        run_plan($sformatf("DROP around ABORT %04h and RELEASE %04h", mask, freed));
        dropped = after_release;
        cycles(2);
        env.wait_drained();
      end

      // Six ABORT writes to one stream back to back while its records
      // leave. Whether the fifth and sixth are refused depends on when the
      // first records leave, so the monitor decides from the model.
      for (int k = 0; k < 4; k++) begin
        sd_apb_op ops[$];
        bit [31:0] rdata[$];
        bit slverr[$];
        int s = $urandom_range(15, 0);
        int accepted = 0;
        longint earlier = env.sb.abort_records;
        for (int w = 0; w < 6; w++) begin
          ops.push_back(apb_op(1, SD_REG_ABORT, 32'(16'(1) << s)));
          if (k % 2 == 1) ops.push_back(apb_op(0, SD_REG_ABORT_FULL));
        end
        ops.push_back(apb_op(0, SD_REG_ABORT_FULL));
        apb_run(ops, rdata, slverr);
        foreach (ops[i]) if (ops[i].write && !slverr[i]) accepted++;
        cycles(2);
        env.wait_drained();
        cycles(20);
        if (env.sb.abort_records - earlier != accepted)
          fail($sformatf("%0d ABORT records for %0d accepted writes to stream %0d", env.sb.abort_records - earlier,
                         accepted, s));
        if (accepted < SD_ABORT_DEPTH)
          fail($sformatf("only %0d of six ABORT writes back to back accepted", accepted));
        note($sformatf("six ABORT writes to stream %0d back to back: %0d accepted", s, accepted));
      end
      env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
      check_drop(0, "after RELEASE of every stream");
      env.wait_idle();
      shadow[SD_REG_DROP] = 0;
      shadow[12'(SD_REG_CNT_BASE+8*SD_CNT_ABORTS)] = 32'(env.sb.abort_records);
    endtask

    // Back-to-back reads of counters, STATUS and ABORT_FULL, and refused
    // configuration writes, while the traffic runs. A counter never goes
    // back, and its HI word read right behind its LO read is the captured
    // half.
    task busy_reads();
      longint unsigned previous[SD_NUM_COUNTERS];
      int rounds = 0;
      foreach (previous[n]) previous[n] = 0;
      while (env.source.busy() || !env.sb.drained()) begin
        sd_apb_op ops[$];
        bit [31:0] rdata[$];
        bit slverr[$];
        int n = $urandom_range(SD_NUM_COUNTERS - 1, 0);
        ops.push_back(apb_op(0, SD_REG_CNT_BASE + 12'(8 * n)));
        ops.push_back(apb_op(0, SD_REG_CNT_BASE + 12'(8 * n + 4)));
        ops.push_back(apb_op(0, SD_REG_STATUS));
        ops.push_back(apb_op(0, SD_REG_ABORT_FULL));
        ops.push_back(apb_op(1, SD_REG_CHAIN_LIMIT, 7));
        ops.push_back(apb_op(0, SD_REG_CHAIN_LIMIT));
        apb_run(ops, rdata, slverr);
        if (slverr[0] || slverr[1] || slverr[2] || slverr[3] || !slverr[4] || slverr[5])
          fail($sformatf("PSLVERR pattern %0d%0d%0d%0d%0d%0d on reads and a configuration write during traffic",
                         slverr[0], slverr[1], slverr[2], slverr[3], slverr[4], slverr[5]));
        if ({rdata[1], rdata[0]} < previous[n])
          fail($sformatf("counter %0d went back from %0d to %0d", n, previous[n], {rdata[1], rdata[0]}));
        if (rdata[5] != env.cfg.chain_limit)
          fail($sformatf("CHAIN_LIMIT reads %0d after a refused write, configured %0d", rdata[5],
                         env.cfg.chain_limit));
        previous[n] = {rdata[1], rdata[0]};
        rounds++;
        cycles($urandom_range(200, 0));
      end
      note($sformatf("%0d rounds of back-to-back reads during traffic", rounds));
    endtask

    // ------------------------------------------------------------------
    // reset_storm

    function void storm_memory();
      top.busy_memory();
      env.mem.read_latency_min = 60;
      env.mem.read_latency_max = 300;
      env.mem.write_latency_min = 40;
      env.mem.write_latency_max = 200;
      env.mem.w_ready_percent = $urandom_range(90, 50);
    endfunction

    function bit cut_reached(sd_cut_e cut, output string state);
      bit reads_open = env.mem.reads.size() > 0;
      bit writes_open = vif.m_axi_awvalid || env.mem.writes_data.size() > 0 || env.mem.responses.size() > 0;
      bit hit;
      case (cut)
        CUT_READ_BURST:
        hit = vif.m_axi_rvalid && !vif.m_axi_rlast && env.mem.read_active != null &&
              env.mem.read_active.beat > 0 && writes_open;
        CUT_WRITE_BURST:
        hit = vif.m_axi_wvalid && !vif.m_axi_wlast && env.mem.writes_data.size() > 0 &&
              env.mem.writes_data[0].beat > 0 && reads_open;
        CUT_RECORD: hit = vif.m_axis_tvalid && !vif.m_axis_tready && env.sink.beat_count > 0;
        CUT_APB_SETUP: hit = vif.psel && !vif.penable && reads_open;
        CUT_APB_ACCESS: hit = vif.psel && vif.penable && reads_open;
        default: hit = vif.s_axis_tvalid && !vif.s_axis_tready && env.source.enabled && reads_open;
      endcase
      state = $sformatf("R beat %0d of burst%s, W beat %0d, %0d reads and %0d writes open, record beat %0d (TREADY %0d), APB psel %0d penable %0d, input TVALID %0d TREADY %0d",
                        env.mem.read_active != null ? env.mem.read_active.beat : -1,
                        vif.m_axi_rvalid ? "" : " (no RVALID)",
                        env.mem.writes_data.size() > 0 ? env.mem.writes_data[0].beat : -1,
                        env.mem.reads.size(), env.mem.writes_data.size() + env.mem.responses.size(),
                        env.sink.beat_count, vif.m_axis_tready, vif.psel, vif.penable, vif.s_axis_tvalid,
                        vif.s_axis_tready);
      return hit;
    endfunction

    // Entered three time units after a rising edge. Length 0 is a pulse
    // that no rising edge sees, so the agents are put back here rather than
    // by their own reset branch. Returns in the last cycle the logic spends
    // in reset.
    task reset_now(int length);
      env.reset_enter();
      if (length == 0) begin
        env.source.reset_state();
        env.sink.reset_state();
        env.mem.reset_state();
        sd_model_abort_clear();
        #5;
        env.reset_leave();
      end else begin
        repeat (length) @(posedge vif.clk);
        #2;
        env.reset_leave();
      end
      @(posedge vif.clk);
      #2;
    endtask

    // Resets at chosen points of heavy traffic: in a read burst and a write
    // burst with both directions open, in a record held by back-pressure, in
    // an APB setup or access phase, and with an input beat stalled. Each
    // reset is a pulse between two edges, exactly one clock, or longer. A
    // beat and a register read come in the first cycle after it, then the
    // index is cleared as software must, and traffic checked end to end
    // follows before the next reset.
    task reset_storm();
      sd_cfg c = new();
      byte unsigned data[];
      int cuts[$];
      int lengths[$];
      int rounds = 7;
      int pulses = 0;
      int full_at_reset = 0;

      top.small_chunks(c);
      c.randomize_index();
      storm_memory();
      top.random_backpressure();
      env.source.max_burst = 8;
      env.source.idle_percent = 0;
      top.bring_up(c);
      for (int i = 0; i < rounds; i++) begin
        cuts.push_back(i % CUT_KINDS);
        lengths.push_back(i % 3);
      end
      cuts.shuffle();
      lengths.shuffle();

      for (int round = 0; round < rounds; round++) begin
        sd_cut_e cut = sd_cut_e'(cuts[round]);
        int length = lengths[round] == 2 ? $urandom_range(30, 2) : lengths[round];
        int s = $urandom_range(15, 0);
        int a = other_stream(s);
        bit apb_cut = cut == CUT_APB_SETUP || cut == CUT_APB_ACCESS;
        longint start;
        longint quiet_before;
        string state;
        bit [31:0] value;
        bit slverr;

        top.multi_traffic(top.scaled(160 * 1024), 2);
        top.random_backpressure();
        env.source.idle_percent = 0;
        if (cut == CUT_RECORD) env.sink.ready_percent = 50;
        cycles($urandom_range(3000, 800));

        // The free-list refill is stopped, so the reset cuts only the
        // accesses chosen here.
        c.free_refill = 0;
        while (env.free_lock || env.apb.busy) @(posedge vif.clk);

        // Before a record cut, stream a gets four ABORT records behind the
        // stalled port, so ABORT_FULL is set when the reset comes.
        if (cut == CUT_RECORD) begin
          env.sink.ready_percent = 0;
          for (int k = 0; k < SD_ABORT_DEPTH; k++) env.apb.write_ok(SD_REG_ABORT, 32'(16'(1) << a));
          env.apb.read_ok(SD_REG_ABORT_FULL, value);
          env.sink.ready_percent = 20;
        end
        apb_stop = 0;
        if (apb_cut)
          fork
            while (!apb_stop) env.apb.write(SD_REG_IRQ_ENABLE, 32'h7, apb_error);
          join_none
        start = vif.cycle;
        forever begin
          @(posedge vif.clk);
          #3;
          if (cut_reached(cut, state)) break;
          if (vif.cycle - start > 200000) fail($sformatf("round %0d: cut %s never reached, %s", round, cut.name(), state));
        end
        apb_stop = 1;
        if (sd_model_abort_full(vif.cycle) != 0) full_at_reset++;
        quiet_before = watch.quiet_cycles;
        note($sformatf("round %0d: reset of %0d cycles at cycle %0d, %s after %0d records: %s", round, length,
                       vif.cycle, cut.name(), env.sink.records_taken, state));
        reset_now(length);
        if (length == 0) pulses++;

        // a beat presented and a register read set up in the first cycle
        // after the release
        top.fill_with_repeats(data, top.scaled(24 * 1024));
        env.source.send(s, top.make_instance(data, sd_seg_policy::mixed()));
        env.sink.ready_percent = 100;
        env.sink.stall_percent = 0;
        watch.clear();
        watch.stray_watch = 1;
        // The write cut in either phase must end with PSLVERR and leave
        // IRQ_ENABLE at its reset value.
        if (apb_cut) begin
          while (env.apb.busy) @(posedge vif.clk);
          if (!apb_error) fail($sformatf("round %0d: write cut by reset in its %s completed without PSLVERR", round,
                                         cut == CUT_APB_SETUP ? "setup phase" : "access phase"));
          env.apb.read(SD_REG_IRQ_ENABLE, value, slverr);
          if (slverr) fail("PSLVERR on a read right after reset");
          if (value != 0)
            fail($sformatf("round %0d: IRQ_ENABLE reads %08h after a write of 7 cut by reset, expected 0", round,
                           value));
        end else begin
          env.apb.read(SD_REG_ID, value, slverr);
          if (slverr || value != (SD_ID_VALUE | 32'(env.gear_build)))
            fail($sformatf("ID read in the first cycle after reset: %08h, PSLVERR %0d", value, slverr));
          env.apb.read(SD_REG_STATUS, value, slverr);
          if (slverr || value != 32'h1) fail($sformatf("STATUS %08h after reset, PSLVERR %0d", value, slverr));
        end
        if (watch.quiet_cycles - quiet_before < 2)
          fail($sformatf("only %0d cycles of the reset were checked", watch.quiet_cycles - quiet_before));
        check_first_beat(s, 150);
        watch.stray_watch = 0;

        // Software clears the index before it enables again. Every other
        // round keeps INDEX_BASE, so the old image is overwritten in place.
        c.free_refill = 1;
        if (round % 2 == 0) c.randomize_index();
        else c.locator_next = random64() >> 2;
        env.configure(c);

        // ABORT records outstanding start again from zero: with the record
        // port stalled, four ABORT writes to stream a are accepted and the
        // fifth is refused.
        env.sink.ready_percent = 0;
        for (int k = 0; k <= SD_ABORT_DEPTH; k++) begin
          env.apb.write(SD_REG_ABORT, 32'(16'(1) << a), slverr);
          if (slverr != (k == SD_ABORT_DEPTH))
            fail($sformatf("ABORT write %0d to stream %0d after reset %s", k, a, slverr ? "refused" : "accepted"));
        end
        env.apb.read_ok(SD_REG_ABORT_FULL, value);
        if (value != 32'(16'(1) << a)) fail($sformatf("ABORT_FULL reads %08h after four ABORT writes to stream %0d", value, a));
        env.sink.ready_percent = 100;
        cycles(2);
        env.wait_stream_drained(a);
        env.apb.write_ok(SD_REG_RELEASE, 32'(16'(1) << a));
        for (int k = 0; k < 6; k++) begin
          top.fill_with_repeats(data, $urandom_range(top.scaled(24 * 1024), 1));
          env.source.send($urandom_range(15, 0), top.make_instance(data, sd_seg_policy::random_policy()));
        end
        env.wait_drained();
        round_checks();
      end
      if (pulses == 0) fail("no reset pulse between two edges");
      note($sformatf("%0d resets came with ABORT_FULL set", full_at_reset));
      if (full_at_reset == 0) fail("no reset came with ABORT_FULL set");
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // abort_every

    // TLAST beats taken in the access phase of an ABORT or RELEASE write of
    // their stream and in the cycle after it
    task edge_watch();
      bit [15:0] abort_mask = 0;
      bit [15:0] release_mask = 0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          abort_mask = 0;
          release_mask = 0;
          continue;
        end
        if (vif.s_axis_tvalid && vif.s_axis_tready && vif.s_axis_tlast) begin
          if (abort_mask[vif.s_axis_tid]) tlast_in_abort_cycle++;
          if (release_mask[vif.s_axis_tid]) tlast_after_release++;
        end
        abort_mask = 0;
        release_mask = 0;
        if (vif.psel && vif.penable && vif.pready && vif.pwrite && !vif.pslverr && vif.pstrb == 4'hF) begin
          bit tlast_taken = vif.s_axis_tvalid && vif.s_axis_tready && vif.s_axis_tlast &&
                            vif.pwdata[vif.s_axis_tid];
          if (vif.paddr == SD_REG_ABORT) begin
            abort_mask = vif.pwdata[15:0];
            if (tlast_taken) tlast_in_abort_access++;
          end
          if (vif.paddr == SD_REG_RELEASE) begin
            release_mask = vif.pwdata[15:0];
            if (tlast_taken) tlast_in_release_access++;
          end
        end
      end
    endtask

    // Tiny files on every stream, so that most beats carry TLAST, after a
    // longer instance in some rounds, so that chunks are cut when the abort
    // comes. Returns once every stream has reached its tiny files.
    task tiny_files(int files, bit longer);
      sd_seg_policy trickle = new();
      longint start = vif.cycle;
      trickle.full_percent = 0;
      trickle.max_bytes = 1;
      for (int t = 0; t < SD_NUM_STREAMS; t++) begin
        if (longer) send_random(t, $urandom_range(6000, 2000), sd_seg_policy::full());
        for (int k = 0; k < files; k++) send_random(t, $urandom_range(2, 1), trickle);
      end
      for (int t = 0; t < SD_NUM_STREAMS; t++)
        while (env.source.pending[t].size() > files - 2) begin
          @(posedge vif.clk);
          if (vif.cycle - start > 100000) fail($sformatf("stream %0d did not reach its tiny files", t));
        end
    endtask

    task abort_every();
      sd_cfg c = new();
      int first[SD_NUM_STREAMS];
      int expected_markers[SD_NUM_STREAMS];
      bit [15:0] second;
      longint start;

      top.small_chunks(c);
      c.randomize_index();
      top.busy_memory();
      env.sink.ready_percent = 100;
      env.source.idle_percent = 0;
      env.sb.keep_log = 1;
      top.bring_up(c);
      fork
        edge_watch();
      join_none

      // ABORT and RELEASE of all sixteen streams while beats keep coming
      for (int round = 0; round < 6; round++) begin
        longint earlier = env.sb.abort_records;
        int writes = 1;
        tiny_files(40, round % 2 == 1);
        cycles($urandom_range(40, 0));
        case (round % 3)
          0: begin
            env.apb.write_ok(SD_REG_ABORT, 32'hFFFF);
            cycles($urandom_range(400, 20));
            env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
          end
          1: begin
            bit [11:0] addresses[$] = '{SD_REG_ABORT, SD_REG_RELEASE};
            bit [31:0] values[$] = '{32'hFFFF, 32'hFFFF};
            bit errors[$];
            env.apb.write_burst(addresses, values, errors);
            if (errors[0] || errors[1]) fail("PSLVERR on ABORT and RELEASE of every stream back to back");
          end
          default: begin
            bit [15:0] half = 16'($urandom_range(16'hFFFE, 1));
            bit [11:0] addresses[$] = '{SD_REG_ABORT, SD_REG_ABORT, SD_REG_ABORT};
            bit [31:0] values[$] = '{32'(half), 32'(~half), 32'hFFFF};
            bit errors[$];
            env.apb.write_burst(addresses, values, errors);
            if (errors[0] || errors[1] || errors[2]) fail("PSLVERR on three ABORT writes back to back");
            writes = 2;
            cycles($urandom_range(100, 1));
            env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
          end
        endcase
        cycles(2);
        env.wait_drained();
        check_drop(0, $sformatf("round %0d after RELEASE of every stream", round));
        if (env.sb.abort_records - earlier != 16 * writes)
          fail($sformatf("round %0d: %0d ABORT records, expected %0d", round, env.sb.abort_records - earlier,
                         16 * writes));
        note($sformatf("round %0d: TLAST beats in ABORT access phases %0d, in abort cycles %0d, in RELEASE access phases %0d, after RELEASE %0d",
                       round, tlast_in_abort_access, tlast_in_abort_cycle, tlast_in_release_access,
                       tlast_after_release));
      end
      if (tlast_in_abort_access == 0 || tlast_in_abort_cycle == 0 || tlast_in_release_access == 0 ||
          tlast_after_release == 0)
        fail("TLAST beats did not meet every edge of ABORT and RELEASE");

      // ABORT of every stream behind a record port stalled for tens of
      // thousands of cycles, RELEASE and new instances while it still stalls
      env.sink.ready_percent = 0;
      for (int t = 0; t < SD_NUM_STREAMS; t++) begin
        first[t] = records_of(t);
        send_random(t, $urandom_range(40000, 12000), sd_seg_policy::random_policy());
        send_random(t, $urandom_range(3000, 1), sd_seg_policy::random_policy(), chance(50));
      end
      start = vif.cycle;
      while (env.source.last_accept_cycle < start ||
             (vif.cycle - env.source.last_accept_cycle < 2000 && vif.cycle - start < 30000))
        @(posedge vif.clk);
      note($sformatf("record port stalled, input %s after %0d cycles", vif.s_axis_tready ? "still open" : "blocked",
                     vif.cycle - start));
      env.apb.write_ok(SD_REG_ABORT, 32'hFFFF);
      cycles($urandom_range(4000, 1000));
      second = 16'($urandom_range(16'hFFFF, 1));
      env.apb.write_ok(SD_REG_ABORT, 32'(second));
      check_drop(16'hFFFF, "after two ABORT writes with the record port stalled");
      cycles($urandom_range(3000, 500));
      env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
      for (int t = 0; t < SD_NUM_STREAMS; t++) begin
        expected_markers[t] = 1 + int'(second[t]);
        send_random(t, $urandom_range(12000, 1), sd_seg_policy::random_policy());
      end
      cycles($urandom_range(12000, 6000));
      check_drop(0, "after RELEASE with the record port stalled");
      note($sformatf("record port stalled for %0d cycles through two ABORT writes and a RELEASE",
                     vif.cycle - start));
      env.sink.ready_percent = 100;
      env.wait_drained();
      for (int t = 0; t < SD_NUM_STREAMS; t++) begin
        int markers = 0;
        for (int i = first[t]; i < records_of(t); i++)
          if (env.sb.received[t][i].kind == SD_KIND_ABORT) markers++;
        if (markers != expected_markers[t])
          fail($sformatf("stream %0d: %0d ABORT records after the stall, expected %0d", t, markers,
                         expected_markers[t]));
      end

      // every stream idle: ABORT and RELEASE of all, then RELEASE again
      begin
        longint earlier = env.sb.abort_records;
        env.apb.write_ok(SD_REG_ABORT, 32'hFFFF);
        cycles(2);
        env.wait_drained();
        cycles(50);
        if (env.sb.abort_records - earlier != 16)
          fail($sformatf("%0d ABORT records for sixteen idle streams", env.sb.abort_records - earlier));
        for (int t = 0; t < SD_NUM_STREAMS; t++) begin
          sd_record r = env.sb.received[t][$];
          if (r.kind != SD_KIND_ABORT || r.count != 0 || r.offset != 0)
            fail($sformatf("stream %0d: last record %s after ABORT of an idle stream", t, r.describe()));
        end
        env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
        env.apb.write_ok(SD_REG_RELEASE, 32'hFFFF);
        check_drop(0, "after RELEASE of idle streams");
      end
      for (int t = 0; t < SD_NUM_STREAMS; t++) send_random(t, $urandom_range(9000, 1), sd_seg_policy::random_policy());
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // irq_races

    // Cycle of the spill that finds the free list empty, from the last
    // bucket read of its chain, as in the push test. Each round sends one
    // chunk that spills and ends with a push that lets it finish.
    task spill_round(int s, ref int inserts, output longint anchor);
      int reads;
      longint begin_cycle;
      while (inserts < 3 || (inserts - 3) % 3 != 0) begin
        one_chunk(s);
        inserts++;
      end
      reads = watch.ar_cycles.size() + 1 + int'(watch.full_writes);
      begin_cycle = vif.cycle;
      send_random(s, $urandom_range(1500, 200), sd_seg_policy::full());
      while (watch.ar_cycles.size() < reads) begin
        @(posedge vif.clk);
        #2;
        if (vif.cycle - begin_cycle > 50000) fail("the chain was not read");
      end
      anchor = watch.ar_cycles[reads-1];
    endtask

    task finish_spill(ref int inserts, ref longint unsigned pushed[$]);
      push_counted(pushed);
      env.wait_drained();
      inserts++;
    endtask

    // One IRQ_STATUS write, or one IRQ_ENABLE write, placed cycle by cycle
    // around the cycle in which a spill finds the free list empty. The event
    // is dated by irq, which rises two cycles after it. Passes:
    //   0  clear of FREE_EMPTY alone
    //   1  clear of every bit
    //   2  clear of INDEX_ERROR alone, set beforehand by a read error
    //   3  IRQ_ENABLE set from 0, with the status bit not yet set or set
    task irq_races();
      sd_cfg c = new();
      int s = $urandom_range(14, 0);
      int inserts = 0;
      longint offset = 0;
      longint unsigned pushed[$];
      bit [31:0] fe = 32'(1) << SD_IRQ_FREE_EMPTY;
      bit [31:0] ie = 32'(1) << SD_IRQ_INDEX_ERROR;
      int kept_same_cycle = 0;
      int stays = 0;

      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = 0;
      c.chain_limit = 255;
      c.free_initial = 0;
      c.free_refill = 0;
      steady_memory(30);
      env.sink.ready_percent = 100;
      env.source.idle_percent = 0;
      top.bring_up(c);
      env.apb.write_ok(SD_REG_IRQ_ENABLE, fe);

      // calibration
      begin
        longint anchor;
        int first = watch.irq_rises.size();
        spill_round(s, inserts, anchor);
        while (watch.irq_rises.size() == first) begin
          @(posedge vif.clk);
          if (vif.cycle - anchor > 5000) fail("no irq when a spill found the free list empty");
        end
        offset = watch.irq_rises[first] - 2 - anchor;
        note($sformatf("FREE_EMPTY set %0d cycles after the last bucket read", offset));
        finish_spill(inserts, pushed);
      end

      for (int pass = 0; pass < 4; pass++)
        for (int k = 0; k < (pass == 0 ? 7 : pass == 3 ? 5 : 3); k++) begin
          int shift = k - (pass == 0 ? 3 : pass == 3 ? 2 : 1);
          longint anchor;
          longint event_cycle;
          longint expected_rise;
          bit [31:0] status;
          bit slverr;
          int first;

          // start with FREE_EMPTY clear, INDEX_ERROR set in pass 2 and the
          // enable clear in pass 3
          env.apb.write_ok(SD_REG_IRQ_ENABLE, pass == 3 ? 0 : fe);
          env.apb.write_ok(SD_REG_IRQ_STATUS, 32'h7);
          if (pass == 2) begin
            env.mem.read_error_numbers.push_back(int'(env.mem.read_bursts));
            one_chunk(s);
            env.mem.read_error_numbers.delete();
          end
          env.apb.read_ok(SD_REG_IRQ_STATUS, status);
          if (status != (pass == 2 ? ie : 0)) fail($sformatf("IRQ_STATUS %08h before round %0d.%0d", status, pass, k));
          cycles(3);
          first = watch.irq_rises.size();

          spill_round(s, inserts, anchor);
          event_cycle = anchor + offset;
          case (pass)
            0: write_at(event_cycle + shift, SD_REG_IRQ_STATUS, fe, slverr);
            1: write_at(event_cycle + shift, SD_REG_IRQ_STATUS, 32'h7, slverr);
            2: write_at(event_cycle + shift, SD_REG_IRQ_STATUS, ie, slverr);
            default: write_at(event_cycle + shift, SD_REG_IRQ_ENABLE, fe, slverr);
          endcase
          if (slverr) fail("PSLVERR on an interrupt register write");
          cycles(int'(offset) + 20);
          env.apb.read_ok(SD_REG_IRQ_STATUS, status);

          // irq follows IRQ_STATUS & IRQ_ENABLE one cycle later
          expected_rise = event_cycle + 2;
          if (pass == 3 && shift > 0) expected_rise = event_cycle + shift + 2;
          if (watch.irq_rises.size() == first)
            fail($sformatf("round %0d.%0d: irq never rose, write %0d cycles from the event", pass, k, shift));
          if (watch.irq_rises[first] != expected_rise)
            fail($sformatf("round %0d.%0d: irq rose in cycle %0d, expected %0d (event %0d, write %0d)", pass, k,
                           watch.irq_rises[first], expected_rise, event_cycle, event_cycle + shift));

          // a clear in the event's cycle or before it leaves the bit set
          if (pass <= 1 && shift <= 0 && !status[SD_IRQ_FREE_EMPTY])
            fail($sformatf("round %0d.%0d: FREE_EMPTY lost, clear in cycle %0d, event in cycle %0d (IRQ_STATUS %08h)",
                           pass, k, event_cycle + shift, event_cycle, status));
          if (pass <= 1 && shift == 0) kept_same_cycle++;
          if (pass <= 1 && shift > 0 && status[SD_IRQ_FREE_EMPTY]) stays++;
          if (pass == 2 && status != fe)
            fail($sformatf("round %0d.%0d: IRQ_STATUS %08h after clearing INDEX_ERROR %0d cycles from the FREE_EMPTY event",
                           pass, k, status, shift));
          if (pass == 3 && status != fe)
            fail($sformatf("round %0d.%0d: IRQ_STATUS %08h after setting the enable", pass, k, status));
          finish_spill(inserts, pushed);
        end
      note($sformatf("%0d clears in the event's own cycle kept FREE_EMPTY; after clears later than the event it was set again %0d times while the spill still waited",
                     kept_same_cycle, stays));
      env.irq_checks = 0;
      env.finish();
    endtask
  endclass

endpackage
