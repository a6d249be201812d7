// Assertions for sd_record, bound to every instance
module sd_record_checker (
    input logic clk,
    input logic rst_n,

    input logic       dsp_app0_valid,
    input logic [5:0] dsp_app0_tag,
    input logic [3:0] dsp_app0_stream,
    input logic [1:0] dsp_app0_kind,
    input logic       dsp_app1_valid,
    input logic [5:0] dsp_app1_tag,
    input logic [3:0] dsp_app1_stream,
    input logic [1:0] dsp_app1_kind,
    input logic       dsp_close0_valid,
    input logic [5:0] dsp_close0_tag,
    input logic       dsp_close1_valid,
    input logic [5:0] dsp_close1_tag,
    input logic       dsp_drop_valid,
    input logic [5:0] dsp_drop_tag,
    input logic       rec_free_valid,
    input logic [5:0] rec_free_tag,
    input logic       sha_dig_valid,
    input logic       idx_dig_ready,
    input logic [5:0] sha_dig_tag,
    input logic       idx_res_valid,
    input logic [5:0] idx_res_tag,

    input logic [63:0] m_axis_tdata,
    input logic [ 3:0] m_axis_tid,
    input logic        m_axis_tlast,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        rec_idle,

    input logic [5:0] out_tag,
    input logic       skip,
    input logic       skip_pending,
    input logic       out_done,
    input logic       fmt_done,
    input logic       prep_valid,
    input logic [1:0] out_kind,
    input logic       rec_evt_abort,
    input logic [3:0] rec_evt_abort_stream,
    input logic       locator_ren,
    input logic [5:0] locator_raddr,
    input logic       locator_wen,
    input logic [5:0] locator_waddr
);

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  localparam int NUM_TAGS = 64;
  localparam int NUM_STREAMS = 16;
  localparam logic [1:0] KIND_CHUNK = 2'd0;
  localparam logic [1:0] KIND_ABORT = 2'd2;

  // AXI4-Stream source rules
  property p_hold;
    @(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tid
    ) && $stable(
        m_axis_tlast
    );
  endproperty
  a_hold :
  assert property (p_hold);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !m_axis_tvalid && !rec_free_valid);

  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dsp_app0_valid |-> dsp_app0_kind != 2'd3) and (dsp_app1_valid |-> dsp_app1_kind != 2'd3));

  a_two_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_app0_valid && dsp_app1_valid |-> dsp_app0_tag != dsp_app1_tag);

  // free path
  // the ABORT event names the stream of the ABORT record that just left, and
  // nothing else raises it
  a_abort_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast && out_kind == KIND_ABORT |=>
      rec_evt_abort && rec_evt_abort_stream == $past(m_axis_tid));
  a_abort_event_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axis_tvalid && m_axis_tready && m_axis_tlast && out_kind == KIND_ABORT) |=> !rec_evt_abort);

  // the locator RAM reads a tag only after its result is written
  a_locator_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      locator_ren && locator_wen |-> locator_raddr != locator_waddr);

  a_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) skip_pending |-> !skip && !out_done);
  a_prep_free :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_done |-> !prep_valid);

  // tag bookkeeping
  bit live[NUM_TAGS];
  bit closed[NUM_TAGS];
  bit resulted[NUM_TAGS];
  bit dropped[NUM_TAGS];
  bit sent[NUM_TAGS];
  bit digested[NUM_TAGS];
  logic [1:0] kind[NUM_TAGS];
  logic [3:0] stream_of[NUM_TAGS];
  int unsigned seq_of[NUM_TAGS];
  int unsigned appended[NUM_STREAMS];
  int live_count;
  int beat;
  logic [3:0] record_tid;

  task automatic append(input logic [5:0] tag, input logic [3:0] stream,
                        input logic [1:0] node_kind);
    assert (!live[tag])
    else $error("tag %0d appended while live", tag);
    live[tag] = 1'b1;
    closed[tag] = 1'b0;
    resulted[tag] = 1'b0;
    dropped[tag] = 1'b0;
    sent[tag] = 1'b0;
    digested[tag] = 1'b0;
    kind[tag] = node_kind;
    stream_of[tag] = stream;
    seq_of[tag] = appended[stream];
    appended[stream]++;
    live_count++;
  endtask

  task automatic close(input logic [5:0] tag);
    assert (live[tag] && kind[tag] == KIND_CHUNK && !closed[tag] && !dropped[tag])
    else $error("close of tag %0d that is not an open chunk", tag);
    closed[tag] = 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        live[t] = 1'b0;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        appended[s] = 0;
      end
      live_count = 0;
      beat = 0;
    end else begin
      assert (!rec_idle || live_count == 0)
      else $error("rec_idle with %0d tags held", live_count);

      // frees
      if (rec_free_valid) begin
        assert (live[rec_free_tag])
        else $error("free of tag %0d that is not live", rec_free_tag);
        assert (sent[rec_free_tag] != dropped[rec_free_tag])
        else $error("free of tag %0d that was neither sent nor dropped", rec_free_tag);
        // A dropped tag may overtake only the record on the output.
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (live[t] && t != rec_free_tag && stream_of[t] == stream_of[rec_free_tag]
              && seq_of[t] < seq_of[rec_free_tag]) begin
            assert (dropped[rec_free_tag] && !dropped[t] && m_axis_tvalid && out_tag == t)
            else $error("tag %0d freed ahead of tag %0d", rec_free_tag, t);
          end
        end
        live[rec_free_tag] = 1'b0;
        live_count--;
      end

      // record beats, each record after every earlier node of its stream
      if (m_axis_tvalid && m_axis_tready) begin
        if (beat == 0) begin
          record_tid = m_axis_tid;
          assert (live[out_tag] && !dropped[out_tag] && !sent[out_tag])
          else $error("record for tag %0d that is not waiting", out_tag);
          assert (stream_of[out_tag] == m_axis_tid && m_axis_tdata[11:8] == m_axis_tid)
          else $error("record of tag %0d on the wrong stream", out_tag);
          assert (m_axis_tdata[1:0] == kind[out_tag])
          else $error("record of tag %0d with the wrong kind", out_tag);
          assert (kind[out_tag] != KIND_CHUNK || (closed[out_tag] && resulted[out_tag] && digested[out_tag]))
          else $error("chunk record of tag %0d before its close, digest or result", out_tag);
          for (int t = 0; t < NUM_TAGS; t++) begin
            assert (!(live[t] && t != out_tag && stream_of[t] == m_axis_tid && seq_of[t] < seq_of[out_tag]))
            else $error("record of tag %0d ahead of tag %0d", out_tag, t);
          end
          sent[out_tag] = 1'b1;
        end
        assert (m_axis_tid == record_tid)
        else $error("TID changed inside a record");
        assert (m_axis_tlast == (beat == 7))
        else $error("TLAST on beat %0d", beat);
        beat = beat == 7 ? 0 : beat + 1;
      end

      // appends, app0 first
      if (dsp_app0_valid) begin
        append(dsp_app0_tag, dsp_app0_stream, dsp_app0_kind);
      end
      if (dsp_app1_valid) begin
        append(dsp_app1_tag, dsp_app1_stream, dsp_app1_kind);
      end

      if (dsp_close0_valid) begin
        close(dsp_close0_tag);
      end
      if (dsp_close1_valid) begin
        close(dsp_close1_tag);
      end

      if (dsp_drop_valid) begin
        assert (live[dsp_drop_tag] && kind[dsp_drop_tag] == KIND_CHUNK && !closed[dsp_drop_tag])
        else $error("drop of tag %0d that is not an open chunk", dsp_drop_tag);
        dropped[dsp_drop_tag] = 1'b1;
      end

      if (sha_dig_valid && idx_dig_ready) begin
        assert (live[sha_dig_tag] && closed[sha_dig_tag] && !dropped[sha_dig_tag])
        else $error("digest for tag %0d that is not a closed chunk", sha_dig_tag);
        digested[sha_dig_tag] = 1'b1;
      end

      if (idx_res_valid) begin
        assert (live[idx_res_tag] && digested[idx_res_tag] && !resulted[idx_res_tag])
        else $error("result for tag %0d without a digest", idx_res_tag);
        resulted[idx_res_tag] = 1'b1;
      end
    end
  end

