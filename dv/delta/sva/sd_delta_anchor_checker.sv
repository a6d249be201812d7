// Assertions for sd_delta_anchor, bound to every instance
module sd_delta_anchor_checker (
    input logic clk,
    input logic rst_n,

    input logic [7:0] cfg_anchor_mask,
    input logic       ing_valid,
    input logic       ing_ready,

    input logic         anc_valid,
    input logic         anc_ready,
    input logic [ 63:0] anc_data,
    input logic [  3:0] anc_count,
    input logic [ 16:0] anc_pos,
    input logic         anc_first,
    input logic         anc_last,
    input logic         anc_base,
    input logic         anc_delta,
    input logic [  7:0] anc_tag,
    input logic         anc_hit,
    input logic [ 15:0] anc_hit_pos,
    input logic [ 31:0] anc_hit_hash,
    input logic [127:0] anc_hit_window,
    input logic         anc_idle,

    input logic s1_valid_q,
    input logic s2_valid_q,
    input logic s3_valid_q
);

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  wire ing_fire = ing_valid && ing_ready;
  wire anc_fire = anc_valid && anc_ready;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !anc_valid)
  else $error("anchor beat valid in reset");

  // handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      anc_valid && !anc_ready |=> anc_valid && $stable(
      {anc_data, anc_count, anc_pos, anc_first, anc_last, anc_base, anc_delta, anc_tag}
  ) && $stable(
      {anc_hit, anc_hit_pos, anc_hit_hash, anc_hit_window}
  ))
  else $error("anchor beat changed before its transfer");

  a_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) !anc_valid |-> ing_ready)
  else $error("input held while the output is empty");

  // beats in equal beats out, four stages apart at most
  int in_flight_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 0;
    end else begin
      in_flight_q <= in_flight_q + int'(ing_fire) - int'(anc_fire);
    end
  end

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight_q == int'(s1_valid_q) + int'(s2_valid_q) + int'(s3_valid_q) + int'(anc_valid))
  else $error("beat lost or duplicated, %0d in flight", in_flight_q);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) anc_idle |-> in_flight_q == 0)
  else $error("idle with beats in flight");

  // the anchor lies in its beat, on a kept byte at position 15 or later
  wire [16:0] hit_pos_w = {1'b0, anc_hit_pos};
  wire [ 2:0] hit_lane = anc_hit_pos[2:0];

  a_hit_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      anc_valid && anc_hit |-> hit_pos_w >= anc_pos && hit_pos_w < anc_pos + 17'(anc_count))
  else $error("anchor %0d outside the beat at %0d", anc_hit_pos, anc_pos);

  a_hit_min_pos :
  assert property (@(posedge clk) disable iff (!rst_n) anc_valid && anc_hit |-> anc_hit_pos >= 16'd15)
  else $error("anchor at position %0d", anc_hit_pos);

  a_hit_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      anc_valid && anc_hit |-> (anc_hit_hash[7:0] & cfg_anchor_mask) == 8'd0)
  else $error("anchor hash %h fails the mask", anc_hit_hash);

  a_hit_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      anc_valid && anc_hit |-> anc_hit_window[127:120] == anc_data[{hit_lane, 3'b000}+:8])
  else $error("anchor window does not end at the anchor byte");

  // positions rise by 8 and anchors are at least 8 apart within a part
  logic in_part_q;
  logic [16:0] next_pos_q;
  logic prior_q;
  logic [15:0] prior_pos_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_part_q <= 1'b0;
      next_pos_q <= 17'd0;
      prior_q <= 1'b0;
      prior_pos_q <= 16'd0;
    end else if (anc_fire) begin
      in_part_q  <= !anc_last;
      next_pos_q <= anc_pos + 17'd8;
      if (anc_hit) begin
        prior_q <= !anc_last;
        prior_pos_q <= anc_hit_pos;
      end else if (anc_last) begin
        prior_q <= 1'b0;
      end
    end
  end

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n) anc_valid |-> anc_first == !in_part_q)
  else $error("first flag %0d inside a part %0d", anc_first, in_part_q);

  a_pos_step :
  assert property (@(posedge clk) disable iff (!rst_n) anc_valid && in_part_q |-> anc_pos == next_pos_q)
  else $error("beat at position %0d after %0d", anc_pos, next_pos_q - 17'd8);

  a_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      anc_valid && anc_hit && in_part_q && prior_q |-> anc_hit_pos - prior_pos_q >= 16'd8)
  else $error("anchor %0d within 8 of anchor %0d", anc_hit_pos, prior_pos_q);

endmodule

bind sd_delta_anchor sd_delta_anchor_checker u_sd_delta_anchor_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_anchor_mask(cfg_anchor_mask),
    .ing_valid      (ing_valid),
    .ing_ready      (ing_ready),
    .anc_valid      (anc_valid),
    .anc_ready      (anc_ready),
    .anc_data       (anc_data),
    .anc_count      (anc_count),
    .anc_pos        (anc_pos),
    .anc_first      (anc_first),
    .anc_last       (anc_last),
    .anc_base       (anc_base),
    .anc_delta      (anc_delta),
    .anc_tag        (anc_tag),
    .anc_hit        (anc_hit),
    .anc_hit_pos    (anc_hit_pos),
    .anc_hit_hash   (anc_hit_hash),
    .anc_hit_window (anc_hit_window),
    .anc_idle       (anc_idle),
    .s1_valid_q     (s1_valid_q),
    .s2_valid_q     (s2_valid_q),
    .s3_valid_q     (s3_valid_q)
);
