// Accesses in the first cycle after a reset of sd_delta, on every port

class sd_delta_first_access_tests extends sd_delta_data_tests;

  typedef struct {
    string     name;
    bit [11:0] addr;
    bit [31:0] reset_value;
  } register_t;

  // Offsets and reset values are typed in from the register map rather than
  // taken from the RTL include, so that a wrong constant there shows up.
  localparam bit [11:0] ADDR_ID = 12'h000;
  localparam bit [11:0] ADDR_CTRL = 12'h004;
  localparam bit [11:0] ADDR_STATUS = 12'h008;
  localparam bit [11:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam bit [11:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam bit [11:0] ADDR_ANCHOR_MASK = 12'h020;
  localparam bit [11:0] ADDR_DELTA_LIMIT = 12'h024;
  localparam bit [11:0] ADDR_COUNTERS = 12'h100;
  localparam int COUNTERS = 9;
  localparam bit [31:0] MASK_RESET = 32'h0F;
  localparam bit [31:0] LIMIT_RESET = 32'h1FFFF;

  // STATUS with nothing in the block
  localparam bit [31:0] STATUS_IDLE = 32'h1;
  localparam bit [31:0] STATUS_CLEARING = 32'h2;

  // The table clear takes 256 cycles and cannot start before the release.
  localparam int CLEAR_CYCLES = 256;
  localparam int CLEAR_LIMIT = 2000;

  sd_delta_vif_t vif;
  register_t     registers[$];

  // rst_n rises in cycle first_cycle - 2, the logic leaves reset at the edge
  // that starts first_cycle, and pready rises at the edge after it.
  longint        first_cycle;
  int            generation;

  // last transfer of access_at
  longint        setup_cycle;
  bit            setup_pready;
  longint        done_cycle;

  // offset from first_cycle of the first cycle in which STATUS reads IDLE
  int            idle_offset = -1;

  // how full the block was at the busy resets
  int            busy_resets;
  int            busy_parts_open;
  int            busy_inputs_stalled;

  function new(sd_delta_env env);
    super.new(env);
    vif = env.vif;
    registers.push_back('{"ID", ADDR_ID, 32'h5344_0110});
    registers.push_back('{"CTRL", ADDR_CTRL, 32'h0});
    registers.push_back('{"STATUS", ADDR_STATUS, STATUS_CLEARING});
    registers.push_back('{"IRQ_STATUS", ADDR_IRQ_STATUS, 32'h0});
    registers.push_back('{"IRQ_ENABLE", ADDR_IRQ_ENABLE, 32'h0});
    registers.push_back('{"ANCHOR_MASK", ADDR_ANCHOR_MASK, MASK_RESET});
    registers.push_back('{"DELTA_LIMIT", ADDR_DELTA_LIMIT, LIMIT_RESET});
    for (int n = 0; n < COUNTERS; n++) begin
      registers.push_back('{$sformatf("counter %0d LO", n), ADDR_COUNTERS + 12'(8 * n), 32'h0});
      registers.push_back('{$sformatf("counter %0d HI", n), ADDR_COUNTERS + 12'(8 * n + 4), 32'h0});
    end
  endfunction

  // Timing

  // Returns one time unit after the edge that starts the given cycle.
  task at_cycle(longint target);
    if (vif.cycle >= target) fail($sformatf("bench missed cycle %0d, now at %0d", target, vif.cycle));
    do begin
      @(posedge vif.clk);
      #1;
    end while (vif.cycle < target);
  endtask

  task cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Reset

  task reset_enter();
    while (env.apb.busy) @(posedge vif.clk);
    @(posedge vif.clk);
    #3;
    env.reset_enter();
    generation++;
  endtask

  // rst_n rises 2 to 8 units after an edge, so the count of edges to the
  // release must not depend on where in the cycle it rises.
  task reset_leave(int low_cycles);
    repeat (low_cycles) @(posedge vif.clk);
    #2;
    repeat ($urandom_range(6, 0)) #1;
    env.reset_leave();
    first_cycle = vif.cycle + 2;
    fork
      watch_release(generation);
    join_none
  endtask

  task reset_block(int low_cycles);
    reset_enter();
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    reset_leave(low_cycles);
  endtask

  // Outputs stay low up to the first cycle, pready too in that cycle, and no
  // delta or record beat leaves until a beat of new input has been accepted.
  // The sinks are ready from the first cycle on.
  task watch_release(int watched);
    longint accepted = env.source.beats_accepted;
    forever begin
      @(negedge vif.clk);
      if (generation != watched || !vif.rst_n) break;
      if (vif.cycle <= first_cycle && (vif.s_axis_tready || vif.pready || vif.irq))
        error($sformatf("cycle %0d, %0d before the first cycle after the release: TREADY %0d PREADY %0d irq %0d",
                        vif.cycle, first_cycle - vif.cycle, vif.s_axis_tready, vif.pready, vif.irq));
      if (vif.cycle == first_cycle && !(vif.m_axis_delta_tready && vif.m_axis_result_tready))
        fail("bench sinks not ready in the first cycle after the release");
      if (env.source.beats_accepted == accepted && (vif.m_axis_delta_tvalid || vif.m_axis_result_tvalid))
        error($sformatf("output beat in cycle %0d (first cycle after the release %0d) before any input since the reset: delta TVALID %0d, result TVALID %0d",
                        vif.cycle, first_cycle, vif.m_axis_delta_tvalid, vif.m_axis_result_tvalid));
      if (env.source.beats_accepted != accepted && vif.cycle > first_cycle) break;
    end
  endtask

  // APB

  // One transfer with its setup phase in the given cycle. It returns at the
  // falling edge of the access phase that completes it with the bus still
  // driven, so that another transfer can follow back to back.
  task access_at(longint setup, bit write, bit [11:0] addr, bit [31:0] data, output bit [31:0] rdata,
                 output bit slverr, output longint done);
    env.apb.busy = 1;
    at_cycle(setup);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? data : $urandom;
    vif.pstrb = write ? 4'hF : 4'($urandom);
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    setup_cycle = vif.cycle;
    setup_pready = vif.pready;
    @(posedge vif.clk);
    #1;
    vif.penable = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready) break;
      if (vif.cycle - setup > 64) fail($sformatf("PREADY low for 64 cycles after a setup phase in cycle %0d", setup));
      @(posedge vif.clk);
      #1;
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    done = vif.cycle;
    done_cycle = done;
  endtask

  task end_access();
    @(posedge vif.clk);
    #1;
    env.apb.idle();
    env.apb.busy = 0;
  endtask

  // The first transfer is set up in the first cycle after the release, in
  // which pready is still low, and must complete in its first access phase.
  task first_access(bit write, bit [11:0] addr, bit [31:0] data, string what, output bit [31:0] rdata,
                    output bit slverr);
    longint done;
    access_at(first_cycle, write, addr, data, rdata, slverr, done);
    if (setup_cycle != first_cycle) fail($sformatf("%s set up in cycle %0d, not %0d", what, setup_cycle, first_cycle));
    if (setup_pready) error($sformatf("%s: PREADY high in the first cycle after the release", what));
    if (done != first_cycle + 1)
      error($sformatf("%s, set up in the first cycle after the release, completed %0d cycles later", what,
                      done - first_cycle));
  endtask

  function void expect_read(string what, bit [31:0] value, bit slverr, bit [31:0] want);
    if (slverr) error($sformatf("%s: PSLVERR", what));
    else if (value != want) error($sformatf("%s: reads %08h, expected %08h", what, value, want));
  endfunction

  function void expect_write(string what, bit slverr, bit refused);
    if (slverr && !refused) error({what, ": got PSLVERR"});
    if (!slverr && refused) error({what, ": completed without PSLVERR"});
  endfunction

  // STATUS reads back to back from a setup phase in the given cycle until
  // CLEARING is clear. Returns the access phases of the last read with
  // CLEARING and of the first without. With enabled set, a beat taken in
  // the first cycle without CLEARING may already clear IDLE.
  task poll_clearing(longint setup, bit enabled, string when, output longint last_clearing,
                     output longint first_clear);
    bit [31:0] value;
    bit slverr;
    longint done;
    last_clearing = -1;
    first_clear = -1;
    while (first_clear < 0) begin
      access_at(setup, 1'b0, ADDR_STATUS, 0, value, slverr, done);
      if (slverr) error($sformatf("%s: PSLVERR on a STATUS read", when));
      else if (value == STATUS_CLEARING) last_clearing = done;
      else begin
        first_clear = done;
        if (value != STATUS_IDLE && !(enabled && value == 0))
          error($sformatf("%s: STATUS reads %08h in cycle %0d after %08h", when, value, done - first_cycle,
                          STATUS_CLEARING));
      end
      if (done - first_cycle > CLEAR_LIMIT)
        fail($sformatf("%s: STATUS.CLEARING still set %0d cycles after the release", when, CLEAR_LIMIT));
      setup = done + 1;
    end
  endtask

  // Block states before a reset

  // Registers away from their reset values, counters and IRQ_STATUS not zero
  task load_registers(int min_limit = 1000);
    int masks[] = '{'h03, 'h07, 'h1F, 'h3F};
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    env.enable(masks[$urandom_range(3, 0)], $urandom_range(60000, min_limit));
    env.apb.write_ok(ADDR_IRQ_ENABLE, 32'hF);
    repeat (2) begin
      bytes_t base = random_bytes($urandom_range(3000, 500));
      env.send_job(base, edit(base, 3, 32), 8'($urandom), KEEP_RANDOM, SEG_MIXED);
    end
    env.wait_done();
    if (!vif.irq) error("irq low after two records with IRQ_ENABLE set");
  endtask

  // Takes beats of one stalled stream one at a time, never a TLAST beat.
  // Returns the beats taken.
  task take_beats(bit is_delta, int count, output int taken);
    longint start = vif.cycle;
    taken = 0;
    while (taken < count && vif.cycle - start < 40000) begin
      @(negedge vif.clk);
      if (is_delta ? vif.m_axis_delta_tvalid && !vif.m_axis_delta_tlast :
          vif.m_axis_result_tvalid && !vif.m_axis_result_tlast) begin
        @(posedge vif.clk);
        #2;
        if (is_delta) vif.m_axis_delta_tready = 1'b1;
        else vif.m_axis_result_tready = 1'b1;
        @(posedge vif.clk);
        #2;
        taken++;
      end
    end
  endtask

  // A record half sent, a delta job in the match unit with its delta
  // started and held, and the input stopped in a part. The literal run of
  // the delta target keeps the match unit busy once the delta sink stops.
  // DELTA_LIMIT stays above 20,000, because a limit below the first COPY
  // and INSERT of 4,096 (4,103 bytes) leaves a delta of one TLAST beat.
  task fill_block();
    bytes_t base = random_bytes(8192);
    bytes_t target = cat(slice(base, 0, 3000), random_bytes(16000));
    int record_beats = $urandom_range(7, 1);
    int records_taken, deltas_taken, stalled;
    longint start;
    load_registers(20000);
    env.set_ready(READY_NEVER, READY_NEVER);
    void'(env.send_part(1'b0, 8'($urandom), random_bytes($urandom_range(900, 100))));
    env.send_job(base, target, 8'($urandom));
    void'(env.send_part(1'b0, 8'($urandom), random_bytes(12000)));
    take_beats(1'b0, record_beats, records_taken);
    take_beats(1'b1, 2, deltas_taken);
    if (records_taken != record_beats || deltas_taken != 2)
      error($sformatf("before a busy reset: %0d of %0d record beats and %0d of 2 delta beats taken",
                      records_taken, record_beats, deltas_taken));
    stalled = 0;
    start = vif.cycle;
    while (stalled < 64 && env.source.busy() && vif.cycle - start < 20000) begin
      @(negedge vif.clk);
      stalled = vif.s_axis_tvalid && !vif.s_axis_tready ? stalled + 1 : 0;
    end
    busy_resets++;
    if (env.source.beat_index > 0) busy_parts_open++;
    if (stalled >= 64) busy_inputs_stalled++;
    note($sformatf("busy reset in cycle %0d: %0d record beats and 2 delta beats taken, part open %0d, input stalled %0d",
                   vif.cycle, records_taken, env.source.beat_index > 0, stalled >= 64));
  endtask

  function string reset_kind(bit busy);
    if (busy) return "a busy";
    return "an idle";
  endfunction

  task prepare(bit busy);
    if (busy) fill_block();
    else load_registers();
  endtask

  // After a round the block must start over: the clear ends, jobs run
  // against the model and the counters hold only their records.
  task start_over(string when);
    while (env.apb.busy) @(posedge vif.clk);
    env.wait_status(1, 1'b0, CLEAR_LIMIT, {"STATUS.CLEARING still set ", when});
    env.set_ready(READY_RANDOM, READY_RANDOM);
    env.apb.write_ok(ADDR_CTRL, 32'h1);
    repeat (3) begin
      bytes_t base = random_bytes($urandom_range(4000, 200));
      env.send_job(base, edit(base, 4, 32), 8'($urandom), KEEP_RANDOM, SEG_MIXED);
    end
    env.wait_done();
    env.check_counters();
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
  endtask

  // Register test

  // Every register read, and every kind of write, as the first access after
  // a reset. Power-up gives a STATUS read, then every register back to back.
  task reset_first_regs();
    bit [31:0] value;
    bit slverr;
    longint done;
    typedef struct {
      bit [11:0] addr;
      bit [31:0] data;
      bit        refused;
      bit [31:0] after;
      string     what;
    } write_t;
    write_t writes[$];

    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    reset_leave($urandom_range(6, 2));
    first_access(1'b0, ADDR_STATUS, 0, "STATUS read after power-up", value, slverr);
    expect_read("STATUS in the first access after power-up", value, slverr, STATUS_CLEARING);
    done = done_cycle;
    foreach (registers[i]) begin
      access_at(done + 1, 1'b0, registers[i].addr, 0, value, slverr, done);
      expect_read({registers[i].name, " after power-up"}, value, slverr, registers[i].reset_value);
    end
    end_access();
    note($sformatf("power-up: %0d registers read by cycle %0d of the clear", registers.size(), done - first_cycle));
    start_over("after power-up");

    // Configuration writes are refused while the table clears, because
    // STATUS.IDLE is clear. The others take effect.
    writes.push_back('{ADDR_ANCHOR_MASK, 32'h33, 1'b1, MASK_RESET, "ANCHOR_MASK write"});
    writes.push_back('{ADDR_DELTA_LIMIT, 32'h1234, 1'b1, LIMIT_RESET, "DELTA_LIMIT write"});
    writes.push_back('{ADDR_CTRL, 32'h1, 1'b0, 32'h1, "CTRL write"});
    writes.push_back('{ADDR_IRQ_ENABLE, 32'h6, 1'b0, 32'h6, "IRQ_ENABLE write"});
    writes.push_back('{ADDR_IRQ_STATUS, 32'hF, 1'b0, 32'h0, "IRQ_STATUS write of ones"});
    writes.push_back('{ADDR_ID, 32'h0, 1'b1, 32'h5344_0110, "ID write"});

    for (int busy = 0; busy < 2; busy++) begin
      string context_name = reset_kind(busy[0]);
      foreach (registers[i]) begin
        string what = $sformatf("%s in the first access after %s reset", registers[i].name, context_name);
        prepare(busy);
        reset_block($urandom_range(6, 1));
        first_access(1'b0, registers[i].addr, 0, what, value, slverr);
        expect_read(what, value, slverr, registers[i].reset_value);
        end_access();
        start_over(what);
      end
      foreach (writes[i]) begin
        string what = $sformatf("%s in the first access after %s reset", writes[i].what, context_name);
        prepare(busy);
        reset_block($urandom_range(6, 1));
        first_access(1'b1, writes[i].addr, writes[i].data, what, value, slverr);
        expect_write(what, slverr, writes[i].refused);
        access_at(done_cycle + 1, 1'b0, writes[i].addr, 0, value, slverr, done);
        expect_read({what, ", read back"}, value, slverr, writes[i].after);
        access_at(done + 1, 1'b0, ADDR_STATUS, 0, value, slverr, done);
        expect_read({what, ", STATUS after it"}, value, slverr, STATUS_CLEARING);
        end_access();
        start_over(what);
      end
    end
    note($sformatf("%0d busy resets, %0d with a part open and %0d with the input stalled", busy_resets,
                   busy_parts_open, busy_inputs_stalled));
    if (busy_parts_open == 0) error("no busy reset had a part open");
  endtask

  // Input test

  // A delta job's first beat is at the port in the first cycle after the
  // release. TREADY must stay low while STATUS reads CLEARING and until
  // CTRL.ENABLE is set, either in the first access or after the clear.
  // STATUS is read every other cycle, in the odd or the even cycles after
  // the first, so that a round of each kind sees every cycle of the clear.
  task first_beat_round(bit enable_first, bit even, string when);
    bytes_t base = random_bytes($urandom_range(6000, 1000));
    bytes_t target = edit(base, 6, 48);
    bit [31:0] value;
    bit slverr;
    longint last_clearing, first_clear, enable_done, first_ready;
    env.source.hold = 1;
    void'(env.send_part(1'b1, 8'($urandom), base, KEEP_RANDOM, SEG_MIXED));
    void'(env.send_part(1'b0, 8'($urandom), target, KEEP_RANDOM, SEG_MIXED));
    reset_leave($urandom_range(6, 1));
    first_ready = -1;
    enable_done = -1;
    fork
      begin
        at_cycle(first_cycle - 1);
        #1;
        env.source.hold = 0;
        at_cycle(first_cycle);
        @(negedge vif.clk);
        if (!vif.s_axis_tvalid) fail($sformatf("%s: no beat at the port in the first cycle", when));
        while (first_ready < 0) begin
          if (vif.s_axis_tready) first_ready = vif.cycle;
          else if (vif.cycle - first_cycle > CLEAR_LIMIT + 200) fail($sformatf("%s: TREADY never rose", when));
          else @(negedge vif.clk);
        end
      end
      begin
        if (enable_first) begin
          first_access(1'b1, ADDR_CTRL, 32'h1, {"CTRL.ENABLE write ", when}, value, slverr);
          expect_write({"CTRL.ENABLE write in the first access ", when}, slverr, 1'b0);
          enable_done = first_cycle + 1;
        end else begin
          first_access(1'b0, ADDR_STATUS, 0, {"STATUS read ", when}, value, slverr);
          expect_read({"STATUS in the first access ", when}, value, slverr, STATUS_CLEARING);
        end
        if (even) end_access();
        poll_clearing(done_cycle + (even ? 2 : 1), enable_first, when, last_clearing, first_clear);
        end_access();
        if (!enable_first) begin
          cycles($urandom_range(40, 1));
          access_at(vif.cycle + 1, 1'b1, ADDR_CTRL, 32'h1, value, slverr, enable_done);
          expect_write({"CTRL.ENABLE write after the clear ", when}, slverr, 1'b0);
          end_access();
        end
      end
    join
    note($sformatf("%s: from the first cycle (%0d), STATUS read CLEARING last in cycle %0d and clear in %0d, CTRL.ENABLE written in %0d, TREADY high in %0d",
                   when, first_cycle, last_clearing - first_cycle, first_clear - first_cycle, enable_done - first_cycle,
                   first_ready - first_cycle));
    if (first_ready <= last_clearing)
      error($sformatf("%s: TREADY high in cycle %0d, STATUS read CLEARING in cycle %0d", when,
                      first_ready - first_cycle, last_clearing - first_cycle));
    if (first_ready <= enable_done)
      error($sformatf("%s: TREADY high in cycle %0d, before the end of the CTRL.ENABLE write in cycle %0d", when,
                      first_ready - first_cycle, enable_done - first_cycle));
    env.wait_done();
    env.check_counters();
  endtask

  task reset_first_beat();
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    first_beat_round(1'b1, 1'b0, "after power-up");
    for (int round = 0; round < 8; round++) begin
      bit busy = round % 2;
      bit enable_first = round % 4 < 2;
      bit even = round >= 4;
      prepare(busy);
      reset_enter();
      env.set_ready(READY_ALWAYS, READY_ALWAYS);
      first_beat_round(enable_first, even, $sformatf("after %s reset, round %0d", reset_kind(busy), round));
    end
    if (busy_parts_open == 0) error("no busy reset had a part open");
  endtask

  // Configuration at the end of the clear

  // Jobs whose records and deltas depend on ANCHOR_MASK and DELTA_LIMIT
  task config_jobs();
    env.set_ready(READY_RANDOM, READY_ALWAYS);
    env.apb.write_ok(ADDR_CTRL, 32'h1);
    repeat (3) begin
      bytes_t base = random_bytes($urandom_range(5000, 2000));
      bytes_t target = insert_block(edit(base, 3, 16), $urandom_range(1500, 100), random_bytes(400));
      env.send_job(base, target, 8'($urandom));
    end
    env.wait_done();
    env.check_counters();
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
  endtask

  // Finds the first cycle in which STATUS reads IDLE from two runs of STATUS
  // reads, one in the odd and one in the even cycles of the clear.
  task find_idle_cycle();
    bit [31:0] value;
    bit slverr;
    longint done, last_clearing, first_clear;
    int odd_offset, even_offset;

    // power-up, with a configuration write refused in the first access
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    reset_leave($urandom_range(6, 2));
    first_access(1'b1, ADDR_ANCHOR_MASK, 32'h33, "ANCHOR_MASK write after power-up", value, slverr);
    expect_write("ANCHOR_MASK write in the first access after power-up", slverr, 1'b1);
    poll_clearing(done_cycle + 1, 1'b0, "after power-up", last_clearing, first_clear);
    odd_offset = int'(first_clear - first_cycle);
    access_at(first_clear + 1, 1'b0, ADDR_ANCHOR_MASK, 0, value, slverr, done);
    expect_read("ANCHOR_MASK after the write refused at power-up", value, slverr, MASK_RESET);
    end_access();
    start_over("after power-up");

    // busy reset, STATUS read in the first access and then in even cycles
    prepare(1'b1);
    reset_block($urandom_range(6, 1));
    first_access(1'b0, ADDR_STATUS, 0, "STATUS read after a busy reset", value, slverr);
    expect_read("STATUS in the first access after a busy reset", value, slverr, STATUS_CLEARING);
    end_access();
    poll_clearing(done_cycle + 2, 1'b0, "after a busy reset", last_clearing, first_clear);
    end_access();
    even_offset = int'(first_clear - first_cycle);
    start_over("after the busy reset");

    note($sformatf("first STATUS read without CLEARING in cycle %0d of the odd run and %0d of the even run, counted from the first cycle after the release",
                   odd_offset, even_offset));
    if (odd_offset % 2 != 1 || even_offset % 2 != 0) fail("STATUS reads out of their cycles");
    if (odd_offset - even_offset != 1 && even_offset - odd_offset != 1)
      error($sformatf("the clear ends in cycle %0d after power-up and in cycle %0d after a reset", odd_offset,
                      even_offset));
    idle_offset = odd_offset < even_offset ? odd_offset : even_offset;
    if (idle_offset < CLEAR_CYCLES)
      error($sformatf("STATUS.CLEARING clear in cycle %0d after the release, the table clear takes %0d",
                      idle_offset, CLEAR_CYCLES));
  endtask

  // A configuration write whose access phase is the first cycle with IDLE
  // set takes effect, and one in the cycle before is refused. CTRL.ENABLE
  // set in the first access refuses it as well.
  task config_round(bit busy, bit [11:0] addr, int at, bit enable_first);
    bit is_mask = addr == ADDR_ANCHOR_MASK;
    bit [31:0] data = is_mask ? 32'(8'h03 << $urandom_range(3, 0)) : 32'($urandom_range(300, 60));
    bit refused = at < idle_offset || enable_first;
    bit [31:0] value;
    bit slverr;
    longint done;
    string what = is_mask ? "ANCHOR_MASK" : "DELTA_LIMIT";
    what = $sformatf("%s write in cycle %0d after %s reset", what, at, reset_kind(busy));
    if (enable_first) what = {what, " with CTRL.ENABLE set"};
    prepare(busy);
    reset_block($urandom_range(6, 1));
    if (enable_first) begin
      first_access(1'b1, ADDR_CTRL, 32'h1, "CTRL.ENABLE write", value, slverr);
      expect_write("CTRL.ENABLE write in the first access", slverr, 1'b0);
    end else begin
      first_access(1'b0, ADDR_STATUS, 0, "STATUS read", value, slverr);
      expect_read("STATUS in the first access", value, slverr, STATUS_CLEARING);
    end
    end_access();
    access_at(first_cycle + at - 1, 1'b1, addr, data, value, slverr, done);
    if (done != first_cycle + at) fail($sformatf("%s: access phase in cycle %0d", what, done - first_cycle));
    expect_write(what, slverr, refused);
    access_at(done + 1, 1'b0, ADDR_STATUS, 0, value, slverr, done);
    expect_read({what, ", STATUS after it"}, value, slverr, STATUS_IDLE);
    access_at(done + 1, 1'b0, addr, 0, value, slverr, done);
    expect_read({what, ", read back"}, value, slverr, refused ? (is_mask ? MASK_RESET : LIMIT_RESET) : data);
    end_access();
    if (!refused) begin
      if (is_mask) env.anchor_mask = int'(data);
      else env.delta_limit = int'(data);
      sd_dm_config(env.anchor_mask, env.delta_limit);
    end
    config_jobs();
  endtask

  task clearing_end_config();
    find_idle_cycle();
    for (int busy = 0; busy < 2; busy++)
      for (int i = 0; i < 2; i++) begin
        bit [11:0] addr = i == 0 ? ADDR_ANCHOR_MASK : ADDR_DELTA_LIMIT;
        config_round(busy[0], addr, idle_offset - 1, 1'b0);
        config_round(busy[0], addr, idle_offset, 1'b0);
      end
    config_round(1'b0, ADDR_ANCHOR_MASK, idle_offset, 1'b1);
    config_round(1'b1, ADDR_DELTA_LIMIT, idle_offset, 1'b1);
  endtask

  task run(input string name, output bit found);
    found = 1;
    case (name)
      "reset_first_regs": reset_first_regs();
      "reset_first_beat": reset_first_beat();
      "clearing_end_config": clearing_end_config();
      default: found = 0;
    endcase
  endtask
endclass

task automatic run_first_access_test(input string name, output bit found);
  sd_delta_first_access_tests tests = new(env);
  tests.run(name, found);
endtask
