// Unit testbench of the delta match unit

module tb_sd_delta_match;

  `include "sd_delta_params.vh"

  import "DPI-C" function int tbm_make(
    input int kind,
    input int seed,
    input int param
  );
  import "DPI-C" function int tbm_base_len();
  import "DPI-C" function int tbm_target_len();
  import "DPI-C" function int tbm_base_byte(input int i);
  import "DPI-C" function int tbm_target_byte(input int i);
  import "DPI-C" function int tbm_anchors(
    input int which,
    input int mask
  );
  import "DPI-C" function int tbm_anchor_pos(
    input int which,
    input int k
  );
  import "DPI-C" function int tbm_anchor_hash(
    input int which,
    input int k
  );
  import "DPI-C" function int tbm_expect(input int mask);
  import "DPI-C" function int tbm_ins_kind(input int k);
  import "DPI-C" function int tbm_ins_offset(input int k);
  import "DPI-C" function int tbm_ins_length(input int k);

  // pair kinds of the C side
  localparam int PAIR_IDENTICAL = 0;
  localparam int PAIR_IDENTICAL_REPEAT = 1;
  localparam int PAIR_UNRELATED = 2;
  localparam int PAIR_SUBSTITUTE = 3;
  localparam int PAIR_INSERT = 4;
  localparam int PAIR_DELETE = 5;
  localparam int PAIR_MOVED = 6;
  localparam int PAIR_RUN_EDIT = 7;
  localparam int PAIR_LITERAL_RUN = 8;
  localparam int PAIR_LITERAL_ONLY = 9;
  localparam int PAIR_MATCH_AFTER_RUN = 10;
  localparam int PAIR_FALSE_EARLY = 11;
  localparam int PAIR_BASE_END = 12;
  localparam int PAIR_TARGET_END = 13;
  localparam int PAIR_BASE_ZERO = 14;
  localparam int PAIR_CURSOR = 15;
  localparam int PAIR_EDITS = 16;
  localparam int PAIR_LONG = 17;
  localparam int PAIR_SMALL = 18;
  localparam int PAIR_SUBSTITUTE_MIDDLE = 19;

  localparam int MASK = 'h0F;
  localparam int LAT = SD_DELTA_STORE_RD_LAT;
  localparam int WINDOW = SD_DELTA_TWIN_BYTES;
  localparam int QUEUE_ROOM = SD_DELTA_CAND_DEPTH - 2;
  // Both latencies are those of the store and table RTL: a written beat is
  // readable two cycles after it is taken, and its candidate queued after three.
  localparam int WRITE_LAT = 2;
  localparam int LOOKUP_LAT = 3;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic         tbl_cand_valid;
  logic         tbl_cand_ready;
  logic         tbl_cand_end;
  logic [ 16:0] tbl_cand_tpos;
  logic [ 15:0] tbl_cand_bpos;
  logic [127:0] tbl_cand_window;
  logic [  7:0] tbl_cand_tag;
  logic [ 16:0] tbl_front_pos;
  logic         mt_base_rd_valid;
  logic [ 15:0] mt_base_rd_addr;
  logic [ 63:0] st_base_rd_data;
  logic         mt_twin_rd_valid;
  logic [ 16:0] mt_twin_rd_addr;
  logic [ 63:0] st_twin_rd_data;
  logic [ 16:0] st_twin_wpos;
  logic         st_twin_done;
  logic [ 16:0] st_base_len;
  logic [ 16:0] mt_free_pos;
  logic         mt_base_free;
  logic         mt_idle;
  logic         mt_ins_valid;
  logic         mt_ins_ready;
  logic [  1:0] mt_ins_kind;
  logic [ 15:0] mt_ins_offset;
  logic [ 16:0] mt_ins_length;
  logic [ 63:0] mt_ins_data;
  logic [  7:0] mt_ins_tag;

  sd_delta_match dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_cand_valid  (tbl_cand_valid),
      .tbl_cand_ready  (tbl_cand_ready),
      .tbl_cand_end    (tbl_cand_end),
      .tbl_cand_tpos   (tbl_cand_tpos),
      .tbl_cand_bpos   (tbl_cand_bpos),
      .tbl_cand_window (tbl_cand_window),
      .tbl_cand_tag    (tbl_cand_tag),
      .tbl_front_pos   (tbl_front_pos),
      .mt_base_rd_valid(mt_base_rd_valid),
      .mt_base_rd_addr (mt_base_rd_addr),
      .st_base_rd_data (st_base_rd_data),
      .mt_twin_rd_valid(mt_twin_rd_valid),
      .mt_twin_rd_addr (mt_twin_rd_addr),
      .st_twin_rd_data (st_twin_rd_data),
      .st_twin_wpos    (st_twin_wpos),
      .st_twin_done    (st_twin_done),
      .st_base_len     (st_base_len),
      .mt_free_pos     (mt_free_pos),
      .mt_base_free    (mt_base_free),
      .mt_idle         (mt_idle),
      .mt_ins_valid    (mt_ins_valid),
      .mt_ins_ready    (mt_ins_ready),
      .mt_ins_kind     (mt_ins_kind),
      .mt_ins_offset   (mt_ins_offset),
      .mt_ins_length   (mt_ins_length),
      .mt_ins_data     (mt_ins_data),
      .mt_ins_tag      (mt_ins_tag)
  );

  localparam int LITERAL_RUNS[5] = '{4095, 4096, 4097, 4111, 8193};
  localparam int RUN_EDITS[8] = '{1000, 2990, 3000, 3001, 4500, 5999, 6000, 7000};
  localparam int RUN_EDITS_END[6] = '{3000, 4090, 4096, 6000, 8180, 8191};

  // test state
  string test_name;
  int seed;
  int errors = 0;
  int feed_pct;
  int ready_pct;
  int dup_pct = 0;
  longint cycle = 0;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR %0t: %s", $time, reason);
    if (errors >= 10) begin
      $display("SD_TEST_RESULT: FAIL %s %s", test_name, reason);
      $finish;
    end
  endtask

  // the pair of the running job
  logic [7:0] base_mem[0:65535];
  logic [7:0] target_mem[0:65535];
  int base_len;
  int target_len;
  int job_tag;

  // One candidate or end entry per target beat at most, because anchors are
  // 8 positions apart and beats start at multiples of 8.
  typedef struct {
    bit valid;
    bit is_end;
    int tpos;
    int bpos;
    logic [127:0] window;
  } entry_t;

  entry_t beat_cand[];

  // expected transfers
  typedef struct {
    logic [1:0]  kind;
    logic [15:0] offset;
    logic [16:0] length;
    logic [63:0] data;
  } ins_t;

  ins_t expected[$];
  int expect_index;
  bit end_seen;

  // table emulation: 4,096 entries, index h[19:8], check h[27:20]
  bit tbl_used[0:4095];
  logic [7:0] tbl_check[0:4095];
  int tbl_bpos[0:4095];

  task automatic build_job(input int kind, input int job_seed, input int param,
                           output int ins_total);
    int rc;
    int nb;
    int nt;
    int beats;
    int count;
    rc = tbm_make(kind, job_seed, param);
    if (rc != 0) begin
      fail($sformatf("pair kind %0d seed %0d not built (%0d)", kind, job_seed, rc));
    end
    base_len   = tbm_base_len();
    target_len = tbm_target_len();
    for (int i = 0; i < base_len; i++) base_mem[i] = 8'(tbm_base_byte(i));
    for (int i = 0; i < target_len; i++) target_mem[i] = 8'(tbm_target_byte(i));

    foreach (tbl_used[i]) tbl_used[i] = 1'b0;
    nb = tbm_anchors(0, MASK);
    for (int k = 0; k < nb; k++) begin
      logic [31:0] h;
      h = 32'(tbm_anchor_hash(0, k));
      tbl_used[h[19:8]] = 1'b1;
      tbl_check[h[19:8]] = h[27:20];
      tbl_bpos[h[19:8]] = tbm_anchor_pos(0, k);
    end

    beats = target_len == 0 ? 1 : (target_len + 7) / 8;
    beat_cand = new[beats];
    foreach (beat_cand[b]) beat_cand[b].valid = 1'b0;
    nt = tbm_anchors(1, MASK);
    for (int k = 0; k < nt; k++) begin
      logic [31:0] h;
      int p;
      h = 32'(tbm_anchor_hash(1, k));
      p = tbm_anchor_pos(1, k);
      if (beat_cand[p/8].valid) fail("two anchors in one beat");
      if (tbl_used[h[19:8]] && tbl_check[h[19:8]] == h[27:20]) begin
        beat_cand[p/8].valid  = 1'b1;
        beat_cand[p/8].is_end = 1'b0;
        beat_cand[p/8].tpos   = p;
        beat_cand[p/8].bpos   = tbl_bpos[h[19:8]];
        for (int j = 0; j < 16; j++) beat_cand[p/8].window[8*j+:8] = target_mem[p-15+j];
      end
    end

    // expected stream from the model's instruction list
    expected.delete();
    count = tbm_expect(MASK);
    ins_total = count;
    for (int k = 0; k < count; k++) begin
      ins_t x;
      int   len;
      int   at;
      len = tbm_ins_length(k);
      at = tbm_ins_offset(k);
      x.data = '0;
      x.offset = '0;
      x.length = 17'(len);
      if (tbm_ins_kind(k) == 0) begin
        x.kind   = SD_DELTA_INS_COPY;
        x.offset = 16'(at);
        expected.push_back(x);
      end else begin
        x.kind = SD_DELTA_INS_INSERT;
        expected.push_back(x);
        for (int j = 0; j < len; j += 8) begin
          ins_t lit;
          lit.kind   = SD_DELTA_INS_LITERAL;
          lit.offset = '0;
          lit.length = 17'((len - j) < 8 ? len - j : 8);
          lit.data   = '0;
          for (int l = 0; l < 8 && j + l < len; l++) lit.data[8*l+:8] = target_mem[at+j+l];
          expected.push_back(lit);
        end
      end
    end
    begin
      ins_t e;
      e.kind   = SD_DELTA_INS_END;
      e.offset = '0;
      e.length = '0;
      e.data   = '0;
      expected.push_back(e);
    end
    expect_index = 0;
    end_seen = 1'b0;
  endtask

  // behavioural store: base buffer and target window
  logic [63:0] base_pipe[0:LAT-2];
  logic [63:0] twin_pipe[0:LAT-2];

  function automatic logic [63:0] base_read(input int addr);
    logic [63:0] d;
    for (int l = 0; l < 8; l++) begin
      d[8*l+:8] = addr + l < base_len ? base_mem[addr+l] : 8'($urandom);
    end
    return d;
  endfunction

  function automatic logic [63:0] twin_read(input int addr, input int free, input int wpos);
    logic [63:0] d;
    for (int l = 0; l < 8; l++) begin
      d[8*l+:8] = addr + l >= free && addr + l < wpos ? target_mem[addr+l] : 8'($urandom);
    end
    return d;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (mt_base_rd_valid) begin
        if (32'(mt_base_rd_addr) >= 32'(st_base_len)) begin
          fail($sformatf("base read at %0d, base length %0d", mt_base_rd_addr, st_base_len));
        end
        if (mt_base_free) fail($sformatf("base read at %0d with mt_base_free", mt_base_rd_addr));
      end
      if (mt_twin_rd_valid) begin
        if (mt_twin_rd_addr < mt_free_pos || mt_twin_rd_addr >= st_twin_wpos) begin
          fail($sformatf(
               "target read at %0d outside %0d to %0d", mt_twin_rd_addr, mt_free_pos, st_twin_wpos
               ));
        end
      end
    end
    base_pipe[0] <= base_read(int'(mt_base_rd_addr));
    twin_pipe[0] <= twin_read(int'(mt_twin_rd_addr), int'(mt_free_pos), int'(st_twin_wpos));
    for (int s = 1; s <= LAT - 2; s++) begin
      base_pipe[s] <= base_pipe[s-1];
      twin_pipe[s] <= twin_pipe[s-1];
    end
    st_base_rd_data <= base_pipe[LAT-2];
    st_twin_rd_data <= twin_pipe[LAT-2];
  end

  // feeder: target beats into the window and candidates into the queue
  bit feed_go = 1'b0;
  bit feeding = 1'b0;
  int next_beat;
  int beats_total;
  longint job_first_cycle;
  longint job_cycles;
  int wpos;
  bit done;
  int front;
  entry_t cand_queue[$];
  // beats taken, by cycle of taking
  typedef struct {
    longint taken;
    int beat;
  } flight_t;
  flight_t flight[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tbl_cand_valid <= 1'b0;
      st_twin_wpos   <= '0;
      st_twin_done   <= 1'b0;
      tbl_front_pos  <= '0;
      mt_ins_ready   <= 1'b0;
      wpos = 0;
      done = 1'b0;
      front = 0;
      feeding = 1'b0;
      cand_queue.delete();
      flight.delete();
    end else begin
      // candidate taken
      if (tbl_cand_valid && tbl_cand_ready) begin
        void'(cand_queue.pop_front());
      end

      // writes and lookups land
      while (flight.size() > 0 && cycle - flight[0].taken >= LOOKUP_LAT) begin
        int b;
        b = flight[0].beat;
        if (beat_cand[b].valid) cand_queue.push_back(beat_cand[b]);
        // A repeated candidate changes no instruction, because the first one
        // leaves the cursor past its window or is dropped for the same reason.
        if (beat_cand[b].valid && $urandom_range(99) < dup_pct) cand_queue.push_back(beat_cand[b]);
        front = b * 8 + 8 > target_len ? target_len : b * 8 + 8;
        if (b == beats_total - 1) begin
          entry_t e;
          e.valid  = 1'b1;
          e.is_end = 1'b1;
          e.tpos   = target_len;
          e.bpos   = 0;
          e.window = '0;
          cand_queue.push_back(e);
        end
        void'(flight.pop_front());
      end
      foreach (flight[f]) begin
        if (cycle - flight[f].taken == WRITE_LAT) begin
          int b;
          b = flight[f].beat;
          wpos = b * 8 + 8 > target_len ? target_len : b * 8 + 8;
          done = b == beats_total - 1;
        end
      end

      // next beat, held as the store and the table hold it
      if (feed_go && !feeding) begin
        feeding   = 1'b1;
        next_beat = 0;
      end
      if (feeding && next_beat < beats_total && $urandom_range(99) < feed_pct) begin
        int claims;
        bit hold;
        claims = 0;
        foreach (flight[f]) begin
          claims += (dup_pct > 0 ? 2 : 1) * int'(beat_cand[flight[f].beat].valid) +
              int'(flight[f].beat == beats_total - 1);
        end
        hold = cand_queue.size() + claims > QUEUE_ROOM;
        if (next_beat == 0 && !mt_idle) hold = 1'b1;
        if (next_beat * 8 + 8 > int'(mt_free_pos) + WINDOW) hold = 1'b1;
        if (!hold) begin
          flight_t t;
          t.taken = cycle;
          t.beat  = next_beat;
          flight.push_back(t);
          if (next_beat == 0) begin
            wpos = 0;
            done = 1'b0;
            front = 0;
            job_first_cycle = cycle;
          end
          next_beat++;
          if (next_beat == beats_total) feeding = 1'b0;
        end
      end

      tbl_cand_valid <= cand_queue.size() > 0;
      if (cand_queue.size() > 0) begin
        tbl_cand_end <= cand_queue[0].is_end;
        tbl_cand_tpos <= 17'(cand_queue[0].tpos);
        tbl_cand_bpos <= 16'(cand_queue[0].bpos);
        tbl_cand_window <= cand_queue[0].window;
      end else begin
        tbl_cand_end <= 1'bx;
        tbl_cand_tpos <= 'x;
        tbl_cand_bpos <= 'x;
        tbl_cand_window <= 'x;
      end
      tbl_cand_tag  <= 8'(job_tag);
      st_twin_wpos  <= 17'(wpos);
      st_twin_done  <= done;
      tbl_front_pos <= 17'(front);
      mt_ins_ready  <= $urandom_range(99) < ready_pct;
    end
  end

  // instruction checker
  always @(posedge clk) begin
    if (rst_n && mt_ins_valid && mt_ins_ready) begin
      if (expect_index >= expected.size()) begin
        fail($sformatf("instruction kind %0d after the END", mt_ins_kind));
      end else begin
        ins_t x;
        bit   bad;
        x   = expected[expect_index];
        bad = mt_ins_kind != x.kind || mt_ins_tag != 8'(job_tag);
        if (x.kind != SD_DELTA_INS_END && mt_ins_length != x.length) bad = 1'b1;
        if (x.kind == SD_DELTA_INS_COPY && mt_ins_offset != x.offset) bad = 1'b1;
        if (x.kind == SD_DELTA_INS_LITERAL && mt_ins_data != x.data) bad = 1'b1;
        if (bad) begin
          fail($sformatf(
               "transfer %0d: kind %0d offset %0d length %0d data %h tag %0d, expected kind %0d offset %0d length %0d data %h tag %0d",
               expect_index,
               mt_ins_kind,
               mt_ins_offset,
               mt_ins_length,
               mt_ins_data,
               mt_ins_tag,
               x.kind,
               x.offset,
               x.length,
               x.data,
               job_tag
               ));
        end
        if (x.kind == SD_DELTA_INS_END) begin
          end_seen   = 1'b1;
          job_cycles = cycle - job_first_cycle;
        end
        expect_index++;
      end
    end
  end

  // Decisions seen inside the unit, so a test can show that it reached the
  // case it was written for.
  int seen_resume = 0;
  int seen_false = 0;
  int seen_to_cursor = 0;
  int seen_to_base_zero = 0;
  int seen_flush_front = 0;
  int seen_flush_cand = 0;
  int seen_flush_end = 0;
  int seen_retire = 0;
  int seen_behind = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.act_valid && dut.act_code == 3'd6) seen_resume++;
      if (dut.phase_q == 2'd1 && dut.cmd_kill) seen_false++;
      if (dut.phase_q == 2'd1 && dut.phase_d == 2'd3) seen_to_cursor++;
      if (dut.phase_q == 2'd1 && dut.cmd_literal && !dut.back_event && dut.read_head_term) begin
        seen_to_base_zero++;
      end
      if (dut.phase_q == 2'd0 && dut.cmd_literal && dut.run_d == 2'd0) begin
        if (!dut.cand_valid_q) seen_flush_front++;
        else if (dut.cand_end_q) seen_flush_end++;
        else seen_flush_cand++;
      end
      if (dut.phase_q == 2'd3 && dut.cand_pop) seen_retire++;
      if (dut.phase_q == 2'd0 && dut.cand_pop && dut.cand_behind) seen_behind++;
    end
  end

  task automatic expect_seen(input string what, input int count);
    $display("%s: %0d", what, count);
    if (count == 0) fail($sformatf("the test never reached: %s", what));
  endtask

  // jobs
  int jobs_run = 0;
  longint total_cycles = 0;
  longint total_bytes = 0;
  longint total_copies = 0;

  task automatic run_job(input int kind, input int param, output int ins_total);
    longint limit;
    // the previous job has sent its END, so the base can change
    while (!mt_base_free) @(posedge clk);
    @(negedge clk);
    job_tag = (jobs_run * 37 + 5) % 256;
    build_job(kind, seed * 1000 + jobs_run, param, ins_total);
    beats_total = target_len == 0 ? 1 : (target_len + 7) / 8;
    st_base_len = 17'(base_len);
    feed_go = 1'b1;
    @(negedge clk);
    feed_go = 1'b0;
    limit = cycle + 200000 + 64 * longint'(target_len) * 100 / (feed_pct < 1 ? 1 : feed_pct) *
        100 / (ready_pct < 1 ? 1 : ready_pct);
    while (!end_seen) begin
      @(negedge clk);
      if (cycle > limit) begin
        $display(
            "SD_TEST_RESULT: FAIL %s hang in job %0d (kind %0d, param %0d) at transfer %0d of %0d",
            test_name, jobs_run, kind, param, expect_index, expected.size());
        $finish;
      end
    end
    total_cycles += job_cycles;
    total_bytes += target_len;
    foreach (expected[k]) if (expected[k].kind == SD_DELTA_INS_COPY) total_copies++;
    $display(
        "job %0d kind %0d param %0d: base %0d target %0d instructions %0d transfers %0d cycles %0d",
        jobs_run, kind, param, base_len, target_len, ins_total, expect_index, job_cycles);
    jobs_run++;
  endtask

  // a job cut by a reset after the given cycles, then the next jobs start clean
  task automatic run_job_reset(input int kind, input int param, input int cut);
    int ins_total;
    while (!mt_base_free) @(posedge clk);
    @(negedge clk);
    job_tag = (jobs_run * 37 + 5) % 256;
    build_job(kind, seed * 1000 + jobs_run, param, ins_total);
    beats_total = target_len == 0 ? 1 : (target_len + 7) / 8;
    st_base_len = 17'(base_len);
    feed_go = 1'b1;
    @(negedge clk);
    feed_go = 1'b0;
    // scaled to the feed rate, so the cut falls at the same byte position
    repeat (cut * 100 / feed_pct) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    rst_n = 1'b1;
    $display("job %0d kind %0d param %0d: reset after %0d cycles at transfer %0d", jobs_run, kind,
             param, cut, expect_index);
    jobs_run++;
  endtask

  task automatic run_jobs(input int kind, input int param, input int count);
    int ins_total;
    for (int j = 0; j < count; j++) run_job(kind, param, ins_total);
  endtask

  initial begin
    int ins_total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "match_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("feed=%d", feed_pct)) feed_pct = 80;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 80;
    void'($urandom(seed));
    st_base_len = '0;
    job_tag = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "match_basic": begin
        run_jobs(PAIR_IDENTICAL, 8192, 2);
        run_jobs(PAIR_IDENTICAL_REPEAT, 8192, 2);
        run_jobs(PAIR_UNRELATED, 65536, 2);
        run_jobs(PAIR_SUBSTITUTE, 1, 3);
        run_jobs(PAIR_SUBSTITUTE, 8, 2);
        run_jobs(PAIR_INSERT, 8, 2);
        run_jobs(PAIR_DELETE, 8, 2);
        run_jobs(PAIR_MOVED, 8, 2);
        run_jobs(PAIR_SMALL, 64, 20);
      end
      "match_runs": begin
        // one byte changed before, inside and after a run of one value in
        // the middle of the base, then with the run at the base end
        foreach (RUN_EDITS[i]) run_job(PAIR_RUN_EDIT, RUN_EDITS[i], ins_total);
        foreach (RUN_EDITS_END[i]) run_job(PAIR_RUN_EDIT, 8192 + RUN_EDITS_END[i], ins_total);
      end
      "match_literals": begin
        foreach (LITERAL_RUNS[i]) begin
          run_job(PAIR_LITERAL_ONLY, LITERAL_RUNS[i], ins_total);
          run_job(PAIR_LITERAL_RUN, LITERAL_RUNS[i], ins_total);
        end
        run_job(PAIR_MATCH_AFTER_RUN, 5990, ins_total);
        run_job(PAIR_MATCH_AFTER_RUN, 4100, ins_total);
        run_jobs(PAIR_FALSE_EARLY, 0, 3);
      end
      "match_ends": begin
        run_jobs(PAIR_BASE_END, 100, 3);
        run_jobs(PAIR_TARGET_END, 1000, 3);
        run_job(PAIR_TARGET_END, 4000, ins_total);
        run_jobs(PAIR_BASE_ZERO, 37, 2);
        run_jobs(PAIR_BASE_ZERO, 300, 2);
        run_jobs(PAIR_CURSOR, 5, 2);
        run_jobs(PAIR_CURSOR, 40, 2);
      end
      "match_subst1": begin
        // one substituted byte in an 8 KiB target is COPY, INSERT, COPY
        for (int j = 0; j < 8; j++) begin
          run_job(PAIR_SUBSTITUTE_MIDDLE, 8192, ins_total);
          if (ins_total != 3) fail($sformatf("one substitution gave %0d instructions", ins_total));
        end
      end
      "match_long": begin
        run_jobs(PAIR_LONG, 16, 2);
        run_job(PAIR_IDENTICAL, 65536, ins_total);
      end
      "match_reset": begin
        // resets in the literals, the compares and the instruction queue
        run_job_reset(PAIR_EDITS, 8, 600);
        run_job(PAIR_EDITS, 8, ins_total);
        run_job_reset(PAIR_LITERAL_ONLY, 8193, 640);
        run_job(PAIR_LITERAL_ONLY, 4097, ins_total);
        run_job_reset(PAIR_SUBSTITUTE, 1, 5);
        run_job(PAIR_SUBSTITUTE, 8, ins_total);
        for (int j = 0; j < 8; j++) begin
          run_job_reset(PAIR_SMALL, 64, 1 + $urandom_range(30));
          run_job(PAIR_SMALL, 64, ins_total);
        end
      end
      "match_duplicates": begin
        // every other candidate queued twice
        dup_pct = 50;
        run_jobs(PAIR_EDITS, 8, 6);
        run_jobs(PAIR_MOVED, 8, 2);
        run_jobs(PAIR_RUN_EDIT, 4500, 1);
        run_jobs(PAIR_FALSE_EARLY, 0, 2);
        run_jobs(PAIR_SMALL, 64, 20);
        expect_seen("candidates dropped behind the cursor", seen_behind);
      end
      "match_rate": begin
        // 8 KiB base, 8 edits, input and emit never stall
        run_jobs(PAIR_EDITS, 8, 16);
      end
      default: begin
        $display("SD_TEST_RESULT: FAIL %s unknown test", test_name);
        $finish;
      end
    endcase

    case (test_name)
      "match_basic": begin
        expect_seen("same-diagonal resumes", seen_resume);
        expect_seen("retired candidates", seen_retire);
      end
      "match_runs", "match_subst1": expect_seen("same-diagonal resumes", seen_resume);
      "match_literals": begin
        expect_seen("false candidates", seen_false);
        expect_seen("flushes on the front position", seen_flush_front);
        // The front position passes first unless the unit is still busy
        // with earlier literals when a later candidate arrives, which a slow
        // emit side makes certain.
        if (ready_pct <= 50) expect_seen("flushes on a candidate", seen_flush_cand);
        else $display("flushes on a candidate: %0d", seen_flush_cand);
        expect_seen("flushes at the target end", seen_flush_end);
      end
      "match_ends": begin
        expect_seen("backward compares to the cursor", seen_to_cursor);
        expect_seen("backward compares to base position 0", seen_to_base_zero);
      end
      default: ;
    endcase
    $display("%s: %0d jobs, %0d target bytes in %0d cycles from first beat to END", test_name,
             jobs_run, total_bytes, total_cycles);
    if (test_name == "match_rate") begin
      // The block reaches 7.0 input bytes per cycle only if the match unit
      // adds at most about 290 cycles to the 1,024 of an 8 KiB target.
      real per_job;
      per_job = real'(total_cycles) / jobs_run;
      $display("match_rate: %0.1f cycles per job, %0.2f target bytes per cycle", per_job,
               real'(total_bytes) / real'(total_cycles));
      $display("match_rate: %0.1f cycles per COPY beyond 8 bytes per cycle",
               (real'(total_cycles) - real'(total_bytes) / 8.0) / real'(total_copies));
      if (per_job > 1024.0 + 290.0) fail($sformatf("%0.1f cycles per 8 KiB job", per_job));

      // 1% single-byte substitutions, reported only
      total_cycles = 0;
      total_bytes  = 0;
      run_jobs(PAIR_SUBSTITUTE, 82, 8);
      $display("match_rate: 1%% substitutions, %0.1f cycles per job", real'(total_cycles) / 8.0);
    end
    if (errors == 0) $display("SD_TEST_RESULT: PASS %s", test_name);
    else $display("SD_TEST_RESULT: FAIL %s %0d errors", test_name, errors);
    $finish;
  end


endmodule
