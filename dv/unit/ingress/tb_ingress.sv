// Unit testbench of the front end (sd_ingress, sd_issue, sd_context)
module tb_ingress;

  localparam int STREAMS = 16;
  localparam int LOOP_STAGES = 8;
  localparam int HISTORY_BEATS = 8;
  localparam int QUEUE_DEPTH = 8;

`ifdef SD_BUILD_RABIN
  localparam bit RABIN = 1'b1;
  localparam string BUILD = "rabin";
`else
  localparam bit RABIN = 1'b0;
  localparam string BUILD = "gear";
`endif

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic [3:0]  tid;
    logic        last;
  } axis_beat_t;

  typedef struct packed {
    logic [63:0] data;
    logic [3:0]  nbytes;
    logic        is_final;
  } packed_beat_t;

  typedef struct packed {
    logic        valid;
    logic [3:0]  stream;
    logic        is_final;
    logic [63:0] hash;
    logic [16:0] count;
    logic [47:0] offset;
  } loop_slot_t;

  typedef struct packed {
    logic is_final;
    logic empty;
  } reservation_t;

  // clock and DUT nets
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic        rst_n = 1'b1;
  logic [63:0] s_axis_tdata = '0;
  logic [ 7:0] s_axis_tkeep = '0;
  logic [ 3:0] s_axis_tid = '0;
  logic        s_axis_tlast = 1'b0;
  logic        s_axis_tvalid = 1'b0;
  wire         s_axis_tready;
  logic        reg_enable = 1'b0;
  logic        reg_abort_valid = 1'b0;
  logic [15:0] reg_abort_mask = '0;
  logic        reg_release_valid = 1'b0;
  logic [15:0] reg_release_mask = '0;
  logic        lp_out_valid = 1'b0;
  logic [ 3:0] lp_out_stream = '0;
  logic        lp_out_final = 1'b0;
  logic [63:0] lp_out_hash = '0;
  logic [16:0] lp_out_count = '0;
  logic [47:0] lp_out_offset = '0;
  logic [15:0] stg_room = '0;
  logic        dsp_tag_room = 1'b0;
  logic [15:0] dsp_hold = '0;

  wire  [15:0] ing_queue_ready;
  wire  [15:0] ing_head_final;
  wire  [63:0] ing_head_nbytes;
  wire  [63:0] ing_queue_rdata;
  wire         ing_idle;
  wire  [15:0] ing_open;
  wire  [15:0] ing_drop;
  wire  [79:0] ing_inst_pending;
  wire  [ 3:0] ing_cnt_bytes;
  wire         iss_rsv_valid;
  wire  [ 3:0] iss_rsv_stream;
  wire         iss_rsv_final;
  wire         iss_rsv_empty;
  wire         iss_la_valid;
  wire  [63:0] iss_la_data;
  wire  [ 3:0] iss_stream_f3;
  wire         iss_final_f3;
  wire         iss_valid_f4;
  wire  [ 3:0] iss_stream_f4;
  wire         iss_valid;
  wire  [ 3:0] iss_stream;
  wire  [63:0] iss_data;
  wire  [ 3:0] iss_nbytes;
  wire         iss_final;
  wire  [63:0] iss_hash;
  wire  [16:0] iss_count;
  wire  [47:0] iss_offset;
  wire  [63:0] iss_outgoing;
  wire         front_idle;

  sd_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tid       (s_axis_tid),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .reg_enable       (reg_enable),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .reg_release_valid(reg_release_valid),
      .reg_release_mask (reg_release_mask),
      .lp_out_valid     (lp_out_valid),
      .lp_out_stream    (lp_out_stream),
      .lp_out_final     (lp_out_final),
      .iss_rsv_valid    (iss_rsv_valid),
      .iss_rsv_stream   (iss_rsv_stream),
      .ing_queue_ready  (ing_queue_ready),
      .ing_head_final   (ing_head_final),
      .ing_head_nbytes  (ing_head_nbytes),
      .ing_queue_rdata  (ing_queue_rdata),
      .ing_idle         (ing_idle),
      .ing_open         (ing_open),
      .ing_drop         (ing_drop),
      .ing_inst_pending (ing_inst_pending),
      .ing_cnt_bytes    (ing_cnt_bytes)
  );

  sd_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_abort_valid(reg_abort_valid),
      .reg_abort_mask (reg_abort_mask),
      .ing_queue_ready(ing_queue_ready),
      .ing_head_final (ing_head_final),
      .ing_head_nbytes(ing_head_nbytes),
      .ing_queue_rdata(ing_queue_rdata),
      .ing_idle       (ing_idle),
      .stg_room       (stg_room),
      .dsp_tag_room   (dsp_tag_room),
      .dsp_hold       (dsp_hold),
      .iss_rsv_valid  (iss_rsv_valid),
      .iss_rsv_stream (iss_rsv_stream),
      .iss_rsv_final  (iss_rsv_final),
      .iss_rsv_empty  (iss_rsv_empty),
      .iss_la_valid   (iss_la_valid),
      .iss_la_data    (iss_la_data),
      .iss_stream_f3  (iss_stream_f3),
      .iss_final_f3   (iss_final_f3),
      .iss_valid_f4   (iss_valid_f4),
      .iss_stream_f4  (iss_stream_f4),
      .iss_valid      (iss_valid),
      .iss_stream     (iss_stream),
      .iss_data       (iss_data),
      .iss_nbytes     (iss_nbytes),
      .iss_final      (iss_final),
      .front_idle     (front_idle)
  );

  sd_context u_context (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_abort_valid(reg_abort_valid),
      .reg_abort_mask (reg_abort_mask),
      .lp_out_valid   (lp_out_valid),
      .lp_out_stream  (lp_out_stream),
      .lp_out_hash    (lp_out_hash),
      .lp_out_count   (lp_out_count),
      .lp_out_offset  (lp_out_offset),
      .iss_la_valid   (iss_la_valid),
      .iss_stream_f3  (iss_stream_f3),
      .iss_final_f3   (iss_final_f3),
      .iss_valid_f4   (iss_valid_f4),
      .iss_stream_f4  (iss_stream_f4),
      .iss_valid      (iss_valid),
      .iss_stream     (iss_stream),
      .iss_data       (iss_data),
      .iss_hash       (iss_hash),
      .iss_count      (iss_count),
      .iss_offset     (iss_offset),
      .iss_outgoing   (iss_outgoing)
  );

  // test knobs, set by the test program
  string               test_name;
  longint              max_cycles = 400000;
  int                  room_pct = 100;
  int                  tag_pct = 100;
  int                  hold_pct = 0;
  logic         [15:0] room_off = '0;
  logic         [15:0] hold_on = '0;
  int                  gap_pct = 0;
  bit                  present_in_reset = 1'b0;

  // source queue, filled by the test program
  axis_beat_t          source_q                [          $];

  // reference state
  longint              cycle = 0;
  byte unsigned        residue                 [    STREAMS] [$];
  packed_beat_t        expected_q              [    STREAMS] [$];
  reservation_t        reservation_q           [    STREAMS] [$];
  logic         [63:0] history_q               [    STREAMS] [$];
  bit                  in_instance             [    STREAMS];
  int                  pending                 [    STREAMS];
  bit                  drop                    [    STREAMS];
  logic         [63:0] ctx_hash                [    STREAMS];
  logic         [16:0] ctx_count               [    STREAMS];
  logic         [47:0] ctx_offset              [    STREAMS];
  longint              last_issue              [    STREAMS];
  loop_slot_t          pipe                    [LOOP_STAGES];
  int                  bytes_last_cycle = 0;
  logic         [15:0] room_seen = '0;
  logic                tag_seen = 1'b0;
  logic         [15:0] hold_seen = '0;

  // results
  longint              beats_accepted = 0;
  longint              beats_discarded = 0;
  longint              beats_issued = 0;
  longint              bytes_accepted = 0;
  longint              bytes_counted = 0;
  longint              bypass_hits = 0;
  longint              forward_hits = 0;
  longint              port_blocked = 0;
  longint              outgoing_checked = 0;
  int                  cover_abort_queued = 0;
  int                  cover_abort_merge = 0;
  int                  cover_abort_front = 0;
  int                  cover_abort_loop = 0;
  int                  cover_abort_port = 0;

  function automatic string full_name();
    return $sformatf("ingress_%s_%s", test_name, BUILD);
  endfunction

  function automatic void fail(string reason);
    $display("SD_TEST_RESULT: FAIL %s %s (cycle %0d)", full_name(), reason, cycle);
    $fatal(1, "%s", reason);
  endfunction

  function automatic logic [63:0] mix(logic [63:0] hash, logic [63:0] data, logic [3:0] nbytes);
    return {hash[56:0], hash[63:57]} ^ data ^ (64'(nbytes) * 64'h9E37_79B9_7F4A_7C15);
  endfunction

  function automatic int popcount8(logic [7:0] keep);
    int n = 0;
    for (int i = 0; i < 8; i++) n += int'(keep[i]);
    return n;
  endfunction

  function automatic logic [63:0] byte_mask(logic [3:0] nbytes);
    logic [63:0] mask = '0;
    for (int i = 0; i < 8; i++) if (i < int'(nbytes)) mask[8*i+:8] = 8'hFF;
    return mask;
  endfunction

  function automatic void clear_stream(int s);
    residue[s].delete();
    expected_q[s].delete();
    reservation_q[s].delete();
    history_q[s].delete();
    in_instance[s] = 1'b0;
    pending[s] = 0;
    ctx_hash[s] = '0;
    ctx_count[s] = '0;
    ctx_offset[s] = '0;
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < STREAMS; s++) begin
      clear_stream(s);
      drop[s] = 1'b0;
      last_issue[s] = -100;
    end
    for (int k = 0; k < LOOP_STAGES; k++) pipe[k] = '0;
    bytes_last_cycle = 0;
  endfunction

  // Packing of one accepted beat, written from the rules rather than the RTL
  function automatic void accept_beat(axis_beat_t beat);
    int s = int'(beat.tid);
    byte unsigned bytes[$];
    packed_beat_t out;
    bit final_done = 1'b0;
    beats_accepted++;
    bytes = residue[s];
    for (int i = 0; i < 8; i++) if (beat.keep[i]) bytes.push_back(beat.data[8*i+:8]);
    bytes_accepted += popcount8(beat.keep);
    if (!in_instance[s]) pending[s]++;
    in_instance[s] = !beat.last;
    if (bytes.size() >= 8) begin
      out.data = '0;
      for (int i = 0; i < 8; i++) out.data[8*i+:8] = bytes.pop_front();
      out.nbytes   = 4'd8;
      out.is_final = beat.last && bytes.size() == 0;
      final_done   = out.is_final;
      expected_q[s].push_back(out);
    end
    if (beat.last && !final_done) begin
      out.data   = '0;
      out.nbytes = 4'(bytes.size());
      for (int i = 0; i < 8; i++) if (bytes.size() > 0) out.data[8*i+:8] = bytes.pop_front();
      out.is_final = 1'b1;
      expected_q[s].push_back(out);
    end
    residue[s] = bytes;
  endfunction

  function automatic bit model_empty();
    for (int s = 0; s < STREAMS; s++) begin
      if (expected_q[s].size() != 0 || residue[s].size() != 0 || pending[s] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_status();
    for (int s = 0; s < STREAMS; s++) begin
      if (int'(ing_inst_pending[5*s+:5]) != pending[s])
        fail($sformatf(
             "stream %0d pending instances %0d, expected %0d",
             s,
             ing_inst_pending[5*s+:5],
             pending[s]
             ));
      if (ing_open[s] != (pending[s] != 0))
        fail($sformatf("stream %0d open flag %0b", s, ing_open[s]));
      if (ing_drop[s] != drop[s]) fail($sformatf("stream %0d drop flag %0b", s, ing_drop[s]));
    end
    if (int'(ing_cnt_bytes) != bytes_last_cycle)
      fail($sformatf("byte count %0d, expected %0d", ing_cnt_bytes, bytes_last_cycle));
    bytes_counted += longint'(ing_cnt_bytes);
    if (front_idle && !model_empty()) fail("front_idle with work outstanding");
    if (!reg_enable && s_axis_tready) fail("tready high while ENABLE is clear");
  endfunction

  function automatic void check_stage0(logic [15:0] abort_now);
    int s = int'(iss_stream);
    packed_beat_t want;
    reservation_t rsv;
    logic [63:0] hash;
    logic [16:0] count;
    logic [47:0] offset;
    logic [63:0] outgoing;
    loop_slot_t slot;
    if (!iss_valid || abort_now[s]) return;
    beats_issued++;

    // spacing and order
    if (cycle - last_issue[s] < LOOP_STAGES)
      fail($sformatf(
           "stream %0d issued %0d cycles after its previous beat", s, cycle - last_issue[s]));
    last_issue[s] = cycle;
    if (expected_q[s].size() == 0) fail($sformatf("unexpected beat on stream %0d", s));
    want = expected_q[s].pop_front();
    if (iss_nbytes != want.nbytes || iss_final != want.is_final)
      fail($sformatf(
           "stream %0d beat nbytes %0d final %0b, expected %0d %0b",
           s,
           iss_nbytes,
           iss_final,
           want.nbytes,
           want.is_final
           ));
    if (((iss_data ^ want.data) & byte_mask(want.nbytes)) != '0)
      fail($sformatf("stream %0d beat data %016h, expected %016h", s, iss_data, want.data));

    // reservation made at the pick
    if (reservation_q[s].size() == 0) fail($sformatf("stream %0d beat without reservation", s));
    rsv = reservation_q[s].pop_front();
    if (rsv.is_final != want.is_final || rsv.empty != (want.is_final && want.nbytes == 0))
      fail($sformatf("stream %0d reservation final %0b empty %0b", s, rsv.is_final, rsv.empty));

    // state, with the loop bypass when the previous beat leaves now
    if (lp_out_valid && lp_out_stream == iss_stream) begin
      hash   = lp_out_hash;
      count  = lp_out_count;
      offset = lp_out_offset;
      bypass_hits++;
    end else begin
      hash   = iss_hash;
      count  = iss_count;
      offset = iss_offset;
    end
    if (hash != ctx_hash[s] || count != ctx_count[s] || offset != ctx_offset[s])
      fail($sformatf(
           "stream %0d state %016h/%0d/%0d, expected %016h/%0d/%0d",
           s,
           hash,
           count,
           offset,
           ctx_hash[s],
           ctx_count[s],
           ctx_offset[s]
           ));

    // outgoing bytes
    outgoing = (RABIN && history_q[s].size() == HISTORY_BEATS) ? history_q[s][0] : 64'h0;
    if (iss_outgoing != outgoing)
      fail($sformatf("stream %0d outgoing %016h, expected %016h", s, iss_outgoing, outgoing));
    if (outgoing != 64'h0) outgoing_checked++;
    if (want.is_final) begin
      history_q[s].delete();
    end else begin
      history_q[s].push_back(want.data);
      if (history_q[s].size() > HISTORY_BEATS) void'(history_q[s].pop_front());
    end

    // loop stand-in
    slot.valid = 1'b1;
    slot.stream = iss_stream;
    slot.is_final = iss_final;
    slot.hash = iss_final ? '0 : mix(hash, iss_data & byte_mask(iss_nbytes), iss_nbytes);
    slot.count = iss_final ? '0 : count + 17'(iss_nbytes);
    slot.offset = iss_final ? '0 : offset + 48'(iss_nbytes);
    pipe[0] = slot;
  endfunction

  function automatic void note_abort_cover(logic [15:0] abort_now);
    for (int s = 0; s < STREAMS; s++) begin
      if (!abort_now[s]) continue;
      if (u_ingress.occupancy_q[s] != 0) cover_abort_queued++;
      if (u_ingress.mrg_valid_q && u_ingress.mrg_tid_q == 4'(s)) cover_abort_merge++;
      if ((iss_rsv_valid && iss_rsv_stream == 4'(s)) || (u_issue.valid_f2 && u_issue.stream_f2 == 4'(s)) ||
          (iss_la_valid && iss_stream_f3 == 4'(s)) || (iss_valid_f4 && iss_stream_f4 == 4'(s)))
        cover_abort_front++;
      for (int k = 0; k < LOOP_STAGES; k++)
      if (pipe[k].valid && pipe[k].stream == 4'(s)) cover_abort_loop++;
      if (s_axis_tvalid && !s_axis_tready && s_axis_tid == 4'(s)) cover_abort_port++;
    end
  endfunction

  // bench clock process: checks, reference updates, loop and staging stand-ins, source
  always @(posedge clk) begin : b_bench
    logic [15:0] abort_now;
    logic [15:0] release_now;
    bit discard;
    int bytes_now;
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail("watchdog");

    if (!rst_n) begin
      if (s_axis_tready) fail("tready high in reset");
      if (iss_valid || iss_rsv_valid || iss_la_valid) fail("valid output high in reset");
      reset_model();
      bytes_accepted = 0;
      bytes_counted  = 0;
      lp_out_valid <= 1'b0;
      stg_room <= '0;
      dsp_tag_room <= 1'b0;
      dsp_hold <= '0;
      room_seen = '0;
      tag_seen  = 1'b0;
      hold_seen = '0;
      if (!present_in_reset) begin
        s_axis_tvalid <= 1'b0;
      end else if (!s_axis_tvalid && source_q.size() != 0) begin
        {s_axis_tdata, s_axis_tkeep, s_axis_tid, s_axis_tlast} <= source_q.pop_front();
        s_axis_tvalid <= 1'b1;
      end
    end else begin
      abort_now   = reg_abort_valid ? reg_abort_mask : '0;
      release_now = reg_release_valid ? reg_release_mask : '0;
      check_status();

      // port
      bytes_now = 0;
      if (s_axis_tvalid && !s_axis_tready && reg_enable) port_blocked++;
      if (s_axis_tvalid && s_axis_tready) begin
        discard = (drop[s_axis_tid] && !release_now[s_axis_tid]) || abort_now[s_axis_tid];
        if (discard) begin
          beats_discarded++;
        end else begin
          accept_beat({s_axis_tdata, s_axis_tkeep, s_axis_tid, s_axis_tlast});
          bytes_now = popcount8(s_axis_tkeep);
        end
      end
      bytes_last_cycle = bytes_now;

      // reservation, made from the inputs of the pick cycle
      if (iss_rsv_valid && !abort_now[iss_rsv_stream]) begin
        if (!room_seen[iss_rsv_stream] || !tag_seen || hold_seen[iss_rsv_stream])
          fail($sformatf("stream %0d picked without room or while held", iss_rsv_stream));
        reservation_q[iss_rsv_stream].push_back({iss_rsv_final, iss_rsv_empty});
      end

      // write-back of this cycle's loop output
      if (lp_out_valid && !abort_now[lp_out_stream]) begin
        ctx_hash[lp_out_stream]   = lp_out_hash;
        ctx_count[lp_out_stream]  = lp_out_count;
        ctx_offset[lp_out_stream] = lp_out_offset;
        if (lp_out_final) begin
          pending[lp_out_stream]--;
        end
      end

      check_stage0(abort_now);

      // abort and release
      if (abort_now != '0) begin
        note_abort_cover(abort_now);
        for (int s = 0; s < STREAMS; s++) begin
          if (abort_now[s]) begin
            clear_stream(s);
            drop[s] = 1'b1;
            for (int k = 0; k < LOOP_STAGES; k++) if (pipe[k].stream == 4'(s)) pipe[k].valid = 1'b0;
          end
        end
      end
      for (int s = 0; s < STREAMS; s++) if (release_now[s] && !abort_now[s]) drop[s] = 1'b0;

      // loop output and shift
      lp_out_valid  <= pipe[LOOP_STAGES-1].valid;
      lp_out_stream <= pipe[LOOP_STAGES-1].stream;
      lp_out_final  <= pipe[LOOP_STAGES-1].is_final;
      lp_out_hash   <= pipe[LOOP_STAGES-1].hash;
      lp_out_count  <= pipe[LOOP_STAGES-1].count;
      lp_out_offset <= pipe[LOOP_STAGES-1].offset;
      for (int k = LOOP_STAGES - 1; k > 0; k--) pipe[k] = pipe[k-1];
      pipe[0]   = '0;

      // staging and dispatch stand-in
      room_seen = stg_room;
      tag_seen  = dsp_tag_room;
      hold_seen = dsp_hold;
      for (int s = 0; s < STREAMS; s++) begin
        stg_room[s] <= ($urandom_range(99) < room_pct) && !room_off[s];
        dsp_hold[s] <= ($urandom_range(99) < hold_pct) || hold_on[s];
      end
      dsp_tag_room <= $urandom_range(99) < tag_pct;

      // source, holding a presented beat until it is taken
      if (!s_axis_tvalid || s_axis_tready) begin
        if (source_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          {s_axis_tdata, s_axis_tkeep, s_axis_tid, s_axis_tlast} <= source_q.pop_front();
          s_axis_tvalid <= 1'b1;
        end else begin
          s_axis_tvalid <= 1'b0;
          s_axis_tdata  <= {$urandom, $urandom};
        end
      end
    end
  end

  // forwarding is exercised when a write-back meets a beat in the last front-end cycle
  always @(posedge clk) begin
    if (rst_n && iss_valid_f4 && lp_out_valid && lp_out_stream == iss_stream_f4) forward_hits++;
  end

  // generator of random traffic
  int gen_left[STREAMS];
  bit gen_open[STREAMS];
  int gen_stream = 0;

  function automatic logic [7:0] random_keep(int want);
    logic [7:0] keep;
    int n;
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: keep = 8'hFF;
      4, 5: keep = 8'($urandom);
      6: keep = 8'h00;
      7: keep = 8'hFF >> $urandom_range(7);
      8: keep = 8'hFF << $urandom_range(7);
      default: keep = 8'($urandom) & 8'($urandom);
    endcase
    n = popcount8(keep);
    for (int i = 7; i >= 0 && n > want; i--) begin
      if (keep[i]) begin
        keep[i] = 1'b0;
        n--;
      end
    end
    return keep;
  endfunction

  function automatic int instance_length();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1, 2, 3: return $urandom_range(24);
      4, 5, 6: return $urandom_range(300);
      default: return $urandom_range(2000);
    endcase
  endfunction

  function automatic axis_beat_t random_beat();
    axis_beat_t beat;
    int s;
    if ($urandom_range(3) != 0) gen_stream = $urandom_range(STREAMS - 1);
    s = gen_stream;
    if (!gen_open[s]) begin
      gen_open[s] = 1'b1;
      gen_left[s] = instance_length();
    end
    beat.tid  = 4'(s);
    beat.data = {$urandom, $urandom};
    beat.keep = random_keep(gen_left[s]);
    gen_left[s] -= popcount8(beat.keep);
    beat.last = gen_left[s] == 0 && $urandom_range(4) != 0;
    if (beat.last) gen_open[s] = 1'b0;
    return beat;
  endfunction

  function automatic axis_beat_t make_beat(int s, int kept, bit last);
    axis_beat_t beat;
    int n = 0;
    beat.tid  = 4'(s);
    beat.data = {$urandom, $urandom};
    beat.last = last;
    // random pattern with exactly the requested number of kept bytes
    beat.keep = '0;
    while (n < kept) begin
      int i = $urandom_range(7);
      if (!beat.keep[i]) begin
        beat.keep[i] = 1'b1;
        n++;
      end
    end
    return beat;
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_block(int cycles = 4);
    rst_n <= 1'b0;
    reg_enable <= 1'b0;
    reg_abort_valid <= 1'b0;
    reg_release_valid <= 1'b0;
    tick(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic pulse_abort(logic [15:0] mask);
    reg_abort_valid <= 1'b1;
    reg_abort_mask  <= mask;
    tick();
    reg_abort_valid <= 1'b0;
    reg_abort_mask  <= '0;
  endtask

  task automatic pulse_release(logic [15:0] mask);
    reg_release_valid <= 1'b1;
    reg_release_mask  <= mask;
    tick();
    reg_release_valid <= 1'b0;
    reg_release_mask  <= '0;
  endtask

  task automatic feed_random(int beats);
    for (int n = 0; n < beats; n++) begin
      while (source_q.size() >= 4) tick();
      source_q.push_back(random_beat());
    end
  endtask

  task automatic wait_source_empty();
    while (source_q.size() != 0 || (s_axis_tvalid && !s_axis_tready)) tick();
    tick();
  endtask

  // close every stream with a TLAST beat and wait until everything has left
  task automatic drain();
    wait_source_empty();
    room_pct = 100;
    tag_pct  = 100;
    hold_pct = 0;
    room_off = '0;
    hold_on  = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (drop[s]) pulse_release(16'(1) << s);
    end
    for (int s = 0; s < STREAMS; s++) begin
      source_q.push_back(make_beat(s, 0, 1'b1));
      gen_open[s] = 1'b0;
    end
    wait_source_empty();
    while (!model_empty() || !front_idle) tick();
    tick(LOOP_STAGES + 4);
    if (!front_idle || ing_open != '0) fail("not idle after the drain");
  endtask

  // Directed TLAST beats for every residue and kept-byte count with the queue full
  task automatic test_tlast_matrix();
    int s = 5;
    int filler = 9;
    longint blocked_before;
    room_pct = 100;
    for (int r = 0; r < 8; r++) begin
      for (int k = 0; k <= 8; k++) begin
        room_off[s] = 1'b1;
        blocked_before = port_blocked;
        for (int n = 0; n < QUEUE_DEPTH; n++) source_q.push_back(make_beat(s, 8, 1'b0));
        if (r > 0) source_q.push_back(make_beat(s, r, 1'b0));
        source_q.push_back(make_beat(s, k, 1'b1));
        for (int n = 0; n < 3; n++) source_q.push_back(make_beat(filler, 8, 1'b0));
        tick(60);
        if (u_ingress.occupancy_q[s] != 4'(QUEUE_DEPTH))
          fail($sformatf("queue of stream %0d not full (residue %0d, keep %0d)", s, r, k));
        if (port_blocked - blocked_before < 10)
          fail($sformatf("port did not block (residue %0d, keep %0d)", r, k));
        room_off[s] = 1'b0;
        wait_source_empty();
        while (expected_q[s].size() != 0 || residue[s].size() != 0) tick();
      end
    end
  endtask

  // ENABLE low after reset holds a beat presented in the first cycle
  task automatic test_enable();
    present_in_reset = 1'b1;
    source_q.push_back(make_beat(2, 8, 1'b0));
    source_q.push_back(make_beat(2, 3, 1'b1));
    reset_block();
    tick();
    if (!s_axis_tvalid) fail("no beat presented in the first cycle after reset");
    for (int n = 0; n < 40; n++) begin
      if (s_axis_tready) fail("tready high before ENABLE");
      tick();
    end
    if (beats_accepted != 0) fail("beat taken before ENABLE");
    present_in_reset = 1'b0;
    reg_enable <= 1'b1;
    wait_source_empty();
    while (!model_empty()) tick();
    if (beats_accepted != 2) fail("beats not taken after ENABLE");
    reg_enable <= 1'b0;
    source_q.push_back(make_beat(4, 8, 1'b1));
    tick(30);
    if (beats_accepted != 2) fail("beat taken after ENABLE was cleared");
    reg_enable <= 1'b1;
  endtask

  // Abort with the stream's beat stalled at the port, then release
  task automatic test_drop();
    int s = 3;
    int discarded_before;
    room_off[s] = 1'b1;
    for (int n = 0; n < QUEUE_DEPTH + 4; n++) source_q.push_back(make_beat(s, 8, 1'b0));
    while (source_q.size() != 0) tick();
    tick(20);
    if (!(s_axis_tvalid && !s_axis_tready && s_axis_tid == 4'(s)))
      fail("beat not stalled at the port");
    if (pending[s] != 1) fail("open instance not counted");
    pulse_abort(16'(1) << s);
    tick();
    if (ing_drop[s] != 1'b1) fail("drop state not entered");
    discarded_before = int'(beats_discarded);
    for (int n = 0; n < 3; n++) source_q.push_back(make_beat(s, 8, n == 2));
    source_q.push_back(make_beat(s, 0, 1'b1));
    wait_source_empty();
    tick(40);
    if (int'(beats_discarded) - discarded_before < 5)
      fail("beats in the drop state were not discarded");
    if (ing_open[s] || beats_issued != 0) fail("aborted stream still open or issued");
    pulse_release(16'(1) << s);
    room_off[s] = 1'b0;
    for (int n = 0; n < 5; n++) source_q.push_back(make_beat(s, $urandom_range(8), 1'b0));
    source_q.push_back(make_beat(s, 4, 1'b1));
    wait_source_empty();
    while (!model_empty()) tick();
    if (beats_issued == 0) fail("no beat issued after release");
  endtask

  // Random traffic with aborts at random times and tight room. Every fourth
  // round stalls a stream at the port first and aborts it there.
  task automatic test_abort();
    logic [15:0] mask;
    int target;
    room_pct = 30;
    tag_pct  = 80;
    hold_pct = 5;
    for (int round = 0; round < 160; round++) begin
      feed_random($urandom_range(10, 150));
      mask = 16'(1) << $urandom_range(STREAMS - 1);
      if ($urandom_range(3) == 0) mask |= 16'(1) << $urandom_range(STREAMS - 1);
      if (round % 4 == 3) begin
        target = $urandom_range(STREAMS - 1);
        room_off[target] = 1'b1;
        for (int n = 0; n < QUEUE_DEPTH + 4; n++) source_q.push_back(make_beat(target, 8, 1'b0));
        while (!(s_axis_tvalid && !s_axis_tready && s_axis_tid == 4'(target))) tick();
        mask |= 16'(1) << target;
        room_off[target] = 1'b0;
      end
      pulse_abort(mask);
      feed_random($urandom_range(5, 40));
      pulse_release(mask);
    end
    if (cover_abort_queued == 0 || cover_abort_merge == 0 || cover_abort_front == 0 || cover_abort_loop == 0 ||
        cover_abort_port == 0)
      fail($sformatf(
           "abort cover queued %0d merge %0d front %0d loop %0d port %0d",
           cover_abort_queued,
           cover_abort_merge,
           cover_abort_front,
           cover_abort_loop,
           cover_abort_port
           ));
    $display("abort cover queued %0d merge %0d front %0d loop %0d port %0d", cover_abort_queued,
             cover_abort_merge, cover_abort_front, cover_abort_loop, cover_abort_port);
  endtask

  // Reset in mid-traffic, then new traffic
  task automatic test_reset();
    room_pct = 70;
    tag_pct  = 90;
    hold_pct = 5;
    for (int round = 0; round < 6; round++) begin
      feed_random($urandom_range(200, 600));
      source_q.delete();
      for (int s = 0; s < STREAMS; s++) gen_open[s] = 1'b0;
      reset_block($urandom_range(1, 5));
      tick($urandom_range(0, 3));
      reg_enable <= 1'b1;
    end
    feed_random(500);
  endtask

  task automatic test_random();
    room_pct = 60;
    tag_pct  = 85;
    hold_pct = 10;
    gap_pct  = 10;
    feed_random(6000);
    gap_pct  = 0;
    room_pct = 100;
    tag_pct  = 100;
    hold_pct = 0;
    feed_random(3000);
  endtask

  // Issue rate with full beats on 1, 8 and 16 streams and every input ready
  task automatic test_rate();
    int streams[3] = '{1, 8, 16};
    real minimum[3] = '{0.124, 0.95, 0.95};
    longint issued_before;
    longint start;
    real rate;
    for (int phase = 0; phase < 3; phase++) begin
      for (int n = 0; n < 64; n++) source_q.push_back(make_beat(n % streams[phase], 8, 1'b0));
      wait_source_empty();
      issued_before = beats_issued;
      start = cycle;
      for (int n = 0; n < 1600; n++) begin
        while (source_q.size() >= 4) tick();
        source_q.push_back(make_beat(n % streams[phase], 8, 1'b0));
      end
      rate = real'(beats_issued - issued_before) / real'(cycle - start);
      $display("issue rate with %0d streams: %0.3f beats per cycle", streams[phase], rate);
      if (rate < minimum[phase])
        fail($sformatf("issue rate %0.3f with %0d streams", rate, streams[phase]));
      drain();
    end
  endtask

  initial begin : b_test
    int unsigned seed;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_model();
    for (int s = 0; s < STREAMS; s++) gen_open[s] = 1'b0;

    if (test_name == "enable") begin
      test_enable();
    end else begin
      reset_block();
      tick(2);
      reg_enable <= 1'b1;
      case (test_name)
        "random": test_random();
        "tlast":  test_tlast_matrix();
        "drop":   test_drop();
        "abort":  test_abort();
        "reset":  test_reset();
        "rate":   test_rate();
        default:  fail($sformatf("unknown test %s", test_name));
      endcase
    end
    drain();

    if (bytes_counted != bytes_accepted)
      fail($sformatf("BYTES_IN events %0d, expected %0d", bytes_counted, bytes_accepted));
    if (beats_issued == 0) fail("no beat issued");
    if (RABIN && test_name == "random" && outgoing_checked == 0) fail("no outgoing bytes checked");
    if (test_name == "random" && (bypass_hits == 0 || forward_hits == 0))
      fail($sformatf("bypass %0d forward %0d not exercised", bypass_hits, forward_hits));
    $display(
        "accepted %0d discarded %0d issued %0d bytes %0d bypass %0d forward %0d outgoing %0d blocked %0d",
        beats_accepted, beats_discarded, beats_issued, bytes_accepted, bypass_hits, forward_hits,
        outgoing_checked, port_blocked);
    $display("SD_TEST_RESULT: PASS %s", full_name());
    $finish;
  end

endmodule
