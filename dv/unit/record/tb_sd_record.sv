// Unit testbench of sd_record

module tb_sd_record;

  localparam string TEST_NAME = "unit-record";
  localparam int NUM_TAGS = 64;
  localparam int NUM_STREAMS = 16;
  localparam int WATCHDOG_CYCLES = 400000;

  localparam logic [1:0] KIND_CHUNK = 2'd0;
  localparam logic [1:0] KIND_END = 2'd1;
  localparam logic [1:0] KIND_ABORT = 2'd2;
  localparam logic [1:0] REASON_MATCH = 2'd1;
  localparam logic [1:0] REASON_MAX = 2'd2;
  localparam logic [1:0] REASON_END = 2'd3;
  localparam logic [2:0] RESULT_NEW = 3'd0;
  localparam logic [2:0] RESULT_DUPLICATE = 3'd1;
  localparam logic [2:0] RESULT_WRITE_ERROR = 3'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // a falling edge at start, so the asynchronous resets act before the first clock
  initial #1 rst_n = 1'b0;

  logic dsp_app0_valid = 1'b0;
  logic [5:0] dsp_app0_tag = '0;
  logic [3:0] dsp_app0_stream = '0;
  logic [1:0] dsp_app0_kind = '0;
  logic [47:0] dsp_app0_offset = '0;
  logic [7:0] dsp_app0_count = '0;
  logic dsp_app1_valid = 1'b0;
  logic [5:0] dsp_app1_tag = '0;
  logic [3:0] dsp_app1_stream = '0;
  logic [1:0] dsp_app1_kind = '0;
  logic [47:0] dsp_app1_offset = '0;
  logic [7:0] dsp_app1_count = '0;
  logic dsp_close0_valid = 1'b0;
  logic [5:0] dsp_close0_tag = '0;
  logic [16:0] dsp_close0_len = '0;
  logic [1:0] dsp_close0_reason = '0;
  logic dsp_close1_valid = 1'b0;
  logic [5:0] dsp_close1_tag = '0;
  logic [16:0] dsp_close1_len = '0;
  logic [1:0] dsp_close1_reason = '0;
  logic dsp_drop_valid = 1'b0;
  logic [5:0] dsp_drop_tag = '0;
  wire rec_free_valid;
  wire [5:0] rec_free_tag;
  logic sha_dig_valid = 1'b0;
  logic [5:0] sha_dig_tag = '0;
  logic [255:0] sha_dig_data = '0;
  logic idx_dig_ready = 1'b0;
  logic idx_res_valid = 1'b0;
  logic [5:0] idx_res_tag = '0;
  logic [2:0] idx_res_result = '0;
  logic [63:0] idx_res_locator = '0;
  wire [63:0] m_axis_tdata;
  wire [3:0] m_axis_tid;
  wire m_axis_tlast;
  wire m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  wire rec_idle;
  wire rec_evt_chunk;
  wire rec_evt_new;
  wire rec_evt_duplicate;
  wire rec_evt_error;
  wire rec_evt_abort;
  wire [3:0] rec_evt_abort_stream;

  sd_record dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .dsp_app0_valid   (dsp_app0_valid),
      .dsp_app0_tag     (dsp_app0_tag),
      .dsp_app0_stream  (dsp_app0_stream),
      .dsp_app0_kind    (dsp_app0_kind),
      .dsp_app0_offset  (dsp_app0_offset),
      .dsp_app0_count   (dsp_app0_count),
      .dsp_app1_valid   (dsp_app1_valid),
      .dsp_app1_tag     (dsp_app1_tag),
      .dsp_app1_stream  (dsp_app1_stream),
      .dsp_app1_kind    (dsp_app1_kind),
      .dsp_app1_offset  (dsp_app1_offset),
      .dsp_app1_count   (dsp_app1_count),
      .dsp_close0_valid (dsp_close0_valid),
      .dsp_close0_tag   (dsp_close0_tag),
      .dsp_close0_len   (dsp_close0_len),
      .dsp_close0_reason(dsp_close0_reason),
      .dsp_close1_valid (dsp_close1_valid),
      .dsp_close1_tag   (dsp_close1_tag),
      .dsp_close1_len   (dsp_close1_len),
      .dsp_close1_reason(dsp_close1_reason),
      .dsp_drop_valid   (dsp_drop_valid),
      .dsp_drop_tag     (dsp_drop_tag),
      .rec_free_valid   (rec_free_valid),
      .rec_free_tag     (rec_free_tag),
      .sha_dig_valid    (sha_dig_valid),
      .sha_dig_tag      (sha_dig_tag),
      .sha_dig_data     (sha_dig_data),
      .idx_dig_ready    (idx_dig_ready),
      .idx_res_valid    (idx_res_valid),
      .idx_res_tag      (idx_res_tag),
      .idx_res_result   (idx_res_result),
      .idx_res_locator  (idx_res_locator),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tid       (m_axis_tid),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .rec_idle         (rec_idle),
      .rec_evt_chunk    (rec_evt_chunk),
      .rec_evt_new      (rec_evt_new),
      .rec_evt_duplicate(rec_evt_duplicate),
      .rec_evt_error    (rec_evt_error),
      .rec_evt_abort    (rec_evt_abort),
      .rec_evt_abort_stream(rec_evt_abort_stream)
  );

  // ---------------------------------------------------------------------------
  // bench bookkeeping, one entry per tag

  typedef struct {
    bit live;
    bit [3:0] stream;
    bit [1:0] kind;
    bit [47:0] offset;
    bit [7:0] count;
    bit closed;
    bit [16:0] length;
    bit [1:0] reason;
    bit dropped;
    bit digested;
    bit [255:0] digest;
    bit resulted;
    bit [2:0] result;
    bit [63:0] locator;
    bit received;
  } node_t;

  node_t nodes[NUM_TAGS];
  int free_pool[$];
  int order[NUM_STREAMS][$];
  int need_digest[$];
  int need_result[$];
  int live_count;

  // per-stream dispatch state
  int open_tag[NUM_STREAMS];
  bit [47:0] position[NUM_STREAMS];
  bit abort_pending[NUM_STREAMS];
  bit [7:0] abort_count[NUM_STREAMS];

  // ports used by dispatch in the current cycle
  int apps_used;
  int closes_used;
  bit drop_used;

  // output side
  int beat_index;
  bit fairness_on;
  int fairness_from;
  int turns;
  int last_turn[NUM_STREAMS];
  int record_tag;
  bit [63:0] expect_beats[8];

  // knobs
  int ready_force = -1;
  int fill_left;
  bit release_asked;
  event tick_event;
  bit generate_on;
  bit draining;
  int dispatch_percent;
  int abort_percent;
  int digest_percent;
  int result_percent;
  int ready_percent;

  // tallies
  int cycle;
  int nodes_appended;
  int records_received;
  int drops_skipped;
  int same_cycle_closes;
  int two_stream_cycles;
  int expect_chunk;
  int expect_new;
  int expect_duplicate;
  int expect_error;
  int expect_abort;
  int seen_chunk;
  int seen_new;
  int seen_duplicate;
  int seen_error;
  int seen_abort;
  int expect_abort_stream[NUM_STREAMS];
  int seen_abort_stream[NUM_STREAMS];
  bit passed;

  function automatic void fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s %s", TEST_NAME, reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void bench_reset();
    free_pool.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      nodes[t] = '{default: '0};
      free_pool.push_back(t);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      order[s].delete();
      open_tag[s] = -1;
      position[s] = '0;
      abort_pending[s] = 1'b0;
    end
    need_digest.delete();
    need_result.delete();
    live_count = 0;
    beat_index = 0;
  endfunction

  function automatic int take_tag();
    int pick = $urandom_range(0, free_pool.size() - 1);
    int tag = free_pool[pick];
    free_pool.delete(pick);
    return tag;
  endfunction

  // ---------------------------------------------------------------------------
  // dispatch stand-in

  task automatic append(input int tag, input int stream, input bit [1:0] kind,
                        input bit [47:0] offset, input bit [7:0] count);
    nodes[tag] = '{default: '0};
    nodes[tag].live = 1'b1;
    nodes[tag].stream = 4'(stream);
    nodes[tag].kind = kind;
    nodes[tag].offset = offset;
    nodes[tag].count = count;
    order[stream].push_back(tag);
    live_count++;
    nodes_appended++;
    if (apps_used == 0) begin
      dsp_app0_valid = 1'b1;
      dsp_app0_tag = 6'(tag);
      dsp_app0_stream = 4'(stream);
      dsp_app0_kind = kind;
      dsp_app0_offset = offset;
      dsp_app0_count = count;
    end else begin
      dsp_app1_valid = 1'b1;
      dsp_app1_tag = 6'(tag);
      dsp_app1_stream = 4'(stream);
      dsp_app1_kind = kind;
      dsp_app1_offset = offset;
      dsp_app1_count = count;
    end
    apps_used++;
  endtask

  task automatic close(input int tag, input bit [16:0] length, input bit [1:0] reason);
    nodes[tag].closed = 1'b1;
    nodes[tag].length = length;
    nodes[tag].reason = reason;
    need_digest.push_back(tag);
    if (closes_used == 0) begin
      dsp_close0_valid = 1'b1;
      dsp_close0_tag = 6'(tag);
      dsp_close0_len = length;
      dsp_close0_reason = reason;
    end else begin
      dsp_close1_valid = 1'b1;
      dsp_close1_tag = 6'(tag);
      dsp_close1_len = length;
      dsp_close1_reason = reason;
    end
    closes_used++;
  endtask

  task automatic drop(input int tag);
    nodes[tag].dropped = 1'b1;
    dsp_drop_valid = 1'b1;
    dsp_drop_tag = 6'(tag);
    drop_used = 1'b1;
  endtask

  function automatic bit [47:0] instance_start();
    // now and then start high so every offset bit moves
    return $urandom_range(0, 9) == 0 ? {1'b0, 15'($urandom), 32'($urandom)} : 48'd0;
  endfunction

  function automatic bit [16:0] cut_length(output bit [1:0] reason);
    if ($urandom_range(0, 4) == 0) begin
      reason = REASON_MAX;
      return 17'd65536;
    end
    reason = REASON_MATCH;
    return 17'($urandom_range(2048, 65536));
  endfunction

  // One dispatch action on a stream, using the ports still free this cycle.
  task automatic stream_action(input int s, input bit first);
    int apps_free = 2 - apps_used;
    int closes_free = 2 - closes_used;
    int roll = $urandom_range(0, 99);
    bit [1:0] reason;
    bit [16:0] length;
    int tag;

    if (abort_pending[s]) begin
      if (apps_free < 1 || free_pool.size() < 1) return;
      append(take_tag(), s, KIND_ABORT, position[s], abort_count[s]);
      abort_pending[s] = 1'b0;
      position[s] = instance_start();
      return;
    end

    if (open_tag[s] < 0) begin
      if (draining) return;
      if (roll < 60) begin
        if (apps_free < 1 || free_pool.size() < 1) return;
        tag = take_tag();
        append(tag, s, KIND_CHUNK, position[s], 8'd0);
        open_tag[s] = tag;
      end else if (roll < 75) begin
        // instance that ended on a cut, or an empty one
        if (apps_free < 1 || free_pool.size() < 1) return;
        append(take_tag(), s, KIND_END, position[s], 8'd0);
        position[s] = instance_start();
      end else if (roll < 75 + abort_percent / 4) begin
        if (apps_free < 1 || free_pool.size() < 1) return;
        append(take_tag(), s, KIND_ABORT, position[s], 8'($urandom_range(0, 2)));
        position[s] = instance_start();
      end
      return;
    end

    if (draining) roll = 50;
    if (roll < 45) begin
      // cut, usually with the next chunk opening in the same beat
      if (closes_free < 1) return;
      length = cut_length(reason);
      close(open_tag[s], length, reason);
      position[s] += 48'(length);
      open_tag[s] = -1;
      if ($urandom_range(0, 9) < 7 && apps_free >= 1 && free_pool.size() >= 1) begin
        tag = take_tag();
        append(tag, s, KIND_CHUNK, position[s], 8'd0);
        open_tag[s] = tag;
      end
    end else if (roll < 52) begin
      // final beat closes the open chunk
      if (closes_free < 1 || apps_free < 1 || free_pool.size() < 1) return;
      length = 17'($urandom_range(1, 65536));
      close(open_tag[s], length, REASON_END);
      position[s] += 48'(length);
      append(take_tag(), s, KIND_END, position[s], 8'd0);
      open_tag[s] = -1;
      position[s] = instance_start();
    end else if (roll < 75) begin
      // final beat with a cut: close, open, close at END and the END marker
      if (!first || closes_free < 2 || apps_free < 2 || free_pool.size() < 2) return;
      length = cut_length(reason);
      close(open_tag[s], length, reason);
      position[s] += 48'(length);
      tag = take_tag();
      append(tag, s, KIND_CHUNK, position[s], 8'd0);
      length = 17'($urandom_range(1, 7));
      close(tag, length, REASON_END);
      position[s] += 48'(length);
      append(take_tag(), s, KIND_END, position[s], 8'd0);
      open_tag[s] = -1;
      position[s] = instance_start();
      same_cycle_closes++;
    end else if (roll < 75 + abort_percent) begin
      // abort drops the open chunk, the marker now or a few cycles later
      if (drop_used) return;
      drop(open_tag[s]);
      open_tag[s] = -1;
      abort_count[s] = 8'($urandom_range(1, 3));
      if ($urandom_range(0, 1) == 0 && apps_free >= 1 && free_pool.size() >= 1) begin
        append(take_tag(), s, KIND_ABORT, position[s], abort_count[s]);
        position[s] = instance_start();
      end else begin
        abort_pending[s] = 1'b1;
      end
    end
  endtask

  task automatic dispatch();
    int s = $urandom_range(0, NUM_STREAMS - 1);
    int other;
    apps_used   = 0;
    closes_used = 0;
    drop_used   = 1'b0;
    if ($urandom_range(0, 99) >= dispatch_percent) return;
    stream_action(s, 1'b1);
    if ($urandom_range(0, 1) == 0) begin
      other = (s + $urandom_range(1, NUM_STREAMS - 1)) % NUM_STREAMS;
      stream_action(other, 1'b0);
      if (apps_used == 2 && dsp_app0_stream != dsp_app1_stream) two_stream_cycles++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // SHA and index stand-ins, results out of order across tags

  task automatic drive_digest();
    if (sha_dig_valid && idx_dig_ready) begin
      nodes[sha_dig_tag].digested = 1'b1;
      nodes[sha_dig_tag].digest   = sha_dig_data;
      need_result.push_back(int'(sha_dig_tag));
      sha_dig_valid = 1'b0;
    end
    if (!sha_dig_valid && need_digest.size() > 0 && $urandom_range(0, 99) < digest_percent) begin
      int pick = $urandom_range(0, need_digest.size() - 1);
      sha_dig_valid = 1'b1;
      sha_dig_tag   = 6'(need_digest[pick]);
      for (int w = 0; w < 8; w++) sha_dig_data[w*32+:32] = $urandom;
      need_digest.delete(pick);
    end
    idx_dig_ready = $urandom_range(0, 9) < 7;
  endtask

  task automatic drive_result();
    idx_res_valid = 1'b0;
    if (need_result.size() > 0 && $urandom_range(0, 99) < result_percent) begin
      int pick = $urandom_range(0, need_result.size() - 1);
      int tag = need_result[pick];
      need_result.delete(pick);
      nodes[tag].resulted = 1'b1;
      nodes[tag].result = 3'($urandom_range(0, 4));
      nodes[tag].locator = {$urandom, $urandom};
      idx_res_valid = 1'b1;
      idx_res_tag = 6'(tag);
      idx_res_result = nodes[tag].result;
      idx_res_locator = nodes[tag].locator;
    end
  endtask

  // ---------------------------------------------------------------------------
  // record sink and free monitor

  function automatic void expected_record(input int tag);
    node_t n = nodes[tag];
    bit chunk = n.kind == KIND_CHUNK;
    bit has_locator = n.result == RESULT_NEW || n.result == RESULT_DUPLICATE || n.result == RESULT_WRITE_ERROR;
    expect_beats[0] = {
      32'(chunk ? n.length : 17'd0),
      8'd0,
      n.kind == KIND_ABORT ? n.count : 8'd0,
      4'd0,
      n.stream,
      1'b0,
      chunk ? n.result : 3'd0,
      chunk ? n.reason : 2'd0,
      n.kind
    };
    expect_beats[1] = {16'd0, n.offset};
    expect_beats[2] = chunk && has_locator ? n.locator : 64'd0;
    for (int b = 3; b < 7; b++) expect_beats[b] = chunk ? n.digest[(b-3)*64+:64] : 64'd0;
    expect_beats[7] = 64'd0;
  endfunction

  task automatic take_beat();
    int s = int'(m_axis_tid);
    if (beat_index == 0) begin
      if (order[s].size() == 0) fail($sformatf("record on stream %0d with nothing appended", s));
      record_tag = order[s][0];
      if (nodes[record_tag].dropped)
        fail($sformatf("dropped tag %0d sent on stream %0d", record_tag, s));
      if (nodes[record_tag].received) fail($sformatf("tag %0d sent twice", record_tag));
      if (nodes[record_tag].kind == KIND_CHUNK
          && !(nodes[record_tag].closed && nodes[record_tag].digested && nodes[record_tag].resulted))
        fail($sformatf("chunk record of tag %0d before its result", record_tag));
      expected_record(record_tag);
      if (fairness_on && records_received >= fairness_from) check_turn(s);
    end
    if (m_axis_tid !== nodes[record_tag].stream) fail("TID changed inside a record");
    if (m_axis_tlast !== (beat_index == 7))
      fail($sformatf("TLAST %0b on beat %0d", m_axis_tlast, beat_index));
    if (m_axis_tdata !== expect_beats[beat_index])
      fail($sformatf(
           "stream %0d tag %0d beat %0d: %h, expected %h",
           s,
           record_tag,
           beat_index,
           m_axis_tdata,
           expect_beats[beat_index]
           ));
    if (beat_index == 7) begin
      nodes[record_tag].received = 1'b1;
      records_received++;
      case (nodes[record_tag].kind)
        KIND_CHUNK: begin
          expect_chunk++;
          if (nodes[record_tag].result == RESULT_NEW) expect_new++;
          else if (nodes[record_tag].result == RESULT_DUPLICATE) expect_duplicate++;
          else expect_error++;
        end
        KIND_ABORT: begin
          expect_abort++;
          expect_abort_stream[s]++;
        end
        default: ;
      endcase
      beat_index = 0;
    end else begin
      beat_index++;
    end
  endtask

  // A sent tag is freed after every earlier node of its stream. A dropped tag
  // is skipped as soon as it heads the list, so it may overtake the one record
  // that is still leaving on the output.
  // With every queued record ready, a stream gets its next turn only after
  // each other stream that still holds records has had one.
  task automatic check_turn(input int s);
    for (int t = 0; t < NUM_STREAMS; t++) begin
      if (t != s && order[t].size() > 0 && last_turn[s] >= 0 && last_turn[t] < last_turn[s])
        fail($sformatf("stream %0d served twice while stream %0d waited", s, t));
    end
    turns++;
    last_turn[s] = turns;
  endtask

  task automatic take_free();
    int tag = int'(rec_free_tag);
    int s;
    int position_in_order;
    if (!nodes[tag].live) fail($sformatf("free of tag %0d that is not held", tag));
    s = nodes[tag].stream;
    position_in_order = -1;
    foreach (order[s][i]) if (order[s][i] == tag) position_in_order = i;
    if (nodes[tag].dropped) begin
      if (position_in_order > 1
          || (position_in_order == 1 && (nodes[order[s][0]].dropped || !m_axis_tvalid || m_axis_tid != 4'(s))))
        fail($sformatf("dropped tag %0d freed before it headed stream %0d", tag, s));
      drops_skipped++;
    end else begin
      if (position_in_order != 0)
        fail($sformatf("tag %0d freed ahead of tag %0d on stream %0d", tag, order[s][0], s));
      if (!nodes[tag].received) fail($sformatf("tag %0d freed before its record left", tag));
    end
    order[s].delete(position_in_order);
    nodes[tag].live = 1'b0;
    free_pool.push_back(tag);
    live_count--;
  endtask

  // ---------------------------------------------------------------------------
  // cycle step: the bench acts on falling edges, the design samples on rising

  task automatic cycle_work();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");

    dsp_app0_valid   = 1'b0;
    dsp_app1_valid   = 1'b0;
    dsp_close0_valid = 1'b0;
    dsp_close1_valid = 1'b0;
    dsp_drop_valid   = 1'b0;

    if (!rst_n) begin
      if (m_axis_tvalid !== 1'b0 || rec_free_valid !== 1'b0) fail("valid output in reset");
      sha_dig_valid = 1'b0;
      idx_res_valid = 1'b0;
      m_axis_tready = 1'b0;
      if (release_asked) begin
        // leave reset with an append on the first edge
        rst_n = 1'b1;
        release_asked = 1'b0;
        bench_reset();
        clear_events();
        apps_used   = 0;
        closes_used = 0;
        drop_used   = 1'b0;
        for (int i = 0; i < 50 && apps_used == 0; i++)
        stream_action($urandom_range(0, NUM_STREAMS - 1), 1'b1);
        if (apps_used == 0) fail("nothing appended in the first cycle after reset");
      end
      return;
    end

    if (live_count > 0 && rec_idle) fail($sformatf("rec_idle with %0d tags held", live_count));

    seen_chunk += int'(rec_evt_chunk);
    seen_new += int'(rec_evt_new);
    seen_duplicate += int'(rec_evt_duplicate);
    seen_error += int'(rec_evt_error);
    seen_abort += int'(rec_evt_abort);
    if (rec_evt_abort === 1'b1) seen_abort_stream[rec_evt_abort_stream]++;
    if (rec_free_valid === 1'b1) take_free();

    m_axis_tready = ready_force >= 0 ? ready_force[0] : $urandom_range(0, 99) < ready_percent;
    if (m_axis_tvalid === 1'b1 && m_axis_tready) take_beat();

    drive_digest();
    drive_result();
    if (fill_left > 0) fill_one();
    else if (generate_on) dispatch();
  endtask

  initial begin : engine
    forever begin
      cycle_work();
      ->tick_event;
    end
  end

  task automatic tick(input int count);
    repeat (count) @(tick_event);
  endtask

  // A closed chunk or an END marker on a random stream, for the back-to-back check.
  task automatic fill_one();
    int s = $urandom_range(0, NUM_STREAMS - 1);
    int tag;
    apps_used   = 0;
    closes_used = 0;
    drop_used   = 1'b0;
    if (open_tag[s] >= 0 || abort_pending[s] || free_pool.size() == 0) return;
    tag = take_tag();
    if ($urandom_range(0, 3) == 0) begin
      append(tag, s, KIND_END, position[s], 8'd0);
      position[s] = instance_start();
    end else begin
      append(tag, s, KIND_CHUNK, position[s], 8'd0);
      close(tag, 17'($urandom_range(2048, 65536)), REASON_MATCH);
      position[s] += 48'(nodes[tag].length);
    end
    fill_left--;
  endtask

  task automatic drain();
    int limit = cycle + 20000;
    draining = 1'b1;
    dispatch_percent = 100;
    digest_percent = 100;
    result_percent = 100;
    ready_percent = 100;
    while (live_count > 0 || sha_dig_valid) begin
      tick(1);
      if (cycle > limit) fail($sformatf("drain stuck with %0d tags held", live_count));
    end
    tick(4);
    if (!rec_idle) fail("rec_idle low after the drain");
    if (free_pool.size() != NUM_TAGS) fail("tags missing after the drain");
    check_events();
    draining = 1'b0;
  endtask

  task automatic check_events();
    if (seen_chunk != expect_chunk || seen_new != expect_new || seen_duplicate != expect_duplicate
        || seen_error != expect_error || seen_abort != expect_abort)
      fail($sformatf(
           "events chunk %0d/%0d new %0d/%0d duplicate %0d/%0d error %0d/%0d abort %0d/%0d",
           seen_chunk,
           expect_chunk,
           seen_new,
           expect_new,
           seen_duplicate,
           expect_duplicate,
           seen_error,
           expect_error,
           seen_abort,
           expect_abort
           ));
    foreach (seen_abort_stream[n])
      if (seen_abort_stream[n] != expect_abort_stream[n])
        fail($sformatf(
             "ABORT events of stream %0d: %0d, expected %0d",
             n,
             seen_abort_stream[n],
             expect_abort_stream[n]
             ));
  endtask

  function automatic void clear_events();
    expect_chunk = 0;
    expect_new = 0;
    expect_duplicate = 0;
    expect_error = 0;
    expect_abort = 0;
    seen_chunk = 0;
    seen_new = 0;
    seen_duplicate = 0;
    seen_error = 0;
    seen_abort = 0;
    foreach (seen_abort_stream[n]) begin
      expect_abort_stream[n] = 0;
      seen_abort_stream[n]   = 0;
    end
  endfunction

  task automatic run_traffic(input int cycles, input int ready, input int dispatch_rate,
                             input int aborts);
    generate_on = 1'b1;
    ready_percent = ready;
    dispatch_percent = dispatch_rate;
    abort_percent = aborts;
    digest_percent = 70;
    result_percent = 70;
    tick(cycles);
  endtask

  // Fills the table with ready records while the sink is stalled, then
  // checks that they leave with no idle cycle between them.
  task automatic test_back_to_back();
    int pending;
    int done_before;
    int first_cycle;
    int gaps;
    generate_on = 1'b0;
    ready_percent = 0;
    digest_percent = 100;
    result_percent = 100;
    // closed chunks and END markers over all streams, one node a cycle
    fill_left = 56;
    while (fill_left > 0) tick(1);
    while (need_digest.size() > 0 || need_result.size() > 0 || sha_dig_valid) tick(1);
    tick(10);
    pending = 56;
    done_before = records_received;
    ready_percent = 100;
    gaps = 0;
    turns = 0;
    foreach (last_turn[t]) last_turn[t] = -1;
    // the two records already in the output and prep were picked during the fill
    fairness_on   = 1'b1;
    fairness_from = records_received + 2;
    while (m_axis_tvalid !== 1'b1) tick(1);
    first_cycle = cycle;
    while (records_received < done_before + pending) begin
      if (m_axis_tvalid !== 1'b1) gaps++;
      tick(1);
    end
    fairness_on = 1'b0;
    $display("back to back: %0d records in %0d cycles, %0d idle cycles", pending,
             cycle - first_cycle, gaps);
    if (gaps != 0) fail($sformatf("%0d idle cycles between ready records", gaps));
    if (cycle - first_cycle != 8 * pending) fail("records did not leave at one beat per cycle");
    generate_on = 1'b1;
  endtask

  // A chunk dropped alone at the head of its list, while the only record in
  // the unit sits on its last beat. The last beat is released a sweep of
  // cycles after the drop, so the skip meets it on one of them.
  task automatic test_lone_drop();
    int chunk_tag;
    generate_on = 1'b0;
    digest_percent = 100;
    result_percent = 100;
    for (int delay = 0; delay < 10; delay++) begin
      ready_force = 0;
      tick(1);
      apps_used   = 0;
      closes_used = 0;
      drop_used   = 1'b0;
      chunk_tag   = take_tag();
      append(chunk_tag, 1, KIND_CHUNK, position[1], 8'd0);
      append(take_tag(), 0, KIND_END, position[0], 8'd0);
      while (m_axis_tvalid !== 1'b1) tick(1);
      ready_force = 1;
      while (beat_index < 7) tick(1);
      ready_force = 0;
      tick(1);
      drop_used = 1'b0;
      drop(chunk_tag);
      tick(delay + 1);
      ready_force = 1;
      tick(1);
      ready_force = 0;
      tick(12);
      apps_used = 0;
      append(take_tag(), 1, KIND_ABORT, position[1], 8'd1);
      ready_force   = -1;
      ready_percent = 100;
      while (live_count > 0) tick(1);
    end
    generate_on = 1'b1;
  endtask

  task automatic test_reset_mid_traffic();
    run_traffic(500, 70, 60, 10);
    rst_n = 1'b0;
    tick(5);
    release_asked = 1'b1;
    while (!rst_n) tick(1);
    run_traffic(500, 70, 60, 10);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bench_reset();
    generate_on   = 1'b0;
    ready_percent = 100;
    tick(4);
    rst_n = 1'b1;
    tick(2);

    run_traffic(9000, 100, 50, 10);
    run_traffic(9000, 60, 70, 10);
    run_traffic(9000, 15, 70, 10);
    run_traffic(6000, 5, 90, 20);
    run_traffic(9000, 90, 90, 5);
    run_traffic(9000, 100, 15, 5);
    drain();
    test_lone_drop();
    drain();
    test_back_to_back();
    drain();
    test_reset_mid_traffic();
    drain();

    if (records_received < 3000 || drops_skipped < 100 || same_cycle_closes < 40 || two_stream_cycles < 60)
      fail($sformatf(
           "too little covered: %0d records, %0d drops, %0d same-cycle closes, %0d two-stream cycles",
           records_received,
           drops_skipped,
           same_cycle_closes,
           two_stream_cycles
           ));
    passed = 1'b1;
    $display(
        "nodes %0d, records %0d, drops skipped %0d, same-cycle closes %0d, two-stream cycles %0d, cycles %0d",
        nodes_appended, records_received, drops_skipped, same_cycle_closes, two_stream_cycles,
        cycle);
    $display("SD_TEST_RESULT: PASS %s", TEST_NAME);
    $finish;
  end

endmodule
