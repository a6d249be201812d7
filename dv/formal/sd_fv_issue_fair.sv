// Issue round-robin bound, a stream that stays eligible is picked in time
module sd_fv_issue_fair #(
    parameter integer WAIT_MAX = 22,
    parameter integer STRENGTHEN = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_abort_valid,
    input wire [15:0] reg_abort_mask,
    input wire [15:0] ing_queue_ready,
    input wire [15:0] ing_head_final,
    input wire [63:0] ing_head_nbytes,
    input wire [15:0] stg_room,
    input wire        dsp_tag_room,
    input wire [15:0] dsp_hold
);

  wire        iss_rsv_valid;
  wire [ 3:0] iss_rsv_stream;
  wire        iss_rsv_final;
  wire        iss_rsv_empty;
  wire        iss_la_valid;
  wire [63:0] iss_la_data;
  wire [ 3:0] iss_stream_f3;
  wire        iss_final_f3;
  wire        iss_valid_f4;
  wire [ 3:0] iss_stream_f4;
  wire        iss_valid;
  wire [ 3:0] iss_stream;
  wire [63:0] iss_data;
  wire [ 3:0] iss_nbytes;
  wire        iss_final;
  wire        front_idle;

  sd_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_abort_valid(reg_abort_valid),
      .reg_abort_mask (reg_abort_mask),
      .ing_queue_ready(ing_queue_ready),
      .ing_head_final (ing_head_final),
      .ing_head_nbytes(ing_head_nbytes),
      .ing_queue_rdata(64'd0),
      .ing_idle       (1'b1),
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

  // cycles the watched stream has had a beat, room and no hold or abort
  // without being picked
  wire ready = ing_queue_ready[watch] && stg_room[watch] && dsp_tag_room && !dsp_hold[watch] &&
      !(reg_abort_valid && reg_abort_mask[watch]);
  wire picked = u_issue.grant[watch];
  reg [4:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 5'd0;
    end else if (ready && !picked) begin
      if (wait_q != 5'd31) wait_q <= wait_q + 5'd1;
    end else begin
      wait_q <= 5'd0;
    end
  end

  always @* begin
    if (live) assert (wait_q <= WAIT_MAX[4:0]);
  end

  // Induction strengthening. While the watched stream sits out its gap, the
  // wait and the gap add up to at most 7. After it, every cycle without a pick
  // serves one of the streams still ahead of it in round-robin order, and the
  // priority mask always covers the streams above the last one picked.
  wire [15:0] mask = u_issue.priority_mask_q;
  wire [2:0] gap = u_issue.gap_q[watch];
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
      if (gap != 3'd0) assert ({3'd0, gap} + {1'b0, wait_q} <= 6'd7);
      else assert ({1'b0, wait_q} + {1'b0, ahead} <= WAIT_MAX[5:0]);
    end
  end

endmodule