endmodule

bind sd_record sd_record_checker u_sd_record_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .dsp_app0_valid  (dsp_app0_valid),
    .dsp_app0_tag    (dsp_app0_tag),
    .dsp_app0_stream (dsp_app0_stream),
    .dsp_app0_kind   (dsp_app0_kind),
    .dsp_app1_valid  (dsp_app1_valid),
    .dsp_app1_tag    (dsp_app1_tag),
    .dsp_app1_stream (dsp_app1_stream),
    .dsp_app1_kind   (dsp_app1_kind),
    .dsp_close0_valid(dsp_close0_valid),
    .dsp_close0_tag  (dsp_close0_tag),
    .dsp_close1_valid(dsp_close1_valid),
    .dsp_close1_tag  (dsp_close1_tag),
    .dsp_drop_valid  (dsp_drop_valid),
    .dsp_drop_tag    (dsp_drop_tag),
    .rec_free_valid  (rec_free_valid),
    .rec_free_tag    (rec_free_tag),
    .sha_dig_valid   (sha_dig_valid),
    .idx_dig_ready   (idx_dig_ready),
    .sha_dig_tag     (sha_dig_tag),
    .idx_res_valid   (idx_res_valid),
    .idx_res_tag     (idx_res_tag),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tid      (m_axis_tid),
    .m_axis_tlast    (m_axis_tlast),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .rec_idle        (rec_idle),
    .out_tag         (out_tag_q),
    .skip            (skip),
    .skip_pending    (skip_pending_q),
    .out_done        (out_done),
    .fmt_done        (fmt_done),
    .prep_valid      (prep_valid_q),
    .out_kind        (out_kind_q),
    .rec_evt_abort   (rec_evt_abort),
    .rec_evt_abort_stream(rec_evt_abort_stream),
    .locator_ren     (pick_valid_q),
    .locator_raddr   (pick_tag_q),
    .locator_wen     (result_valid_q),
    .locator_waddr   (result_tag_q)
);

// ===========================================================================
// Properties shared with the formal proofs in dv/formal. The proof follows one
// stream chosen by the solver, and this check follows all sixteen.
// ===========================================================================

// Round-robin bound: a stream whose head stays ready is passed over by at most
// 15 picks of other streams.
module sd_record_fair_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] stream_ready,
    input logic        pick,
    input logic [ 3:0] grant_stream
);

  localparam int PASS_MAX = 15;

  logic [4:0] passed_q[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) passed_q[s] <= '0;
    end else begin
      for (int s = 0; s < 16; s++) begin
        if (!stream_ready[s] || (pick && grant_stream == 4'(s))) begin
          passed_q[s] <= '0;
        end else if (pick && passed_q[s] != 5'd31) begin
          passed_q[s] <= passed_q[s] + 5'd1;
        end
      end
    end
  end

  for (genvar s = 0; s < 16; s++) begin : g_stream
    a_pick_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[s] <= 5'(PASS_MAX))
    else $error("ready stream %0d passed over %0d times", s, passed_q[s]);
  end

endmodule

bind sd_record sd_record_fair_checker u_sd_record_fair_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .stream_ready(stream_ready),
    .pick        (pick),
    .grant_stream(grant_stream)
);
