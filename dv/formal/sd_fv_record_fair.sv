// Record round-robin bound, a stream whose head stays ready is picked in time
module sd_fv_record_fair #(
    parameter integer PASS_MAX = 15,
    parameter integer STRENGTHEN = 1
) (
    input wire       clk,
    input wire       rst_n,
    input wire       dsp_app0_valid,
    input wire [5:0] dsp_app0_tag,
    input wire [3:0] dsp_app0_stream,
    input wire [1:0] dsp_app0_kind,
    input wire       dsp_app1_valid,
    input wire [5:0] dsp_app1_tag,
    input wire [3:0] dsp_app1_stream,
    input wire [1:0] dsp_app1_kind,
    input wire       dsp_drop_valid,
    input wire [5:0] dsp_drop_tag,
    input wire       sha_dig_valid,
    input wire [5:0] sha_dig_tag,
    input wire       idx_dig_ready,
    input wire       m_axis_tready
);

  wire        rec_free_valid;
  wire [ 5:0] rec_free_tag;
  wire [63:0] m_axis_tdata;
  wire [ 3:0] m_axis_tid;
  wire        m_axis_tlast;
  wire        m_axis_tvalid;
  wire        rec_idle;
  wire        rec_evt_chunk;
  wire        rec_evt_new;
  wire        rec_evt_duplicate;
  wire        rec_evt_error;
  wire        rec_evt_abort;
  wire [ 3:0] rec_evt_abort_stream;

  // The head ready bits and the table reads are cut points in the proof
  // script, so the order lists may present any stream at any time.
  sd_record u_record (
      .clk              (clk),
      .rst_n            (rst_n),
      .dsp_app0_valid   (dsp_app0_valid),
      .dsp_app0_tag     (dsp_app0_tag),
      .dsp_app0_stream  (dsp_app0_stream),
      .dsp_app0_kind    (dsp_app0_kind),
      .dsp_app0_offset  (48'd0),
      .dsp_app0_count   (8'd0),
      .dsp_app1_valid   (dsp_app1_valid),
      .dsp_app1_tag     (dsp_app1_tag),
      .dsp_app1_stream  (dsp_app1_stream),
      .dsp_app1_kind    (dsp_app1_kind),
      .dsp_app1_offset  (48'd0),
      .dsp_app1_count   (8'd0),
      .dsp_close0_valid (1'b0),
      .dsp_close0_tag   (6'd0),
      .dsp_close0_len   (17'd0),
      .dsp_close0_reason(2'd0),
      .dsp_close1_valid (1'b0),
      .dsp_close1_tag   (6'd0),
      .dsp_close1_len   (17'd0),
      .dsp_close1_reason(2'd0),
      .dsp_drop_valid   (dsp_drop_valid),
      .dsp_drop_tag     (dsp_drop_tag),
      .rec_free_valid   (rec_free_valid),
      .rec_free_tag     (rec_free_tag),
      .sha_dig_valid    (sha_dig_valid),
      .sha_dig_tag      (sha_dig_tag),
      .sha_dig_data     (256'd0),
      .idx_dig_ready    (idx_dig_ready),
      .idx_res_valid    (1'b0),
      .idx_res_tag      (6'd0),
      .idx_res_result   (3'd0),
      .idx_res_locator  (64'd0),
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

  // reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end
  wire live = started_q && rst_n;

  // An uninitialized register that keeps its value is a free constant.
  reg [3:0] watch;
  always @(posedge clk) watch <= watch;

  // picks of other streams while the watched stream's head stays ready
  wire ready = u_record.stream_ready[watch];
  wire pick = u_record.pick;
  wire picked = pick && u_record.grant_stream == watch;
  reg [4:0] passed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= 5'd0;
    end else if (!ready || picked) begin
      passed_q <= 5'd0;
    end else if (pick && passed_q != 5'd31) begin
      passed_q <= passed_q + 5'd1;
    end
  end

  always @* begin
    if (live) assert (passed_q <= PASS_MAX[4:0]);
  end

  // Induction strengthening. The priority mask covers the streams above the
  // last one picked, every pass of the watched stream serves one of the
  // streams ahead of it in round-robin order, and the count is clear while the
  // watched stream's own pick is still in flight.
  wire [15:0] mask = u_record.rr_above_q;
  reg [4:0] ahead;
  always @* begin : b_ahead
    integer s;
    ahead = 5'd0;
    for (s = 0; s < 16; s = s + 1) begin
      if (mask[watch]) begin
        if (mask[s] && s < watch) ahead = ahead + 5'd1;
      end else if (mask[s] || s < watch) begin
        ahead = ahead + 5'd1;
      end
    end
  end

  always @* begin
    if (live && STRENGTHEN != 0) begin
      assert ((mask | (mask - 16'd1)) == 16'hFFFF);
      assert ({1'b0, passed_q} + {1'b0, ahead} <= PASS_MAX[5:0]);
      if (u_record.wait_mask_q[watch]) assert (passed_q == 5'd0);
      if (u_record.pick_valid_q && u_record.pick_stream_q == watch) assert (passed_q == 5'd0);
    end
  end

endmodule
