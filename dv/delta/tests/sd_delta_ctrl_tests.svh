// Register, counter, interrupt, credit, reset and error tests of sd_delta

// Input monitor: first beats of parts as they are accepted
longint ctrl_part_starts[$];
bit     ctrl_part_kinds [$];
longint ctrl_target_starts;
bit     ctrl_part_open;

always @(negedge clk) begin
  if (!tb.rst_n) ctrl_part_open = 1'b0;
  else if (tb.s_axis_tvalid && tb.s_axis_tready) begin
    if (!ctrl_part_open) begin
      ctrl_part_starts.push_back(tb.cycle);
      ctrl_part_kinds.push_back(tb.s_axis_tuser);
      if (!tb.s_axis_tuser) ctrl_target_starts++;
    end
    ctrl_part_open = !tb.s_axis_tlast;
  end
end

// Timing

task automatic ctrl_cycles(int count);
  repeat (count) @(posedge clk);
endtask

// Returns one time unit after the rising edge that starts the given cycle.
task automatic ctrl_at_cycle(longint target);
  if (tb.cycle >= target) fail($sformatf("bench missed cycle %0d, now at %0d", target, tb.cycle));
  do begin
    @(posedge clk);
    #1;
  end while (tb.cycle < target);
endtask

// env.reset, then two edges so that the next access starts after the release
task automatic ctrl_reset(int low_cycles = 4);
  while (env.apb.busy) @(posedge clk);
  env.reset(low_cycles);
  ctrl_cycles(2);
endtask

// Registers

task automatic ctrl_read(bit [11:0] addr, output bit [31:0] value);
  env.apb.read_ok(addr, value);
endtask

task automatic ctrl_expect(bit [11:0] addr, bit [31:0] expected, string when);
  bit [31:0] value;
  bit slverr;
  env.apb_read(addr, value, slverr);
  if (slverr) error($sformatf("%s: PSLVERR on a read of %03h", when, addr));
  else if (value != expected)
    error($sformatf("%s: register %03h reads %08h, expected %08h", when, addr, value, expected));
endtask

