// Register, counter, interrupt, credit, reset and error tests of sd_delta

// Input monitor: first beats of parts as they are accepted
longint ctrl_part_starts[$];
longint ctrl_target_starts;
longint ctrl_last_accept;
bit     ctrl_part_open;

always @(negedge clk) begin
  if (!tb.rst_n) ctrl_part_open = 1'b0;
  else if (tb.s_axis_tvalid && tb.s_axis_tready) begin
    ctrl_last_accept = tb.cycle;
    if (!ctrl_part_open) begin
      ctrl_part_starts.push_back(tb.cycle);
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

// env.reset with no register access cut by it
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
  data = ctrl_random(64);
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

  // A configuration write in the access phase in which the last record
  // leaves is decided by STATUS.IDLE as read in that phase, so the same job
  // is run twice, once with a STATUS read and once with the write there.
  begin
    bit [31:0] status;
    longint cycle;
    bit slverr;
    longint done;
    env.set_ready(READY_ALWAYS, READY_NEVER);
    for (int i = 0; i < 2; i++) begin
      ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
      void'(env.send_part(1'b0, 8'h30, data));
      while (!tb.m_axis_result_tvalid) @(posedge clk);
      ctrl_write(SD_DELTA_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
      ctrl_result_to_last();
      if (i == 0) begin
        ctrl_access_with_record(1'b0, SD_DELTA_REG_STATUS, 0, status, cycle);
        note($sformatf("STATUS reads %08h in the cycle the last record leaves", status));
      end else begin
        fork
          ctrl_access_at(tb.cycle + 1, 1'b1, SD_DELTA_REG_ANCHOR_MASK, ctrl_want_mask, value, slverr, done);
          ctrl_result_ready_in(tb.cycle + 2);
        join
        #2;
        if (env.result_sink.last_beat_cycle != done)
          fail($sformatf("record left in cycle %0d, the write's access phase was %0d",
                         env.result_sink.last_beat_cycle, done));
        if (slverr != !status[SD_DELTA_STATUS_IDLE])
          error($sformatf("configuration write in the cycle the last record leaves: PSLVERR %0d, STATUS read there %08h",
                          slverr, status));
      end
      ctrl_wait_done();
      ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_IDLE, "STATUS after the timed record");
    end
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
  end

  // not idle: a delta held by the stalled delta sink
  ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
  env.set_ready(READY_NEVER, READY_ALWAYS);
  data = ctrl_random(256);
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
  data = ctrl_random(2048);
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

  // not idle: a base part that has ended, its target not yet sent
  ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
  data = ctrl_random(300);
  void'(env.send_part(1'b1, 8'h24, data));
  while (env.source.busy()) @(posedge clk);
  ctrl_cycles(20);
  ctrl_write(SD_DELTA_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
  ctrl_expect(SD_DELTA_REG_STATUS, 0, "STATUS with a base part waiting for its target");
  ctrl_write(SD_DELTA_REG_ANCHOR_MASK, 32'h3C, 1'b1, "ANCHOR_MASK with a base part waiting");
  ctrl_write(SD_DELTA_REG_DELTA_LIMIT, 32'h100, 1'b1, "DELTA_LIMIT with a base part waiting");
  ctrl_check_regs("after configuration writes with a base part waiting");
  ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
  void'(env.send_part(1'b0, 8'h24, data));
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

// Byte strings

typedef byte unsigned ctrl_bytes_t[];

function automatic ctrl_bytes_t ctrl_random(int size);
  ctrl_bytes_t data = new[size];
  foreach (data[i]) data[i] = 8'($urandom);
  return data;
endfunction

function automatic ctrl_bytes_t ctrl_slice(ctrl_bytes_t data, int from, int size);
  ctrl_bytes_t part = new[size];
  foreach (part[i]) part[i] = data[from+i];
  return part;
endfunction

// Substitutions, insertions and deletions of 1 to max_size bytes at random places
function automatic ctrl_bytes_t ctrl_edit(ctrl_bytes_t data, int edits, int max_size);
  byte unsigned edited[$];
  foreach (data[i]) edited.push_back(data[i]);
  repeat (edits) begin
    int size = $urandom_range(max_size, 1);
    int pos = $urandom_range(edited.size() - size, 0);
    case ($urandom_range(2, 0))
      0: for (int i = 0; i < size; i++) edited[pos+i] ^= 8'($urandom_range(255, 1));
      1: for (int i = 0; i < size; i++) edited.insert(pos, 8'($urandom));
      default: for (int i = 0; i < size; i++) edited.delete(pos);
    endcase
  end
  return edited;
endfunction

// Single bytes changed at random places, count of them
function automatic ctrl_bytes_t ctrl_substitutions(ctrl_bytes_t data, int count);
  ctrl_bytes_t edited = data;
  repeat (count) begin
    int pos = $urandom_range(data.size() - 1, 0);
    edited[pos] ^= 8'($urandom_range(255, 1));
  end
  return edited;
endfunction

// Parts and jobs

task automatic ctrl_send(bit is_base, bit [7:0] tag, ctrl_bytes_t data,
                         sd_delta_keep_e keep = KEEP_DENSE, sd_delta_seg_e seg = SEG_PLAIN);
  void'(env.send_part(is_base, tag, data, keep, seg));
endtask

task automatic ctrl_send_job(ctrl_bytes_t base, ctrl_bytes_t target, bit [7:0] tag,
                             sd_delta_keep_e keep = KEEP_DENSE, sd_delta_seg_e seg = SEG_PLAIN);
  void'(env.send_part(1'b1, 8'($urandom), base, keep, seg));
  void'(env.send_part(1'b0, tag, target, keep, seg));
endtask

// A short job of a random kind: sketch, delta, base replaced, empty parts
task automatic ctrl_send_random_job(bit [7:0] tag, int max_size = 3000);
  ctrl_bytes_t base = ctrl_random($urandom_range(max_size, 1));
  ctrl_bytes_t target = ctrl_edit(base, $urandom_range(6, 0), 48);
  ctrl_bytes_t none;
  sd_delta_keep_e keep = sd_delta_keep_e'($urandom_range(KEEP_RANDOM, KEEP_DENSE));
  sd_delta_seg_e seg = sd_delta_seg_e'($urandom_range(SEG_MIXED, SEG_PLAIN));
  case ($urandom_range(9, 0))
    0, 1: ctrl_send(1'b0, tag, ctrl_random($urandom_range(max_size, 0)), keep, seg);
    2: begin
      ctrl_send(1'b1, tag, ctrl_random($urandom_range(max_size, 1)), keep, seg);
      ctrl_send_job(base, target, tag, keep, seg);
    end
    3: ctrl_send_job(base, none, tag, keep, seg);
    4: ctrl_send_job(none, target, tag, keep, seg);
    default: ctrl_send_job(base, target, tag, keep, seg);
  endcase
endtask

// Counters

// The counter's value as the sum over the model's first `jobs` records
function automatic longint unsigned ctrl_model_counter(int n, int jobs);
  longint unsigned sum = 0;
  for (int j = 0; j < jobs; j++) begin
    bit [63:0] status = sd_dm_record(j, SD_DELTA_REC_STATUS);
    bit [63:0] lengths = sd_dm_record(j, SD_DELTA_REC_LENGTHS);
    bit [63:0] counts = sd_dm_record(j, SD_DELTA_REC_COUNTS);
    bit [63:0] bytes = sd_dm_record(j, SD_DELTA_REC_BYTES);
    case (n)
      SD_DELTA_CNT_JOBS: sum += 1;
      SD_DELTA_CNT_BASE_BYTES: sum += lengths[31:0];
      SD_DELTA_CNT_TARGET_BYTES: sum += lengths[63:32];
      SD_DELTA_CNT_DELTA_BYTES: sum += status[63:32];
      SD_DELTA_CNT_COPIES: sum += counts[31:0];
      SD_DELTA_CNT_INSERTS: sum += counts[63:32];
      SD_DELTA_CNT_COPY_BYTES: sum += bytes[31:0];
      SD_DELTA_CNT_OVER_LIMIT: sum += status[SD_DELTA_ST_OVER_LIMIT];
      default: sum += status[SD_DELTA_ST_BASE_TOO_LONG] | status[SD_DELTA_ST_TARGET_TOO_LONG];
    endcase
  end
  return sum;
endfunction

// Every counter against the model's records, once everything has drained
task automatic ctrl_check_counters(string when);
  longint unsigned value;
  for (int n = 0; n < SD_DELTA_NUM_COUNTERS; n++) begin
    longint unsigned want = ctrl_model_counter(n, sd_dm_jobs());
    env.apb.read_counter(n, value);
    if (value != want)
      error($sformatf("%s: counter %0d reads %0d, the model's %0d records add up to %0d", when, n,
                      value, sd_dm_jobs(), want));
  end
endtask

// Result sink control, with the sink in READY_NEVER

// Takes record beats one at a time until the eighth waits at the port, and
// returns at the falling edge of a cycle in which it does.
task automatic ctrl_result_to_last(longint limit = 200000);
  longint start = tb.cycle;
  forever begin
    @(negedge clk);
    if (tb.m_axis_result_tvalid && tb.m_axis_result_tlast) break;
    if (tb.cycle - start > limit) fail("no record reached the result port");
    if (tb.m_axis_result_tvalid) begin
      @(posedge clk);
      #2;
      tb.m_axis_result_tready = 1'b1;
      @(posedge clk);
      #2;
    end
  end
endtask

// Result TREADY high in the given cycle only; the sink drives it low again
// at the next edge.
task automatic ctrl_result_ready_in(longint cycle);
  ctrl_at_cycle(cycle);
  #1;
  tb.m_axis_result_tready = 1'b1;
endtask

// One APB access with its setup phase in the given cycle. Returns the cycle
// of the last access phase.
task automatic ctrl_access_at(longint setup_cycle, bit write, bit [11:0] addr, bit [31:0] wdata,
                              output bit [31:0] rdata, output bit slverr, output longint done_cycle);
  while (env.apb.busy) @(posedge clk);
  env.apb.busy = 1;
  ctrl_at_cycle(setup_cycle);
  tb.psel = 1'b1;
  tb.penable = 1'b0;
  tb.pwrite = write;
  tb.paddr = addr;
  tb.pwdata = write ? wdata : $urandom;
  tb.pstrb = write ? 4'hF : 4'h0;
  tb.pprot = 3'($urandom);
  @(posedge clk);
  #1;
  tb.penable = 1'b1;
  forever begin
    @(negedge clk);
    if (tb.pready) begin
      rdata = tb.prdata;
      slverr = tb.pslverr;
      done_cycle = tb.cycle;
      break;
    end
    @(posedge clk);
    #1;
  end
  @(posedge clk);
  #1;
  env.apb.idle();
  env.apb.busy = 0;
endtask

// With the eighth beat of a record waiting, an access whose access phase is
// the cycle in which that beat is transferred. Returns that cycle.
task automatic ctrl_access_with_record(bit write, bit [11:0] addr, bit [31:0] wdata,
                                       output bit [31:0] rdata, output longint cycle);
  longint start = tb.cycle;
  longint done;
  bit slverr;
  fork
    ctrl_access_at(start + 1, write, addr, wdata, rdata, slverr, done);
    ctrl_result_ready_in(start + 2);
  join
  #2;
  cycle = start + 2;
  if (slverr) error($sformatf("PSLVERR on the access to %03h timed with a record", addr));
  if (done != cycle) fail($sformatf("access phase in cycle %0d, planned for %0d", done, cycle));
  if (env.result_sink.last_beat_cycle != cycle)
    fail($sformatf("eighth record beat taken in cycle %0d, planned for %0d",
                   env.result_sink.last_beat_cycle, cycle));
endtask

// Counter test

task automatic ctrl_counters();
  int jobs;
  longint cycle;
  bit [31:0] value, low, high;
  ctrl_bytes_t base, target, none;
  env.sb.keep_log = 1;
  ctrl_reset();
  env.enable();

  // a mix of jobs, the error cases included
  for (int i = 0; i < 24; i++) ctrl_send_random_job(8'(i));
  ctrl_send(1'b0, 8'd40, ctrl_random(SD_DELTA_PART_MAX + 9));
  ctrl_send_job(ctrl_random(SD_DELTA_PART_MAX + 1), ctrl_random(100), 8'd41);
  ctrl_wait_done();
  ctrl_check_counters("after the first jobs");

  // jobs cut at DELTA_LIMIT
  env.enable(SD_DELTA_ANCHOR_MASK_RESET, 10);
  for (int i = 0; i < 6; i++) begin
    base = ctrl_random(2048);
    ctrl_send_job(base, ctrl_substitutions(base, 2), 8'(50 + i));
  end
  ctrl_wait_done();
  ctrl_check_counters("after jobs over DELTA_LIMIT");

  // the HI word is the one captured by the last LO read, of any counter
  jobs = sd_dm_jobs();
  for (int n = 0; n < SD_DELTA_NUM_COUNTERS; n++) begin
    longint unsigned want = ctrl_model_counter(n, jobs);
    ctrl_read(SD_DELTA_REG_CNT_BASE + 12'(8 * n), low);
    for (int i = 0; i < 3; i++) ctrl_send_random_job(8'(60 + i), 600);
    ctrl_wait_done();
    ctrl_read(SD_DELTA_REG_CNT_BASE + 12'(8 * ((n + 4) % SD_DELTA_NUM_COUNTERS) + 4), high);
    if ({high, low} != want)
      error($sformatf("counter %0d: LO read %08h and a later HI read %08h, the model has %016h", n,
                      low, high, want));
    jobs = sd_dm_jobs();
  end
  ctrl_check_counters("after the capture reads");

  // a LO read in the cycle a record updates the counter returns the old value
  env.set_ready(READY_ALWAYS, READY_NEVER);
  for (int n = 0; n < SD_DELTA_NUM_COUNTERS; n++) begin
    longint unsigned old_value, new_value;
    if (n == SD_DELTA_CNT_TOO_LONG) begin
      ctrl_send_job(ctrl_random(SD_DELTA_PART_MAX + 3), ctrl_random(200), 8'(70 + n));
    end else begin
      base = ctrl_random(1024);
      target = base;
      target[500] ^= 8'h5A;
      ctrl_send_job(base, target, 8'(70 + n));
    end
    ctrl_result_to_last();
    jobs = sd_dm_jobs();
    old_value = ctrl_model_counter(n, jobs - 1);
    new_value = ctrl_model_counter(n, jobs);
    if (new_value == old_value) fail($sformatf("job of the counter %0d race leaves it unchanged", n));
    ctrl_access_with_record(1'b0, SD_DELTA_REG_CNT_BASE + 12'(8 * n), 0, value, cycle);
    if (value != old_value[31:0])
      error($sformatf("counter %0d LO read in the cycle of its update (%0d) returns %0d, expected %0d",
                      n, cycle, value, old_value[31:0]));
    ctrl_expect(SD_DELTA_REG_CNT_BASE + 12'(8 * n), new_value[31:0],
                $sformatf("counter %0d LO after the update", n));
  end
  env.set_ready(READY_ALWAYS, READY_ALWAYS);
  ctrl_wait_done();
  ctrl_check_counters("at the end");
endtask

// Interrupt test

task automatic ctrl_irq_expect(bit [3:0] want, string when);
  ctrl_expect(SD_DELTA_REG_IRQ_STATUS, 32'(want), when);
endtask

// irq sampled at the falling edge of the given cycle
task automatic ctrl_irq_at(longint cycle, bit want, string when);
  while (tb.cycle < cycle) begin
    @(posedge clk);
    #1;
  end
  @(negedge clk);
  if (tb.cycle != cycle) fail($sformatf("bench missed cycle %0d for irq", cycle));
  if (tb.irq !== want) error($sformatf("%s: irq %0d in cycle %0d, expected %0d", when, tb.irq, cycle, want));
endtask

// A job whose record sets exactly the given IRQ_STATUS bits
task automatic ctrl_irq_job(int kind, bit [7:0] tag, output bit [3:0] bits);
  ctrl_bytes_t base = ctrl_random($urandom_range(1500, 600));
  ctrl_bytes_t target = base;
  ctrl_bytes_t edited = base;
  edited[300] ^= 8'hA5;
  bits = 4'b0001;
  case (kind)
    SD_DELTA_IRQ_OVER_LIMIT: begin
      ctrl_send_job(base, edited, tag);
      bits[SD_DELTA_IRQ_OVER_LIMIT] = 1;
    end
    SD_DELTA_IRQ_TOO_LONG: begin
      if ($urandom_range(1, 0)) ctrl_send(1'b0, tag, ctrl_random(SD_DELTA_PART_MAX + 1));
      else ctrl_send_job(ctrl_random(SD_DELTA_PART_MAX + 1), target, tag);
      bits[SD_DELTA_IRQ_TOO_LONG] = 1;
    end
    SD_DELTA_IRQ_BASE_REPLACED: begin
      ctrl_send(1'b1, tag, ctrl_random(100));
      ctrl_send_job(base, target, tag);
      bits[SD_DELTA_IRQ_BASE_REPLACED] = 1;
    end
    default: begin
      if ($urandom_range(1, 0)) ctrl_send(1'b0, tag, target);
      else ctrl_send_job(base, target, tag);
    end
  endcase
endtask

// The model's record must carry the same flags as the bits expected.
task automatic ctrl_irq_model_agrees(bit [3:0] bits);
  bit [63:0] status = sd_dm_record(sd_dm_jobs() - 1, SD_DELTA_REC_STATUS);
  bit [3:0] from_model = 4'b0001;
  from_model[SD_DELTA_IRQ_OVER_LIMIT] = status[SD_DELTA_ST_OVER_LIMIT];
  from_model[SD_DELTA_IRQ_TOO_LONG] = status[SD_DELTA_ST_BASE_TOO_LONG] | status[SD_DELTA_ST_TARGET_TOO_LONG];
  from_model[SD_DELTA_IRQ_BASE_REPLACED] = status[SD_DELTA_ST_BASE_REPLACED];
  if (from_model != bits)
    fail($sformatf("bench expects IRQ bits %04b, the model's record status is %04h", bits, status[15:0]));
endtask

task automatic ctrl_irq();
  bit [3:0] bits, all;
  bit [31:0] unused;
  bit slverr;
  longint cycle, done;
  ctrl_reset();
  // limit 10 cuts a substituted job after COPY and INSERT, 8 bytes
  env.enable(SD_DELTA_ANCHOR_MASK_RESET, 10);

  // each bit from the right records, irq low while disabled
  all = 0;
  for (int round = 0; round < 3; round++)
    for (int kind = 0; kind < SD_DELTA_IRQ_W; kind++) begin
      ctrl_irq_job(kind, 8'(kind), bits);
      ctrl_wait_done();
      ctrl_irq_model_agrees(bits);
      if (round == 0) begin
        ctrl_irq_expect(bits, $sformatf("IRQ_STATUS after a job for bit %0d", kind));
        ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'hF, 1'b0, "IRQ_STATUS clear");
        ctrl_irq_expect(0, "IRQ_STATUS after the clear");
      end else begin
        all |= bits;
        ctrl_irq_expect(all, $sformatf("IRQ_STATUS gathering bits, bit %0d", kind));
      end
      if (tb.irq) error("irq high with IRQ_ENABLE clear");
    end

  // write 1 to clear, bit by bit
  ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS write of 0");
  ctrl_irq_expect(4'hF, "IRQ_STATUS after a write of 0");
  ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'h2, 1'b0, "IRQ_STATUS clear of bit 1");
  ctrl_irq_expect(4'hD, "IRQ_STATUS after clearing bit 1");
  ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'hFFFF_FFF5, 1'b0, "IRQ_STATUS clear of bits 0 and 2");
  ctrl_irq_expect(4'h8, "IRQ_STATUS after clearing bits 0 and 2");
  ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'h8, 1'b0, "IRQ_STATUS clear of bit 3");
  ctrl_irq_expect(4'h0, "IRQ_STATUS after clearing bit 3");

  // Each enable alone. The record's last beat moves in cycle T, IRQ_STATUS
  // holds its bits from T + 1 and irq follows from T + 2.
  env.set_ready(READY_ALWAYS, READY_NEVER);
  for (int enable_bit = 0; enable_bit < SD_DELTA_IRQ_W; enable_bit++)
    for (int kind = 0; kind < SD_DELTA_IRQ_W; kind++) begin
      ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'h1 << enable_bit, 1'b0, "IRQ_ENABLE one bit");
      ctrl_irq_job(kind, 8'(16 * enable_bit + kind), bits);
      ctrl_result_to_last();
      ctrl_irq_model_agrees(bits);
      if (tb.irq) error("irq high before the record");
      cycle = tb.cycle + 1;
      fork
        ctrl_result_ready_in(cycle);
        begin
          ctrl_irq_at(cycle, 1'b0, "irq in the cycle of the record");
          ctrl_irq_at(cycle + 1, 1'b0, "irq in the cycle after the record");
          ctrl_irq_at(cycle + 2, bits[enable_bit],
                      $sformatf("irq two cycles after a record with bits %04b, enable bit %0d", bits,
                                enable_bit));
        end
      join
      if (env.result_sink.last_beat_cycle != cycle)
        fail($sformatf("record taken in cycle %0d, planned for %0d", env.result_sink.last_beat_cycle, cycle));
      ctrl_irq_expect(bits, "IRQ_STATUS after the timed record");

      // a clear in access phase W takes irq down in W + 2
      ctrl_access_at(tb.cycle + 1, 1'b1, SD_DELTA_REG_IRQ_STATUS, 32'hF, unused, slverr, done);
      if (slverr) error("PSLVERR on the IRQ_STATUS clear");
      ctrl_irq_at(done + 1, bits[enable_bit], "irq one cycle after the clear");
      ctrl_irq_at(done + 2, 1'b0, "irq two cycles after the clear");
      ctrl_irq_expect(0, "IRQ_STATUS after the clear");
    end

  // irq follows a write of IRQ_ENABLE in the same way
  ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE clear");
  ctrl_irq_job(0, 8'h80, bits);
  ctrl_result_to_last();
  ctrl_result_ready_in(tb.cycle + 1);
  ctrl_cycles(3);
  ctrl_irq_expect(4'h1, "IRQ_STATUS with the record bit set");
  if (tb.irq) error("irq high with IRQ_ENABLE clear");
  ctrl_access_at(tb.cycle + 1, 1'b1, SD_DELTA_REG_IRQ_ENABLE, 32'h1, unused, slverr, done);
  ctrl_irq_at(done + 1, 1'b0, "irq one cycle after IRQ_ENABLE set");
  ctrl_irq_at(done + 2, 1'b1, "irq two cycles after IRQ_ENABLE set");
  ctrl_access_at(tb.cycle + 1, 1'b1, SD_DELTA_REG_IRQ_ENABLE, 32'h0, unused, slverr, done);
  ctrl_irq_at(done + 1, 1'b1, "irq one cycle after IRQ_ENABLE cleared");
  ctrl_irq_at(done + 2, 1'b0, "irq two cycles after IRQ_ENABLE cleared");
  ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'hF, 1'b0, "IRQ_STATUS clear");

  // a set wins over a clear in the same cycle, and the other bits clear
  ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'hF, 1'b0, "IRQ_ENABLE all");
  for (int kind = 0; kind < SD_DELTA_IRQ_W; kind++) begin
    bit [3:0] earlier;
    ctrl_irq_job((kind + 1) % SD_DELTA_IRQ_W, 8'(kind + 90), earlier);
    ctrl_result_to_last();
    ctrl_result_ready_in(tb.cycle + 1);
    ctrl_cycles(3);
    ctrl_irq_expect(earlier, "IRQ_STATUS before the race");
    ctrl_irq_job(kind, 8'(kind + 100), bits);
    ctrl_result_to_last();
    ctrl_irq_model_agrees(bits);
    ctrl_access_with_record(1'b1, SD_DELTA_REG_IRQ_STATUS, 32'hF, unused, cycle);
    ctrl_irq_expect(bits, $sformatf("IRQ_STATUS after a clear of 1111 in the cycle a record sets %04b, %04b set before",
                                    bits, earlier));
    ctrl_irq_at(tb.cycle + 1, 1'b1, "irq after a race of set and clear");
    ctrl_write(SD_DELTA_REG_IRQ_STATUS, 32'hF, 1'b0, "IRQ_STATUS clear");
  end
  env.set_ready(READY_ALWAYS, READY_ALWAYS);
  ctrl_wait_done();
endtask
// Result credit test

// The first beat of a target part waits at the port with TREADY low, and
// exactly `taken` target parts have started since the round began.
task automatic ctrl_credits_held(longint taken, string when);
  ctrl_cycles(100);
  for (int i = 0; i < 20000; i++) begin
    @(posedge clk);
    #2;
    if (env.source.presenting && env.source.beat_index == 0) break;
  end
  for (int i = 0; i < 300; i++) begin
    @(negedge clk);
    if (ctrl_target_starts != taken) begin
      error($sformatf("%s: %0d target parts taken, expected %0d", when, ctrl_target_starts, taken));
      break;
    end
    if (!tb.s_axis_tvalid || tb.s_axis_tready || env.source.beat_index != 0 ||
        env.source.parts.size() == 0 || env.source.parts[0].is_base) begin
      error($sformatf("%s: the next target's first beat is not held (TVALID %0d TREADY %0d beat %0d)",
                      when, tb.s_axis_tvalid, tb.s_axis_tready, env.source.beat_index));
      break;
    end
  end
endtask

// Rounds of seven short jobs with the result sink stalled: empty sketch
// targets, 8-byte ones, a mix, a mix with a base part before the fifth
// target, delta jobs, a reset while four records are held, and a long
// fourth target whose later beats pass with no credit left.
task automatic ctrl_credits_jobs(int round);
  for (int i = 0; i < 7; i++) begin
    int size = round == 0 ? 0 : round == 1 || round == 5 ? 8 : 8 * $urandom_range(1, 0);
    if (round == 6 && i == 3) size = 4096;
    // base parts are not held by the credits
    if (round == 3 && i == 4 || round == 4) ctrl_send(1'b1, 8'(i), ctrl_random($urandom_range(64, 8)));
    ctrl_send(1'b0, 8'(16 * round + i), ctrl_random(size));
  end
endtask

task automatic ctrl_credits();
  longint start;
  ctrl_reset();
  env.enable();
  for (int round = 0; round < 7; round++) begin
    env.set_ready(READY_ALWAYS, READY_NEVER);
    ctrl_cycles(4);
    start = ctrl_target_starts;
    ctrl_credits_jobs(round);
    ctrl_credits_held(start + 4, $sformatf("round %0d, four records held", round));
    if (round == 5) begin
      ctrl_reset_watched(3);
      env.enable();
      start = ctrl_target_starts;
      ctrl_credits_jobs(round);
      ctrl_credits_held(start + 4, "four records held after a reset");
    end

    // one record out frees one credit
    ctrl_result_to_last();
    ctrl_result_ready_in(tb.cycle + 1);
    ctrl_credits_held(start + 5, $sformatf("round %0d, one record out", round));
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    ctrl_wait_done();
  end
  ctrl_check_counters("at the end");
endtask

// Reset tests

// Outputs low through a reset and until the synchronized release. The
// release is two units after an edge E0, and the logic leaves reset at the
// second edge after it, so pready stays low in the cycle that follows.
longint ctrl_release_cycle;

task automatic ctrl_reset_watched(int low_cycles);
  bit watching = 1;
  while (env.apb.busy) @(posedge clk);
  fork
    begin
      @(posedge clk);
      #3;
      env.reset_enter();
      repeat (low_cycles) @(posedge clk);
      #2;
      env.reset_leave();
      ctrl_release_cycle = tb.cycle;
      repeat (2) @(posedge clk);
      @(negedge clk);
      // the first cycle out of reset
      if (tb.pready) error("PREADY high in the first cycle after the release");
      watching = 0;
    end
    while (watching) begin
      @(negedge clk);
      if (!tb.rst_n || tb.cycle <= ctrl_release_cycle + 1)
        if (tb.s_axis_tready || tb.pready || tb.m_axis_delta_tvalid || tb.m_axis_result_tvalid || tb.irq)
          error($sformatf("output high in reset: TREADY %0d PREADY %0d delta TVALID %0d result TVALID %0d irq %0d",
                          tb.s_axis_tready, tb.pready, tb.m_axis_delta_tvalid, tb.m_axis_result_tvalid,
                          tb.irq));
    end
  join
endtask

task automatic ctrl_reset_idle();
  ctrl_reset();
  env.enable(8'h07, 5000);
  ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'hF, 1'b0, "IRQ_ENABLE");
  for (int i = 0; i < 12; i++) ctrl_send_random_job(8'(i));
  ctrl_wait_done();
  ctrl_check_counters("before the reset");
  if (!tb.irq) error("irq low after records with IRQ_ENABLE set");
  for (int round = 0; round < 3; round++) begin
    ctrl_reset_watched(round == 0 ? 1 : $urandom_range(12, 2));
    ctrl_cycles(1);
    ctrl_check_reset_values($sformatf("after idle reset %0d", round));
    env.enable();
    for (int i = 0; i < 8; i++) ctrl_send_random_job(8'(i));
    ctrl_wait_done();
    ctrl_check_counters($sformatf("after idle reset %0d", round));
  end
endtask

// Reset with the delta sink stalled, the result sink stalled, or data flowing
task automatic ctrl_reset_mid();
  ctrl_reset();
  for (int round = 0; round < 9; round++) begin
    int mode;
    longint start, taken;
    int framed, records;
    mode = round % 3;
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    env.enable();
    ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'hF, 1'b0, "IRQ_ENABLE");
    case (mode)
      0: env.set_ready(READY_NEVER, READY_ALWAYS);
      1: env.set_ready(READY_ALWAYS, READY_NEVER);
      default: env.set_ready(READY_RANDOM, READY_RANDOM);
    endcase
    taken = mode == 0 ? env.delta_sink.beats_taken : env.result_sink.beats_taken;
    framed = sd_dm_jobs();
    records = env.sb.record_job;
    for (int i = 0; i < 10; i++) begin
      ctrl_bytes_t base = ctrl_random($urandom_range(8192, 1024));
      if (i % 3 == 2) ctrl_send(1'b0, 8'(i), ctrl_random($urandom_range(4096, 1)), KEEP_RANDOM, SEG_MIXED);
      else ctrl_send_job(base, ctrl_edit(base, 8, 64), 8'(i), KEEP_RANDOM, SEG_MIXED);
    end

    // wait for the stall to reach the input, or for a random point in a part
    start = tb.cycle;
    if (mode < 2) begin
      int stalled = 0;
      while (stalled < 64 && tb.cycle - start < 100000) begin
        @(negedge clk);
        stalled = tb.s_axis_tvalid && !tb.s_axis_tready ? stalled + 1 : 0;
      end
      if (stalled < 64) error($sformatf("round %0d: the stalled sink never stopped the input", round));
      if ((mode == 0 ? env.delta_sink.beats_taken : env.result_sink.beats_taken) != taken)
        fail($sformatf("round %0d: the stalled sink took beats", round));
      if (mode == 0 && !tb.m_axis_delta_tvalid) error("no delta beat waiting at the stalled sink");
      if (mode == 1 && !tb.m_axis_result_tvalid) error("no record beat waiting at the stalled sink");
    end else begin
      ctrl_cycles($urandom_range(6000, 200));
      while (!(env.source.presenting && env.source.beat_index > 0)) @(posedge clk);
    end
    note($sformatf("round %0d: reset in cycle %0d, %0d jobs of the round framed and %0d of their records out",
                   round, tb.cycle, sd_dm_jobs() - framed, env.sb.record_job - records));
    ctrl_reset_watched($urandom_range(8, 1));
    env.set_ready(READY_ALWAYS, READY_ALWAYS);
    ctrl_cycles(1);
    ctrl_check_reset_values($sformatf("after reset in round %0d", round));

    // the block starts over
    env.enable();
    for (int i = 0; i < 6; i++) ctrl_send_random_job(8'(100 + i));
    ctrl_wait_done();
    ctrl_check_counters($sformatf("after reset in round %0d", round));
  end
endtask

// Resets at random points of random traffic, some in the table clear of
// the reset before, and every fifth round drained and counted
task automatic ctrl_reset_random();
  ctrl_reset();
  for (int round = 0; round < 30; round++) begin
    if ($urandom_range(3, 0) == 0) ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE while CLEARING");
    else env.enable();
    env.set_ready(sd_delta_ready_e'($urandom_range(READY_BURSTS, READY_ALWAYS)),
                  sd_delta_ready_e'($urandom_range(READY_BURSTS, READY_ALWAYS)));
    for (int i = 0; i < 8; i++) ctrl_send_random_job(8'(i), 6000);
    if (round % 5 == 4) begin
      ctrl_wait_done();
      ctrl_check_counters($sformatf("round %0d", round));
    end else ctrl_cycles($urandom_range(3000, 0));
    ctrl_reset_watched($urandom_range(8, 1));
    if (round % 3 == 0) begin
      ctrl_cycles($urandom_range(250, 0));
      ctrl_reset_watched($urandom_range(3, 1));
    end
    ctrl_check_reset_values($sformatf("after reset %0d", round));
  end
  env.set_ready(READY_ALWAYS, READY_ALWAYS);
  env.enable();
  for (int i = 0; i < 8; i++) ctrl_send_random_job(8'(i), 6000);
  ctrl_wait_done();
  ctrl_check_counters("at the end");
endtask

// A register access and a beat in the first cycle after the release
task automatic ctrl_reset_first_cycle();
  bit [31:0] value;
  bit slverr;
  longint first_ready;
  ctrl_reset();
  env.enable();
  for (int round = 0; round < 4; round++) begin
    ctrl_bytes_t base = ctrl_random(4096);
    for (int i = 0; i < 4; i++) ctrl_send_random_job(8'(i));
    ctrl_cycles($urandom_range(3000, 100));
    while (env.apb.busy) @(posedge clk);
    @(posedge clk);
    #3;
    env.reset_enter();
    ctrl_cycles($urandom_range(6, 1));
    #2;
    env.reset_leave();
    ctrl_release_cycle = tb.cycle;
    // a delta job held back until the logic leaves reset
    env.source.hold = 1;
    ctrl_send_job(base, ctrl_edit(base, 4, 32), 8'(40 + round));
    @(posedge clk);
    #2;
    env.source.hold = 0;
    fork
      begin
        // setup phase in the first cycle out of reset
        env.apb_read(SD_DELTA_REG_ID, value, slverr);
        if (slverr || value != SD_DELTA_ID_VALUE)
          error($sformatf("ID read in the first cycle after reset: %08h PSLVERR %0d", value, slverr));
        ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'h9, 1'b0, "IRQ_ENABLE right after reset");
        ctrl_expect(SD_DELTA_REG_IRQ_ENABLE, 32'h9, "IRQ_ENABLE written right after reset");
      end
      begin
        ctrl_at_cycle(ctrl_release_cycle + 2);
        @(negedge clk);
        if (!tb.s_axis_tvalid) fail("beat not at the port in the first cycle after reset");
        if (tb.s_axis_tready) error("TREADY high in the first cycle after reset");
      end
    join

    // TREADY stays low until CTRL.ENABLE, long after the table is clear
    first_ready = -1;
    fork
      begin
        ctrl_cycles(400);
        ctrl_expect(SD_DELTA_REG_STATUS, 32'h1 << SD_DELTA_STATUS_IDLE, "STATUS after the clear, disabled");
        if (round % 2) ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE");
        else env.enable();
      end
      while (first_ready < 0) begin
        @(negedge clk);
        if (tb.s_axis_tready) first_ready = tb.cycle;
      end
    join
    if (first_ready < ctrl_release_cycle + 400)
      error($sformatf("TREADY high in cycle %0d, before CTRL.ENABLE was set", first_ready));
    ctrl_wait_done();
    ctrl_check_counters($sformatf("round %0d", round));
    ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE");
  end
endtask

// APB accesses around the release. rst_n rises two units after the edge
// that starts cycle r, and the logic leaves reset at the edge that starts
// r + 2. An access set up while rst_n is low, or in r + 1, fails with
// PSLVERR and no effect once PREADY rises at the start of r + 3. One set up
// in r + 2 completes normally in its first access phase, r + 3.
task automatic ctrl_reset_apb();
  bit [31:0] unused;
  bit slverr;
  longint done;
  ctrl_reset();
  env.enable();
  for (int round = 0; round < 9; round++) begin
    int setup = round % 3;
    bit [31:0] value = 32'h1 + 32'(round % 7);
    while (env.apb.busy) @(posedge clk);
    @(posedge clk);
    #3;
    env.reset_enter();
    if (setup == 0) begin
      // the whole access waits in reset
      fork
        env.apb.access(1'b1, SD_DELTA_REG_IRQ_ENABLE, value, 4'hF, unused, slverr);
      join_none
    end
    ctrl_cycles($urandom_range(6, 2));
    #2;
    env.reset_leave();
    ctrl_release_cycle = tb.cycle;
    if (setup == 0) begin
      while (env.apb.busy) @(posedge clk);
      if (!slverr) error("access set up while rst_n was low completed without PSLVERR");
      ctrl_expect(SD_DELTA_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after a write set up in reset");
    end else begin
      ctrl_access_at(ctrl_release_cycle + setup, 1'b1, SD_DELTA_REG_IRQ_ENABLE, value, unused, slverr, done);
      if (done != ctrl_release_cycle + 3)
        error($sformatf("access set up in cycle %0d ends in cycle %0d, release in %0d",
                        ctrl_release_cycle + setup, done, ctrl_release_cycle));
      if (setup == 1) begin
        if (!slverr) error("access set up in the last cycle of reset completed without PSLVERR");
        ctrl_expect(SD_DELTA_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after a write set up in the last cycle of reset");
      end else begin
        if (slverr) error("PSLVERR on an access set up in the first cycle out of reset");
        ctrl_expect(SD_DELTA_REG_IRQ_ENABLE, value, "IRQ_ENABLE written in the first cycle out of reset");
      end
    end
    ctrl_write(SD_DELTA_REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE");
    env.enable();
    for (int i = 0; i < 3; i++) ctrl_send_random_job(8'(i), 800);
    ctrl_wait_done();
  end
endtask

// STATUS.CLEARING for the table clear after reset, TREADY low through it
task automatic ctrl_reset_clearing();
  bit [31:0] status;
  bit slverr;
  longint last_clearing, first_clear, first_ready;
  longint clear_start;
  ctrl_reset();
  env.enable();
  for (int round = 0; round < 5; round++) begin
    ctrl_bytes_t base = ctrl_random(8192);
    bit early = round != 3;
    for (int i = 0; i < 4; i++) ctrl_send_random_job(8'(i));
    ctrl_cycles($urandom_range(4000, 10));
    ctrl_reset_watched($urandom_range(5, 1));
    // a second reset in the middle of the clear starts it over
    if (round == 4) begin
      ctrl_cycles($urandom_range(200, 20));
      ctrl_reset_watched($urandom_range(5, 1));
    end
    clear_start = ctrl_release_cycle + 2;

    // a delta job waits at the port from the first cycle
    ctrl_send_job(base, ctrl_edit(base, 8, 64), 8'(50 + round));
    if (early) ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE while CLEARING");
    last_clearing = -1;
    first_clear = -1;
    first_ready = -1;
    fork
      begin
        longint done;
        bit [31:0] unused;
        while (first_clear < 0) begin
          ctrl_access_at(tb.cycle + 1, 1'b0, SD_DELTA_REG_STATUS, 0, status, slverr, done);
          if (slverr) error("PSLVERR on a STATUS read");
          if (status[SD_DELTA_STATUS_CLEARING]) begin
            last_clearing = done;
            if (status[SD_DELTA_STATUS_IDLE]) error($sformatf("STATUS %08h, IDLE with CLEARING", status));
          end else first_clear = done;
          if (tb.cycle - clear_start > 2000) fail("STATUS.CLEARING set for 2000 cycles");
        end
        if (!early) begin
          ctrl_cycles(100);
          if (first_ready >= 0) error("TREADY high with CTRL.ENABLE clear");
          ctrl_access_at(tb.cycle + 1, 1'b1, SD_DELTA_REG_CTRL, 32'h1, unused, slverr, done);
          first_clear = done;
        end
      end
      while (first_ready < 0) begin
        @(negedge clk);
        if (tb.s_axis_tready) first_ready = tb.cycle;
        if (tb.cycle - clear_start > 4000) fail("TREADY never rose after the reset");
      end
    join
    note($sformatf("round %0d: CLEARING read set in cycle %0d and clear in %0d, TREADY high in %0d, after the logic left reset in %0d",
                   round, last_clearing, first_clear, first_ready, clear_start));
    // 256 cycles of clear, within a few cycles of start-up
    if (last_clearing < clear_start + 248)
      error($sformatf("STATUS.CLEARING clear by cycle %0d, %0d cycles after reset", last_clearing + 3,
                      last_clearing + 3 - clear_start));
    if (first_clear > clear_start + 256 + 32 && early)
      error($sformatf("STATUS.CLEARING still set %0d cycles after reset", first_clear - clear_start));
    if (first_ready <= last_clearing) error($sformatf("TREADY high in cycle %0d while STATUS.CLEARING set", first_ready));
    if (first_ready <= first_clear && !early)
      error($sformatf("TREADY high in cycle %0d, before the CTRL.ENABLE write of cycle %0d", first_ready, first_clear));
    if (first_ready > first_clear + 16)
      error($sformatf("TREADY still low %0d cycles after the table was clear and CTRL.ENABLE set",
                      first_ready - first_clear));
    ctrl_wait_done();
    ctrl_check_counters($sformatf("round %0d", round));
  end
endtask

// CTRL.ENABLE cleared in the middle of a part and set again
task automatic ctrl_enable_mid();
  bit [31:0] unused;
  bit slverr;
  longint done;
  int taken_in_access = 0;
  ctrl_reset();
  env.enable();
  env.set_ready(READY_RANDOM, READY_RANDOM);
  for (int i = 0; i < 24; i++) ctrl_send_random_job(8'(i), 6000);
  for (int round = 0; round < 12; round++) begin
    longint accepted;
    int framed;
    ctrl_cycles($urandom_range(2000, 100));
    if (!env.source.busy()) break;
    // mid-part, or at the first beat of a part
    forever begin
      @(posedge clk);
      #2;
      if (env.source.presenting && (round % 3 == 2 ? env.source.beat_index == 0 : env.source.beat_index > 0))
        break;
    end
    ctrl_access_at(tb.cycle + 1, 1'b1, SD_DELTA_REG_CTRL, 32'h0, unused, slverr, done);
    if (slverr) error("PSLVERR on the CTRL clear");

    // no beat from the cycle after the access phase, and the jobs already
    // framed complete
    @(negedge clk);
    if (tb.cycle != done + 1) fail("bench lost the cycle after the CTRL write");
    accepted = env.source.beats_accepted;
    framed = sd_dm_jobs();
    if (ctrl_last_accept == done) taken_in_access++;
    for (int i = 0; i < 50000 && !(i >= 300 && env.sb.record_job == framed); i++) begin
      if (tb.s_axis_tready) error($sformatf("TREADY high %0d cycles after CTRL.ENABLE was cleared", i + 1));
      @(negedge clk);
    end
    if (env.sb.record_job != framed)
      error($sformatf("round %0d: %0d of %0d framed jobs have their records while disabled", round,
                      env.sb.record_job, framed));
    if (env.source.beats_accepted != accepted) error("beats accepted while CTRL.ENABLE was clear");
    ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE again");
  end
  // the beat taken in the access phase belongs to the open part
  note($sformatf("%0d rounds took a beat in the access phase of the CTRL write", taken_in_access));
  if (taken_in_access == 0) error("no round had a beat accepted in the access phase of the CTRL write");
  env.set_ready(READY_ALWAYS, READY_ALWAYS);
  ctrl_wait_done();
  ctrl_check_counters("at the end");
endtask

// Error cases

// Record fields against the specification's expectation; the scoreboard
// already holds them to the model.
function automatic void ctrl_expect_status(int job, bit [15:0] want, bit [15:0] care, string when);
  bit [63:0] beat = ctrl_record_beat(job, SD_DELTA_REC_STATUS);
  if ((beat[15:0] & care) != (want & care))
    error($sformatf("%s: job %0d status %04h, expected %04h in the bits %04h", when, job, beat[15:0],
                    want, care));
endfunction

function automatic void ctrl_expect_field(int job, int beat, int half, longint unsigned want, string what);
  bit [63:0] value = ctrl_record_beat(job, beat);
  if (value[32*half+:32] != 32'(want))
    error($sformatf("job %0d: %s is %0d, expected %0d", job, what, value[32*half+:32], want));
endfunction

localparam bit [15:0] CTRL_FLAGS = 16'h003D;  // every status bit but NO_ANCHOR
localparam bit [15:0] CTRL_HAS_BASE = 16'h1 << SD_DELTA_ST_HAS_BASE;
localparam bit [15:0] CTRL_NO_ANCHOR = 16'h1 << SD_DELTA_ST_NO_ANCHOR;
localparam bit [15:0] CTRL_REPLACED = 16'h1 << SD_DELTA_ST_BASE_REPLACED;
localparam bit [15:0] CTRL_OVER = 16'h1 << SD_DELTA_ST_OVER_LIMIT;
localparam bit [15:0] CTRL_BASE_LONG = 16'h1 << SD_DELTA_ST_BASE_TOO_LONG;
localparam bit [15:0] CTRL_TARGET_LONG = 16'h1 << SD_DELTA_ST_TARGET_TOO_LONG;

task automatic ctrl_base_too_long();
  ctrl_bytes_t x = ctrl_random(SD_DELTA_PART_MAX + 200);
  ctrl_bytes_t target = ctrl_edit(ctrl_slice(x, 0, 6000), 4, 32);
  ctrl_bytes_t good = ctrl_slice(x, 0, 4096);
  env.sb.keep_log = 1;
  ctrl_reset();
  env.enable();
  ctrl_send_job(ctrl_slice(x, 0, SD_DELTA_PART_MAX + 1), target, 8'd1);
  ctrl_send_job(ctrl_slice(x, 0, SD_DELTA_PART_MAX + 200), target, 8'd2, KEEP_SPARSE, SEG_MIXED);
  ctrl_send_job(ctrl_slice(x, 0, SD_DELTA_PART_MAX), target, 8'd3);
  ctrl_send(1'b1, 8'd4, ctrl_slice(x, 0, SD_DELTA_PART_MAX + 8));
  ctrl_send_job(good, target, 8'd4);
  ctrl_send(1'b1, 8'd5, good);
  ctrl_send_job(ctrl_slice(x, 0, SD_DELTA_PART_MAX + 1), target, 8'd5, KEEP_RANDOM, SEG_SPLIT);
  ctrl_send_job(good, target, 8'd6);
  ctrl_send_job(ctrl_slice(x, 0, SD_DELTA_PART_MAX + 3), target, 8'd7, KEEP_DENSE, SEG_SHIFTED);
  ctrl_send_job(ctrl_slice(x, 0, SD_DELTA_PART_MAX), target, 8'd8, KEEP_DENSE, SEG_SHIFTED);
  ctrl_wait_done();
  ctrl_expect_status(0, CTRL_BASE_LONG, CTRL_FLAGS, "too-long base");
  ctrl_expect_field(0, SD_DELTA_REC_LENGTHS, 0, SD_DELTA_PART_MAX + 1, "BASE_LEN");
  ctrl_expect_field(0, SD_DELTA_REC_STATUS, 1, 0, "DELTA_LEN");
  ctrl_expect_status(1, CTRL_BASE_LONG, CTRL_FLAGS, "too-long sparse base");
  ctrl_expect_field(1, SD_DELTA_REC_LENGTHS, 0, SD_DELTA_PART_MAX + 200, "BASE_LEN");
  ctrl_expect_status(2, CTRL_HAS_BASE, CTRL_FLAGS, "base of 65,536 bytes");
  ctrl_expect_status(3, CTRL_HAS_BASE | CTRL_REPLACED, CTRL_FLAGS, "too-long base replaced");
  ctrl_expect_status(4, CTRL_BASE_LONG | CTRL_REPLACED, CTRL_FLAGS, "base replaced by a too-long one");
  ctrl_expect_status(5, CTRL_HAS_BASE, CTRL_FLAGS, "delta job after the too-long bases");
  ctrl_expect_status(6, CTRL_BASE_LONG, CTRL_FLAGS, "too-long base, shifted beats");
  ctrl_expect_status(7, CTRL_HAS_BASE, CTRL_FLAGS, "base of 65,536 bytes, shifted beats");
  ctrl_check_counters("at the end");
endtask

task automatic ctrl_target_too_long();
  ctrl_bytes_t base = ctrl_random(8192);
  ctrl_bytes_t target;
  ctrl_bytes_t none;
  env.sb.keep_log = 1;
  ctrl_reset();
  env.enable();
  // sketch jobs
  ctrl_send(1'b0, 8'd1, ctrl_random(SD_DELTA_PART_MAX + 1));
  ctrl_send(1'b0, 8'd2, ctrl_random(SD_DELTA_PART_MAX + 1000), KEEP_SPARSE, SEG_MIXED);
  ctrl_send(1'b0, 8'd3, ctrl_random(SD_DELTA_PART_MAX));
  // delta jobs over the first 65,536 bytes, made of edited copies of the base
  target = new[SD_DELTA_PART_MAX + 300];
  for (int i = 0; i < target.size(); i += 8192) begin
    ctrl_bytes_t piece = ctrl_edit(base, 2, 16);
    for (int j = 0; j < piece.size() && i + j < target.size(); j++) target[i+j] = piece[j];
  end
  ctrl_send_job(base, target, 8'd4);
  ctrl_send_job(base, ctrl_slice(target, 0, SD_DELTA_PART_MAX + 1), 8'd5, KEEP_RANDOM, SEG_MIXED);
  ctrl_send_job(base, ctrl_slice(target, 0, SD_DELTA_PART_MAX), 8'd6);
  ctrl_send_job(base, ctrl_edit(base, 8, 64), 8'd7);
  // byte 65,536 in the middle of a beat
  ctrl_send_job(base, ctrl_slice(target, 0, SD_DELTA_PART_MAX + 5), 8'd8, KEEP_DENSE, SEG_SHIFTED);
  ctrl_send(1'b0, 8'd9, ctrl_slice(target, 0, SD_DELTA_PART_MAX + 3), KEEP_DENSE, SEG_SHIFTED);
  ctrl_wait_done();
  ctrl_expect_status(0, CTRL_TARGET_LONG, CTRL_FLAGS, "too-long target");
  ctrl_expect_field(0, SD_DELTA_REC_LENGTHS, 1, SD_DELTA_PART_MAX + 1, "TARGET_LEN");
  ctrl_expect_status(1, CTRL_TARGET_LONG, CTRL_FLAGS, "too-long sparse target");
  ctrl_expect_field(1, SD_DELTA_REC_LENGTHS, 1, SD_DELTA_PART_MAX + 1000, "TARGET_LEN");
  ctrl_expect_status(2, 0, CTRL_FLAGS, "target of 65,536 bytes");
  for (int job = 3; job < 5; job++) begin
    bit [63:0] bytes = ctrl_record_beat(job, SD_DELTA_REC_BYTES);
    ctrl_expect_status(job, CTRL_HAS_BASE | CTRL_TARGET_LONG, CTRL_FLAGS, "too-long delta target");
    if (bytes[31:0] + bytes[63:32] != SD_DELTA_PART_MAX)
      error($sformatf("job %0d: COPY_BYTES %0d and INSERT_BYTES %0d do not add up to 65,536", job,
                      bytes[31:0], bytes[63:32]));
  end
  ctrl_expect_status(5, CTRL_HAS_BASE, CTRL_FLAGS, "delta target of 65,536 bytes");
  ctrl_expect_status(6, CTRL_HAS_BASE, CTRL_FLAGS, "delta job after the too-long targets");
  ctrl_expect_status(7, CTRL_HAS_BASE | CTRL_TARGET_LONG, CTRL_FLAGS, "too-long target, shifted beats");
  ctrl_expect_field(7, SD_DELTA_REC_LENGTHS, 1, SD_DELTA_PART_MAX + 5, "TARGET_LEN");
  ctrl_expect_status(8, CTRL_TARGET_LONG, CTRL_FLAGS, "too-long sketch target, shifted beats");
  ctrl_check_counters("at the end");
endtask

// Base after base. The later base is a prefix of the earlier one and the
// target comes from past its end, so a table entry left by the earlier base
// would point past the base.
task automatic ctrl_base_replaced();
  ctrl_bytes_t x = ctrl_random(8192);
  ctrl_bytes_t b1 = ctrl_random(4096);
  ctrl_bytes_t none;
  env.sb.keep_log = 1;
  ctrl_reset();
  env.enable();
  ctrl_send(1'b1, 8'd9, x);
  ctrl_send_job(ctrl_slice(x, 0, 1024), ctrl_slice(x, 1024 - 64, 3000), 8'd1);
  ctrl_send(1'b1, 8'd9, ctrl_random(3000));
  ctrl_send(1'b1, 8'd9, ctrl_random(200));
  ctrl_send_job(x, ctrl_edit(x, 8, 64), 8'd2, KEEP_RANDOM, SEG_MIXED);

  // the parts B1, T1, T2, B2, empty B3, T3 make three jobs; T2 is close to B1
  ctrl_send(1'b1, 8'd7, b1);
  ctrl_send(1'b0, 8'd3, ctrl_edit(b1, 4, 16));
  ctrl_send(1'b0, 8'd4, ctrl_edit(b1, 2, 16));
  ctrl_send(1'b1, 8'd8, ctrl_random(2000));
  ctrl_send(1'b1, 8'd9, none);
  ctrl_send(1'b0, 8'd5, ctrl_edit(b1, 2, 16));
  ctrl_wait_done();
  ctrl_expect_status(0, CTRL_HAS_BASE | CTRL_REPLACED, CTRL_FLAGS, "prefix base after its whole");
  ctrl_expect_field(0, SD_DELTA_REC_LENGTHS, 0, 1024, "BASE_LEN");
  ctrl_expect_status(1, CTRL_HAS_BASE | CTRL_REPLACED, CTRL_FLAGS, "three bases");
  ctrl_expect_field(1, SD_DELTA_REC_LENGTHS, 0, 8192, "BASE_LEN");
  ctrl_expect_status(2, CTRL_HAS_BASE, CTRL_FLAGS, "B1 then T1");
  ctrl_expect_status(3, 0, CTRL_FLAGS, "T2 alone");
  ctrl_expect_field(3, SD_DELTA_REC_STATUS, 1, 0, "DELTA_LEN of T2");
  ctrl_expect_status(4, CTRL_REPLACED, CTRL_FLAGS, "B2, empty B3, T3");
  ctrl_expect_field(4, SD_DELTA_REC_LENGTHS, 0, 0, "BASE_LEN after an empty base");
  for (int job = 0; job < 5; job++)
    if (sd_dm_tag(job) != job + 1) error($sformatf("job %0d has tag %0d in the model", job, sd_dm_tag(job)));
  ctrl_check_counters("at the end");
endtask

// Empty base parts alone and after a base
task automatic ctrl_empty_base();
  ctrl_bytes_t x = ctrl_random(8192);
  ctrl_bytes_t none;
  env.sb.keep_log = 1;
  ctrl_reset();
  env.enable();
  ctrl_send_job(none, ctrl_edit(x, 2, 8), 8'd1);
  ctrl_send_job(none, none, 8'd2);
  ctrl_send(1'b1, 8'd9, x);
  ctrl_send_job(none, ctrl_edit(x, 8, 64), 8'd3, KEEP_ZERO_BEATS, SEG_EMPTY_LAST);
  ctrl_send(1'b1, 8'd9, none);
  ctrl_send_job(ctrl_slice(x, 0, 2048), ctrl_slice(x, 1024, 4096), 8'd4);
  ctrl_send_job(x, ctrl_edit(x, 8, 64), 8'd5);
  ctrl_wait_done();
  ctrl_expect_status(0, 0, CTRL_FLAGS, "empty base alone");
  ctrl_expect_field(0, SD_DELTA_REC_LENGTHS, 0, 0, "BASE_LEN");
  ctrl_expect_status(1, CTRL_NO_ANCHOR, CTRL_FLAGS | CTRL_NO_ANCHOR, "empty base and empty target");
  ctrl_expect_status(2, CTRL_REPLACED, CTRL_FLAGS, "base, empty base, target");
  ctrl_expect_field(2, SD_DELTA_REC_STATUS, 1, 0, "DELTA_LEN after an empty base");
  ctrl_expect_status(3, CTRL_HAS_BASE | CTRL_REPLACED, CTRL_FLAGS, "empty base, base, target");
  ctrl_expect_status(4, CTRL_HAS_BASE, CTRL_FLAGS, "delta job after the empty bases");
  ctrl_check_counters("at the end");
endtask

// Delta beats as they leave, for the shape of a job's delta
typedef struct {
  bit [7:0] keep;
  bit [7:0] id;
  bit       last;
  bit [63:0] data;
} ctrl_delta_beat_t;
ctrl_delta_beat_t ctrl_delta_beats[$];

always @(negedge clk)
  if (tb.rst_n && tb.m_axis_delta_tvalid && tb.m_axis_delta_tready)
    ctrl_delta_beats.push_back('{tb.m_axis_delta_tkeep, tb.m_axis_delta_tid, tb.m_axis_delta_tlast,
                                 tb.m_axis_delta_tdata});

task automatic ctrl_empty_target();
  ctrl_bytes_t none;
  ctrl_bytes_t base = ctrl_random(3000);
  env.sb.keep_log = 1;
  ctrl_reset();
  env.enable();
  ctrl_delta_beats.delete();
  ctrl_send(1'b0, 8'd1, none);
  ctrl_send_job(base, none, 8'd2);
  ctrl_send(1'b0, 8'd3, none, KEEP_ZERO_BEATS, SEG_EMPTY_LAST);
  ctrl_send_job(base, none, 8'd4, KEEP_ZERO_BEATS, SEG_EMPTY_FIRST);
  ctrl_send_job(base, ctrl_edit(base, 2, 8), 8'd5);
  ctrl_wait_done();
  for (int job = 0; job < 4; job++) begin
    ctrl_expect_status(job, (job % 2 ? CTRL_HAS_BASE : 16'h0) | CTRL_NO_ANCHOR, CTRL_FLAGS | CTRL_NO_ANCHOR,
                       "empty target");
    ctrl_expect_field(job, SD_DELTA_REC_LENGTHS, 1, 0, "TARGET_LEN");
    ctrl_expect_field(job, SD_DELTA_REC_ANCHORS, 0, 0, "ANCHORS");
    for (int beat = SD_DELTA_REC_SF0; beat <= SD_DELTA_REC_SF2; beat++)
      if (ctrl_record_beat(job, beat) != 0) error($sformatf("job %0d: super-feature %0d not 0", job, beat - SD_DELTA_REC_SF0));
  end
  // the two delta jobs each send one beat, TKEEP zero and TLAST
  if (ctrl_delta_beats.size() < 2) error($sformatf("%0d delta beats for the empty targets", ctrl_delta_beats.size()));
  else
    for (int i = 0; i < 2; i++)
      if (ctrl_delta_beats[i].keep != 0 || !ctrl_delta_beats[i].last || ctrl_delta_beats[i].id != 8'(2 + 2 * i))
        error($sformatf("delta beat %0d of the empty targets: TKEEP %08b TLAST %0d TID %0d", i,
                        ctrl_delta_beats[i].keep, ctrl_delta_beats[i].last, ctrl_delta_beats[i].id));
  ctrl_check_counters("at the end");
endtask

// DELTA_LIMIT at and around the instruction boundaries of the specification's
// example: COPY 0 4,000 (5 bytes), INSERT of 1 (3 bytes), COPY 4,001 4,191 (5 bytes)
task automatic ctrl_over_limit();
  int limits[$] = '{0, 1, 4, 5, 6, 7, 8, 9, 12, 13, 14, 100, 'h1FFFF};
  int literal_limits[$] = '{4097, 4098, 4099, 5003, 5004};
  ctrl_bytes_t base = ctrl_random(8192);
  ctrl_bytes_t target = base;
  ctrl_bytes_t none;
  int job = 0;
  target[4000] = base[4000] == 8'hAA ? 8'h55 : 8'hAA;
  env.sb.keep_log = 1;
  ctrl_reset();
  foreach (limits[i]) begin
    int want = limits[i] < 5 ? 0 : limits[i] < 8 ? 5 : limits[i] < 13 ? 8 : 13;
    env.enable(SD_DELTA_ANCHOR_MASK_RESET, limits[i]);
    ctrl_send_job(base, target, 8'(i));
    ctrl_send_job(base, none, 8'(i + 64));
    ctrl_wait_done();
    ctrl_expect_field(job, SD_DELTA_REC_STATUS, 1, want, $sformatf("DELTA_LEN under DELTA_LIMIT %0d", limits[i]));
    ctrl_expect_status(job, CTRL_HAS_BASE | (want < 13 ? CTRL_OVER : 16'h0), CTRL_FLAGS,
                       $sformatf("DELTA_LIMIT %0d", limits[i]));
    ctrl_expect_field(job, SD_DELTA_REC_COUNTS, 0, (want >= 5) + (want >= 13), "COPIES");
    ctrl_expect_field(job, SD_DELTA_REC_COUNTS, 1, want >= 8, "INSERTS");
    ctrl_expect_status(job + 1, CTRL_HAS_BASE, CTRL_FLAGS, $sformatf("empty target under DELTA_LIMIT %0d", limits[i]));
    job += 2;
  end
  // a literal run of 5,000 bytes: INSERT of 4,096 (4,098 bytes), INSERT of 904 (906 bytes)
  foreach (literal_limits[i]) begin
    int want = literal_limits[i] < 4098 ? 0 : literal_limits[i] < 5004 ? 4098 : 5004;
    env.enable(SD_DELTA_ANCHOR_MASK_RESET, literal_limits[i]);
    ctrl_send_job(base, ctrl_random(5000), 8'(i + 32));
    ctrl_wait_done();
    ctrl_expect_field(job, SD_DELTA_REC_STATUS, 1, want, $sformatf("DELTA_LEN of literals under DELTA_LIMIT %0d",
                                                                   literal_limits[i]));
    ctrl_expect_status(job, CTRL_HAS_BASE | (want < 5004 ? CTRL_OVER : 16'h0), CTRL_FLAGS,
                       $sformatf("literals under DELTA_LIMIT %0d", literal_limits[i]));
    job++;
  end
  ctrl_check_counters("at the end");
endtask

// Table epochs and the clear after reset

// One 8 KiB base X fills the table. Then come bases of under 16 bytes, which
// have no anchors, so X's entries stay until the per-base clear removes
// them. Around the 256th base, when the epoch comes round again, probe jobs
// take a prefix of X as base and a target from past its end, where only a
// left-over entry of X could find a match.
task automatic ctrl_epoch_wrap();
  ctrl_bytes_t x = ctrl_random(8192);
  ctrl_reset();
  env.enable();
  ctrl_send_job(x, ctrl_edit(x, 8, 64), 8'd0);
  for (int job = 1; job < 300; job++) begin
    if (job >= 248 && job <= 266)
      ctrl_send_job(ctrl_slice(x, 0, 1024), ctrl_slice(x, 1024 - 64, 2064), 8'(job));
    else
      ctrl_send_job(ctrl_random($urandom_range(15, 1)), ctrl_random($urandom_range(64, 16)), 8'(job));
    // keep the queue short
    while (env.source.parts.size() > 16) @(posedge clk);
  end
  for (int job = 0; job < 16; job++) ctrl_send_random_job(8'(job), 8192);
  ctrl_wait_done();
  ctrl_check_counters("at the end");
endtask

// The table left by X before a reset must be gone after it; a delta job
// waits at the port from the first cycle after the release.
task automatic ctrl_delta_after_reset();
  ctrl_reset();
  for (int round = 0; round < 4; round++) begin
    ctrl_bytes_t x = ctrl_random(8192);
    // X is the first base after a reset, and so is the probe
    ctrl_reset_watched($urandom_range(4, 1));
    env.enable();
    ctrl_send_job(x, ctrl_edit(x, 8, 64), 8'd1);
    ctrl_wait_done();
    ctrl_reset_watched($urandom_range(4, 1));
    ctrl_send_job(ctrl_slice(x, 0, 1024), ctrl_slice(x, 1024 - 64, 3000), 8'd2,
                  round % 2 ? KEEP_RANDOM : KEEP_DENSE, round % 2 ? SEG_MIXED : SEG_PLAIN);
    ctrl_send_job(x, ctrl_edit(x, 8, 64), 8'd3);
    ctrl_cycles(1);
    ctrl_write(SD_DELTA_REG_CTRL, 32'h1, 1'b0, "CTRL.ENABLE while CLEARING");
    ctrl_wait_done();
    ctrl_check_counters($sformatf("round %0d", round));
  end
endtask

`include "sd_delta_perf_tests.svh"

// Test table

task automatic run_ctrl_test(input string name, output bit found);
  found = 1;
  case (name)
    "regs": ctrl_regs();
    "counters": ctrl_counters();
    "irq": ctrl_irq();
    "credits": ctrl_credits();
    "reset_idle": ctrl_reset_idle();
    "reset_mid": ctrl_reset_mid();
    "reset_first_cycle": ctrl_reset_first_cycle();
    "reset_random": ctrl_reset_random();
    "reset_apb": ctrl_reset_apb();
    "reset_clearing": ctrl_reset_clearing();
    "enable_mid": ctrl_enable_mid();
    "base_too_long": ctrl_base_too_long();
    "target_too_long": ctrl_target_too_long();
    "base_replaced": ctrl_base_replaced();
    "empty_base_parts": ctrl_empty_base();
    "empty_target": ctrl_empty_target();
    "over_limit": ctrl_over_limit();
    "epoch_wrap": ctrl_epoch_wrap();
    "delta_after_reset": ctrl_delta_after_reset();
    default: run_perf_test(name, found);
  endcase
endtask
