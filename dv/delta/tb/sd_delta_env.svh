// Bench environment of sd_delta

// The tests drive the bench through this class only:
//
//   reset(cycles)            rst_n low for the given cycles, then released, and
//                            three more edges so that the block is out of reset;
//                            the input queue, the scoreboard and the model start
//                            over, with the configuration at its reset values
//   reset_enter/reset_leave  the two halves of reset, for tests that place them
//   apb_write(addr, data, slverr), apb_read(addr, data, slverr)
//                            one APB4 access each, with the PSLVERR seen
//   enable(mask, limit)      wait for STATUS.IDLE with ENABLE clear, write
//                            ANCHOR_MASK and DELTA_LIMIT (model too), set
//                            CTRL.ENABLE and wait for STATUS.CLEARING to clear;
//                            a base part waiting for its target keeps the block
//                            busy, so call it with the input drained
//   send_part(is_base, tag, bytes, keep, seg, keeps)
//                            queue one part on s_axis; the beats go to the model
//                            as they are accepted
//   send_job(base, target, tag, keep, seg)
//                            base part (when base.size() > 0) and target part
//   set_ready(delta_mode, result_mode)
//                            ready pattern of each sink (sd_delta_ready_e)
//   wait_done(timeout)       wait until every part is taken and every record
//                            and delta of the model's jobs has been checked;
//                            an error after timeout cycles
//   errors()                 errors so far; finish() prints the result line
//   perf_begin(), perf_end(cycles, bytes)
//                            input bytes accepted and cycles from perf_begin to
//                            the last output beat, for rates
//
// Checks report through error(), which counts and goes on up to +max_errors,
// and fail(), which ends the test at once.
class sd_delta_env;
  sd_delta_vif_t      vif;
  sd_delta_apb_driver apb;
  sd_delta_scoreboard sb;
  sd_delta_source     source;
  sd_delta_sink       delta_sink;
  sd_delta_sink       result_sink;

  int                 anchor_mask = 'h0F;
  int                 delta_limit = 'h1FFFF;

  longint             watchdog_cycles = 200000;
  longint             perf_cycle;
  longint             perf_bytes;

  function new(sd_delta_vif_t vif);
    this.vif = vif;
    apb = new(vif);
    sb = new();
    source = new(vif, sb);
    delta_sink = new(vif, sb, 1'b1);
    result_sink = new(vif, sb, 1'b0);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  function void start();
    apb.idle();
    sd_dm_reset();
    sd_dm_config(anchor_mask, delta_limit);
    fork
      source.run();
      delta_sink.run();
      result_sink.run();
      watchdog();
    join_none
  endfunction

  // Reset

  // The agents look at rst_n one time unit after each rising edge, and
  // raising it two units after the edge keeps a one-cycle reset visible.
  task reset(int cycles = 4);
    @(posedge vif.clk);
    #3;
    reset_enter();
    repeat (cycles) @(posedge vif.clk);
    #2;
    reset_leave();
    repeat (3) @(posedge vif.clk);
  endtask

  function void reset_enter();
    vif.rst_n = 1'b0;
    source.flush();
    sb.clear();
    sd_dm_reset();
    anchor_mask = SD_DELTA_ANCHOR_MASK_RESET;
    delta_limit = SD_DELTA_LIMIT_RESET;
    sd_dm_config(anchor_mask, delta_limit);
  endfunction

  function void reset_leave();
    vif.rst_n = 1'b1;
  endfunction

  // Registers

  task apb_write(input bit [11:0] addr, input bit [31:0] data, output bit slverr);
    apb.write(addr, data, slverr);
  endtask

  task apb_read(input bit [11:0] addr, output bit [31:0] data, output bit slverr);
    apb.read(addr, data, slverr);
  endtask

  task wait_status(int bit_index, bit value, longint limit, string what);
    bit [31:0] status;
    longint start = vif.cycle;
    forever begin
      apb.read_ok(SD_DELTA_REG_STATUS, status);
      if (status[bit_index] == value) break;
      if (vif.cycle - start > limit) begin
        error($sformatf("%s after %0d cycles (STATUS %08h), %s", what, limit, status,
                        sb.pending_summary()));
        break;
      end
      repeat (8) @(posedge vif.clk);
    end
  endtask

  task enable(int mask = SD_DELTA_ANCHOR_MASK_RESET, int limit = SD_DELTA_LIMIT_RESET);
    bit refused;
    apb.write_ok(SD_DELTA_REG_CTRL, 0);
    wait_status(SD_DELTA_STATUS_IDLE, 1'b1, 100000, "STATUS.IDLE still clear");
    apb.write(SD_DELTA_REG_ANCHOR_MASK, 32'(mask), refused);
    if (refused) error($sformatf("ANCHOR_MASK write of %02h refused", mask));
    else anchor_mask = mask;
    apb.write(SD_DELTA_REG_DELTA_LIMIT, 32'(limit), refused);
    if (refused) error($sformatf("DELTA_LIMIT write of %0d refused", limit));
    else delta_limit = limit;
    sd_dm_config(anchor_mask, delta_limit);
    apb.write_ok(SD_DELTA_REG_CTRL, 32'h1 << SD_DELTA_CTRL_ENABLE);
    wait_status(SD_DELTA_STATUS_CLEARING, 1'b0, 1000, "STATUS.CLEARING still set");
  endtask

  // Input

  function sd_delta_part send_part(bit is_base, bit [7:0] tag, byte unsigned bytes[],
                                   sd_delta_keep_e keep = KEEP_DENSE, sd_delta_seg_e seg = SEG_PLAIN,
                                   bit [7:0] keeps[$] = {});
    sd_delta_part part = new(is_base, tag, bytes);
    part.build(keep, seg, keeps);
    source.send(part);
    return part;
  endfunction

  function void send_job(byte unsigned base[], byte unsigned target[], bit [7:0] tag,
                         sd_delta_keep_e keep = KEEP_DENSE, sd_delta_seg_e seg = SEG_PLAIN);
    if (base.size() > 0) void'(send_part(1'b1, 8'($urandom), base, keep, seg));
    void'(send_part(1'b0, tag, target, keep, seg));
  endfunction

  function void set_ready(sd_delta_ready_e delta_mode, sd_delta_ready_e result_mode);
    delta_sink.set_mode(delta_mode);
    result_sink.set_mode(result_mode);
  endfunction

  // Waiting

  function bit done();
    return !source.busy() && sb.drained();
  endfunction

  task wait_done(longint timeout = 2000000);
    longint start = vif.cycle;
    while (!done()) begin
      @(posedge vif.clk);
      if (vif.cycle - start > timeout) begin
        error($sformatf("not done after %0d cycles: %0d parts and %0d beats still to send, %s",
                        timeout, source.parts.size(), source.presenting, sb.pending_summary()));
        break;
      end
    end
  endtask

  // No accepted beat and no output beat for watchdog_cycles while work is
  // left is a hang, unless a sink is held off on purpose.
  task watchdog();
    forever begin
      longint last;
      @(posedge vif.clk);
      if (done() || delta_sink.mode == READY_NEVER || result_sink.mode == READY_NEVER || source.hold ||
          !vif.rst_n)
        continue;
      last = source.last_accept_cycle;
      if (delta_sink.last_beat_cycle > last) last = delta_sink.last_beat_cycle;
      if (result_sink.last_beat_cycle > last) last = result_sink.last_beat_cycle;
      if (vif.cycle - last > watchdog_cycles)
        fail($sformatf("no progress for %0d cycles: %0d parts left, %s", watchdog_cycles,
                       source.parts.size(), sb.pending_summary()));
    end
  endtask

  function int errors();
    return error_count;
  endfunction

  // Performance

  function void perf_begin();
    perf_cycle = vif.cycle;
    perf_bytes = source.bytes_accepted;
  endfunction

  function void perf_end(output longint cycles, output longint bytes);
    longint last = sb.last_output_cycle > source.last_accept_cycle ? sb.last_output_cycle :
                   source.last_accept_cycle;
    cycles = last - perf_cycle + 1;
    bytes = source.bytes_accepted - perf_bytes;
  endfunction

  // End of test

  // The counters must hold the sums of the records checked since reset.
  task check_counters();
    longint unsigned value;
    for (int n = 0; n < SD_DELTA_NUM_COUNTERS; n++) begin
      apb.read_counter(n, value);
      if (value != sb.totals[n])
        error($sformatf("counter %0d reads %0d, the records checked add up to %0d", n, value,
                        sb.totals[n]));
    end
  endtask

  task finish();
    wait_done();
    if (vif.rst_n) begin
      check_counters();
      wait_status(SD_DELTA_STATUS_IDLE, 1'b1, 10000, "STATUS.IDLE clear at the end");
    end
    note($sformatf("%0d records and %0d deltas checked, %0d delta bytes, %0d input bytes in %0d cycles",
                   sb.records_checked, sb.deltas_checked, sb.delta_bytes_checked,
                   source.bytes_accepted, vif.cycle));
    begin
      string keeps = "", statuses = "";
      foreach (sb.last_keep_seen[i]) keeps = {keeps, $sformatf(" %0d", sb.last_keep_seen[i])};
      for (int b = 0; b <= SD_DELTA_ST_TARGET_TOO_LONG; b++)
        statuses = {statuses, $sformatf(" %0d", sb.status_seen[b])};
      note({"last delta beats with 0 to 8 bytes:", keeps, ", records with status bits 0 to 5:", statuses});
    end
    finish_test();
  endtask
endclass