task automatic ctrl_write(bit [11:0] addr, bit [31:0] data, bit refused, string when,
                          bit [3:0] strobes = 4'hF);
  bit [31:0] unused;
  bit slverr;
  env.apb.access(1'b1, addr, data, strobes, unused, slverr);
  if (slverr != refused)
    error($sformatf("%s: write of %08h to %03h with PSTRB %04b %s", when, data, addr, strobes,
                    refused ? "completed without PSLVERR" : "got PSLVERR"));
endtask

function automatic bit ctrl_mapped(bit [11:0] addr);
  case (addr)
    SD_DELTA_REG_ID, SD_DELTA_REG_CTRL, SD_DELTA_REG_STATUS, SD_DELTA_REG_IRQ_STATUS,
        SD_DELTA_REG_IRQ_ENABLE, SD_DELTA_REG_ANCHOR_MASK, SD_DELTA_REG_DELTA_LIMIT:
    return 1'b1;
    default:
    return addr[1:0] == 2'b00 && addr >= SD_DELTA_REG_CNT_BASE &&
        addr < SD_DELTA_REG_CNT_BASE + 12'(8 * SD_DELTA_NUM_COUNTERS);
  endcase
endfunction

// What the registers should hold, kept by the tests
bit [31:0] ctrl_want_ctrl;
bit [31:0] ctrl_want_irq_enable;
bit [31:0] ctrl_want_mask;
bit [31:0] ctrl_want_limit;

function automatic void ctrl_want_reset();
  ctrl_want_ctrl = 0;
  ctrl_want_irq_enable = 0;
  ctrl_want_mask = 32'(SD_DELTA_ANCHOR_MASK_RESET);
  ctrl_want_limit = 32'(SD_DELTA_LIMIT_RESET);
endfunction

task automatic ctrl_check_regs(string when);
  ctrl_expect(SD_DELTA_REG_ID, SD_DELTA_ID_VALUE, when);
  ctrl_expect(SD_DELTA_REG_CTRL, ctrl_want_ctrl, when);
  ctrl_expect(SD_DELTA_REG_IRQ_ENABLE, ctrl_want_irq_enable, when);
  ctrl_expect(SD_DELTA_REG_ANCHOR_MASK, ctrl_want_mask, when);
  ctrl_expect(SD_DELTA_REG_DELTA_LIMIT, ctrl_want_limit, when);
endtask

// Every counter, LO then HI, against a value
task automatic ctrl_check_counters_zero(string when);
  for (int n = 0; n < SD_DELTA_NUM_COUNTERS; n++) begin
    ctrl_expect(SD_DELTA_REG_CNT_BASE + 12'(8 * n), 0, $sformatf("%s, counter %0d LO", when, n));
    ctrl_expect(SD_DELTA_REG_CNT_BASE + 12'(8 * n + 4), 0, $sformatf("%s, counter %0d HI", when, n));
  end
endtask

// Reset values, read right after a reset while the table still clears
task automatic ctrl_check_reset_values(string when);
  ctrl_want_reset();
  ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_CLEARING, when);
  ctrl_check_regs(when);
  ctrl_expect(SD_DELTA_REG_IRQ_STATUS, 0, when);
  ctrl_check_counters_zero(when);
  if (tb.irq) error($sformatf("%s: irq high", when));
endtask

task automatic ctrl_wait_clearing_done();
  env.wait_status(SD_DELTA_STATUS_CLEARING, 1'b0, 2000, "STATUS.CLEARING still set");
endtask

// Data

function automatic void ctrl_random_bytes(output byte unsigned data[], input int length);
  data = new[length];
  foreach (data[i]) data[i] = 8'($urandom);
endfunction

// One byte changed at each position given
function automatic void ctrl_substitute(input byte unsigned base[], input int positions[$],
                                        output byte unsigned target[]);
  target = base;
  foreach (positions[i]) target[positions[i]] ^= 8'($urandom_range(255, 1));
endfunction

// The job's record as the scoreboard kept it
function automatic bit [63:0] ctrl_record_beat(int job, int beat);
  foreach (env.sb.results[i])
    if (env.sb.results[i].job == job) return env.sb.results[i].record[beat];
  error($sformatf("no record kept for job %0d", job));
  return 0;
endfunction

task automatic ctrl_wait_done(longint timeout = 2000000);
  env.wait_done(timeout);
  if (!env.done()) fail("bench did not drain");
endtask

// Register test

task automatic ctrl_regs();
  bit [31:0] value;
  bit slverr;
  bit [11:0] unmapped[$];
  bit [3:0] strobes[$] = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'h7, 4'hE, 4'hC, 4'h5};
  byte unsigned data[];

  ctrl_reset();

  // reset values while the table clears, and a configuration write refused there
  ctrl_check_reset_values("after reset");
  ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h33, 1'b1, "ANCHOR_MASK while CLEARING");
  ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h100, 1'b1, "DELTA_LIMIT while CLEARING");
  ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_CLEARING, "STATUS after the refused writes");
  ctrl_check_regs("after configuration writes while CLEARING");
  ctrl_wait_clearing_done();
  ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_IDLE, "STATUS once clear");

  // read-write fields and unused bits
  ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0, "IRQ_ENABLE all ones");
  ctrl_want_irq_enable = 32'hF;
  ctrl_check_regs("IRQ_ENABLE all ones");
  ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'hFFFF_FFF5, 1'b0, "IRQ_ENABLE 5 with unused bits");
  ctrl_want_irq_enable = 32'h5;
  ctrl_check_regs("IRQ_ENABLE 5");
  ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'h0000_000A, 1'b0, "IRQ_ENABLE A");
  ctrl_want_irq_enable = 32'hA;
  ctrl_check_regs("IRQ_ENABLE A");
  ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'hFFFF_FFFF, 1'b0, "IRQ_STATUS write of ones");
  ctrl_expect(SD_DELTA_REG_IRQ_STATUS, 0, "IRQ_STATUS after a write of ones");
  if (tb.irq) error("irq high with IRQ_STATUS clear");
  ctrl_write(SD_DELTA_REG_CTRL, 32'hFFFF_FFFE, 1'b0, "CTRL unused bits");
  ctrl_check_regs("CTRL unused bits");

  foreach (strobes[i]) begin
    ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h5A, 1'b0, "ANCHOR_MASK 5A");
    ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'hFF, 1'b0, "ANCHOR_MASK FF");
    ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h00, 1'b0, "ANCHOR_MASK 0");
    ctrl_want_mask = 0;
    ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h1FFFF, 1'b0, "DELTA_LIMIT 1FFFF");
    ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h0, 1'b0, "DELTA_LIMIT 0");
    ctrl_want_limit = 0;
    ctrl_check_regs("configuration written");

    // strobes other than 4'hF
    ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b1, "CTRL with partial strobes", strobes[i]);
    ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'h5, 1'b1, "IRQ_ENABLE with partial strobes", strobes[i]);
    ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h3C, 1'b1, "ANCHOR_MASK with partial strobes", strobes[i]);
    ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h123, 1'b1, "DELTA_LIMIT with partial strobes", strobes[i]);
    ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'hF, 1'b1, "IRQ_STATUS with partial strobes", strobes[i]);
    ctrl_check_regs($sformatf("after writes with PSTRB %04b", strobes[i]));

    // a read ignores the strobes
    env.apb.access(1'b0, SD_DELTA_REG_IRQ_ENABLE, 0, strobes[i], value, slverr);
    if (slverr || value != ctrl_want_irq_enable)
      error($sformatf("read with PSTRB %04b: %08h PSLVERR %0d", strobes[i], value, slverr));
    ctrl_want_mask = 32'(SD_DELTA_ANCHOR_MASK_RESET);
    ctrl_want_limit = 32'(SD_DELTA_LIMIT_RESET);
    ctrl_write(SD_DELTA_REG_ANCHOR_MASK, ctrl_want_mask, 1'b0, "ANCHOR_MASK back");
    ctrl_write(SD_DELTA_REG_DELTA_LIMIT, ctrl_want_limit, 1'b0, "DELTA_LIMIT back");
  end

  // values above the field
  for (int i = 0; i < 4; i++) begin
    bit [31:0] over_mask[4] = '{32'h100, 32'h1FF, 32'h8000_0000, 32'hFFFF_FFFF};
    bit [31:0] over_limit[4] = '{32'h2_0000, 32'h3_FFFF, 32'h8000_0001, 32'hFFFF_FFFF};
    ctrl_write(SD_DELTA_REG_ANCHOR_MASK, over_mask[i], 1'b1, "ANCHOR_MASK above its field");
    ctrl_write(SD_DELTA_REG_DELTA_LIMIT, over_limit[i], 1'b1, "DELTA_LIMIT above its field");
    ctrl_check_regs("after values above the field");
  end

  // read-only registers
  ctrl_write(SD_DELTA_REG_ID, 32'h0, 1'b1, "write to ID");
  ctrl_write(SD_DELTA_REG_STATUS, 32'hFFFF_FFFF, 1'b1, "write to STATUS");
  for (int n = 0; n < SD_DELTA_NUM_COUNTERS; n++) begin
    ctrl_write(SD_DELTA_REG_CNT_BASE + 12'(8 * n), 32'h1234_5678, 1'b1, "write to a counter LO");
    ctrl_write(SD_DELTA_REG_CNT_BASE + 12'(8 * n + 4), 32'h9ABC_DEF0, 1'b1, "write to a counter HI");
  end
  ctrl_check_regs("after writes to read-only registers");
  ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_IDLE, "STATUS after writes to read-only registers");
  ctrl_check_counters_zero("after writes to the counters");

  // unmapped and unaligned addresses: PSLVERR, reads 0, writes without effect
  unmapped = '{12'h014, 12'h018, 12'h01C, 12'h028, 12'h02C, 12'h040, 12'h0FC, 12'h148, 12'h14C,
               12'h180, 12'h1FC, 12'h200, 12'h400, 12'h800, 12'hFFC};
  for (int addr = 0; addr < 12'h148; addr += 4)
    if (ctrl_mapped(12'(addr))) begin
      unmapped.push_back(12'(addr + 1));
      unmapped.push_back(12'(addr + 2));
      unmapped.push_back(12'(addr + 3));
    end
  repeat (24) begin
    bit [11:0] addr = 12'($urandom);
    if (!ctrl_mapped(addr)) unmapped.push_back(addr);
  end
  foreach (unmapped[i]) begin
    if (ctrl_mapped(unmapped[i])) fail($sformatf("bench lists mapped address %03h as unmapped", unmapped[i]));
    env.apb_read(unmapped[i], value, slverr);
    if (!slverr || value != 0)
      error($sformatf("read of unmapped address %03h: %08h PSLVERR %0d", unmapped[i], value, slverr));
    ctrl_write(unmapped[i], 32'hFFFF_FFFF, 1'b1, "write of ones to an unmapped address");
    ctrl_write(unmapped[i], 32'h0, 1'b1, "write of zero to an unmapped address");
  end
  ctrl_check_regs("after accesses to unmapped addresses");
  ctrl_expect(SD_DELTA_REG_IRQ_STATUS, 0, "IRQ_STATUS after accesses to unmapped addresses");
  if (tb.s_axis_tready) error("TREADY high after writes to unmapped addresses");

  // enabled: configuration refused, STATUS.IDLE still set
  ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
  ctrl_want_ctrl = 1;
  ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_IDLE, "STATUS enabled and idle");
  ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h3C, 1'b1, "ANCHOR_MASK while enabled");
  ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h100, 1'b1, "DELTA_LIMIT while enabled");
  ctrl_check_regs("after configuration writes while enabled");

  // not idle: a record held by the stalled result sink
  env.set_ready(READY_ALWAYS, READY_NEVER);
  ctrl_random_bytes(data, 64);
  void'(env.send_part(1'b0, 8'h21, data));
  while (!tb.m_axis_result_tvalid) @(posedge clk);
  ctrl_write(SD_DELTA_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
  ctrl_want_ctrl = 0;
  ctrl_expect(SD_DELTA_REG_STATUS, 0, "STATUS with a record held");
  ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h3C, 1'b1, "ANCHOR_MASK with a record held");
  ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h100, 1'b1, "DELTA_LIMIT with a record held");
  ctrl_check_regs("after configuration writes with a record held");
  env.set_ready(READY_ALWAYS, READY_ALWAYS);
  ctrl_wait_done();
  ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_IDLE, "STATUS after the record left");

  // not idle: a delta held by the stalled delta sink
  ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
  env.set_ready(READY_NEVER, READY_ALWAYS);
  ctrl_random_bytes(data, 256);
  env.send_job(data, data, 8'h22);
  while (!tb.m_axis_delta_tvalid) @(posedge clk);
  ctrl_write(SD_DELTA_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
  ctrl_expect(SD_DELTA_REG_STATUS, 0, "STATUS with a delta held");
  ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h3C, 1'b1, "ANCHOR_MASK with a delta held");
  ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h100, 1'b1, "DELTA_LIMIT with a delta held");
  ctrl_check_regs("after configuration writes with a delta held");
  env.set_ready(READY_ALWAYS, READY_ALWAYS);
  ctrl_wait_done();

  // not idle: a part left open by the source
  ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
  ctrl_random_bytes(data, 2048);
  void'(env.send_part(1'b0, 8'h23, data));
  while (env.source.beat_index < 20) @(posedge clk);
  env.source.hold = 1;
  ctrl_cycles(20);
  ctrl_write(SD_DELTA_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
  ctrl_expect(SD_DELTA_REG_STATUS, 0, "STATUS with a part open");
  ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h3C, 1'b1, "ANCHOR_MASK with a part open");
  ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h100, 1'b1, "DELTA_LIMIT with a part open");
  ctrl_check_regs("after configuration writes with a part open");
  env.source.hold = 0;
  ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
  ctrl_wait_done();

  // idle and disabled again: configuration accepted
  ctrl_write(SD_DELTA_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
  ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_IDLE, "STATUS idle at the end");
  ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h3C, 1'b0, "ANCHOR_MASK idle and disabled");
  ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h100, 1'b0, "DELTA_LIMIT idle and disabled");
  ctrl_want_mask = 32'h3C;
  ctrl_want_limit = 32'h100;
  ctrl_check_regs("at the end");
endtask

// Test table

task automatic run_ctrl_test(input string name, output bit found);
  found = 1;
  case (name)
    "regs": ctrl_regs();
    default: found = 0;
  endcase
endtask
