// Assertions for sd_delta_sketch, bound to every instance
module sd_delta_sketch_checker (
    input logic clk,
    input logic rst_n,

    input logic        anc_valid,
    input logic        anc_ready,
    input logic        anc_last,
    input logic        anc_base,
    input logic        anc_hit,
    input logic        sk_ready,
    input logic        sk_valid,
    input logic [31:0] sk_anchors,
    input logic [63:0] sk_sf0,
    input logic [63:0] sk_sf1,
    input logic [63:0] sk_sf2,
    input logic        sk_idle,

    input logic        s3_end_q,
    input logic        snap_valid_q,
    input logic        fold_end,
    input logic        snap_free,
    input logic [15:0] count_q
);

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  wire take = anc_valid && anc_ready && !anc_base;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !sk_valid)
  else $error("sketch result in reset");

  // stalls only for an end waiting on the mix
  a_stall_reason :
  assert property (@(posedge clk) disable iff (!rst_n) !sk_ready |-> s3_end_q && snap_valid_q)
  else $error("sketch stalled without an end waiting");

  a_end_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) fold_end |-> snap_free)
  else $error("target end folded while the snapshot is busy");

  // one result per target end, in order, never ahead of its end
  int ends_q;
  int anchors_q;
  int part_anchors_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_q <= 0;
      part_anchors_q <= 0;
      anchors_q <= 0;
    end else begin
      ends_q <= ends_q + int'(take && anc_last) - int'(sk_valid);
      if (take && anc_last) begin
        part_anchors_q <= 0;
      end else if (take && anc_hit) begin
        part_anchors_q <= part_anchors_q + 1;
      end
      if (take && anc_last) begin
        anchors_q <= part_anchors_q + int'(anc_hit);
      end
    end
  end

  a_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sk_valid |-> ends_q > 0)
  else $error("sketch result without a target end");

  a_results_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ends_q <= 5)
  else $error("%0d target ends without a result", ends_q);

  a_single_in_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) sk_valid && ends_q == 1 |-> sk_anchors == 32'(anchors_q))
  else $error("sketch of %0d anchors, the target had %0d", sk_anchors, anchors_q);

  a_no_anchor_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      sk_valid && sk_anchors == 32'd0 |-> sk_sf0 == 64'd0 && sk_sf1 == 64'd0 && sk_sf2 == 64'd0)
  else $error("super-features without an anchor");

  a_anchor_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 16'd8192)
  else $error("%0d anchors in one target", count_q);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sk_idle |-> ends_q == 0)
  else $error("idle with a result owed");

endmodule

bind sd_delta_sketch sd_delta_sketch_checker u_sd_delta_sketch_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .anc_valid   (anc_valid),
    .anc_ready   (anc_ready),
    .anc_last    (anc_last),
    .anc_base    (anc_base),
    .anc_hit     (anc_hit),
    .sk_ready    (sk_ready),
    .sk_valid    (sk_valid),
    .sk_anchors  (sk_anchors),
    .sk_sf0      (sk_sf0),
    .sk_sf1      (sk_sf1),
    .sk_sf2      (sk_sf2),
    .sk_idle     (sk_idle),
    .s3_end_q    (s3_end_q),
    .snap_valid_q(snap_valid_q),
    .fold_end    (fold_end),
    .snap_free   (snap_free),
    .count_q     (count_q)
);
