// Assertions on the issue pick, its spacing and the front-end stages
module sd_issue_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] abort_hit,
    input logic [15:0] ing_queue_ready,
    input logic [15:0] stg_room,
    input logic        dsp_tag_room,
    input logic [15:0] dsp_hold,
    input logic [15:0] grant,
    input logic        iss_rsv_valid,
    input logic [ 3:0] iss_rsv_stream,
    input logic        iss_rsv_final,
    input logic        iss_rsv_empty,
    input logic        valid_f2,
    input logic [ 3:0] stream_f2,
    input logic        iss_la_valid,
    input logic [ 3:0] iss_stream_f3,
    input logic [63:0] iss_la_data,
    input logic        iss_valid_f4,
    input logic [ 3:0] iss_stream_f4,
    input logic        iss_valid,
    input logic [ 3:0] iss_stream,
    input logic [63:0] iss_data,
    input logic        front_idle
);

  // pick
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("more than one stream picked");

  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant & ~(ing_queue_ready & stg_room & ~dsp_hold & ~abort_hit & {16{dsp_tag_room}})) == 16'h0)
  else $error("picked a stream without a beat, room, tag room, or one held or aborted");

  a_empty_is_final :
  assert property (@(posedge clk) disable iff (!rst_n) iss_rsv_valid && iss_rsv_empty |-> iss_rsv_final)
  else $error("empty reservation that is not final");

  // lookahead and stage 0 agree
  logic [63:0] la_data_d1;
  logic [63:0] la_data_d2;
  always_ff @(posedge clk) begin
    la_data_d1 <= iss_la_data;
    la_data_d2 <= la_data_d1;
  end

  a_lookahead_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_la_valid && !abort_hit[iss_stream_f3] ##1 !abort_hit[iss_stream_f4]
      |=> iss_valid && iss_data == la_data_d2)
  else $error("stage 0 beat differs from its lookahead");

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_idle |-> !iss_rsv_valid && !valid_f2 && !iss_la_valid && !iss_valid_f4 && !iss_valid)
  else $error("front end idle with a beat in flight");

  for (genvar s = 0; s < 16; s++) begin : g_stream
    wire picked = iss_rsv_valid && iss_rsv_stream == s;
    wire issued = iss_valid && iss_stream == s;
    wire [2:0] front_count = 3'(picked) + 3'(valid_f2 && stream_f2 == s) +
        3'(iss_la_valid && iss_stream_f3 == s) + 3'(iss_valid_f4 && iss_stream_f4 == s) + 3'(issued);

    a_pick_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) picked |=> !picked [* 7])
    else $error("stream %0d picked twice within 8 cycles", s);

    a_stage0_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) issued |=> !issued [* 7])
    else $error("stream %0d entered stage 0 twice within 8 cycles", s);

    a_one_beat_in_front_end :
    assert property (@(posedge clk) disable iff (!rst_n) front_count <= 3'd1)
    else $error("stream %0d has two beats in the front end", s);
  end

endmodule

bind sd_issue sd_issue_checker u_sd_issue_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort_hit      (abort_hit),
    .ing_queue_ready(ing_queue_ready),
    .stg_room       (stg_room),
    .dsp_tag_room   (dsp_tag_room),
    .dsp_hold       (dsp_hold),
    .grant          (grant),
    .iss_rsv_valid  (iss_rsv_valid),
    .iss_rsv_stream (iss_rsv_stream),
    .iss_rsv_final  (iss_rsv_final),
    .iss_rsv_empty  (iss_rsv_empty),
    .valid_f2       (valid_f2),
    .stream_f2      (stream_f2),
    .iss_la_valid   (iss_la_valid),
    .iss_stream_f3  (iss_stream_f3),
    .iss_la_data    (iss_la_data),
    .iss_valid_f4   (iss_valid_f4),
    .iss_stream_f4  (iss_stream_f4),
    .iss_valid      (iss_valid),
    .iss_stream     (iss_stream),
    .iss_data       (iss_data),
    .front_idle     (front_idle)
);

// ===========================================================================
// Properties shared with the formal proofs in dv/formal. The proof follows one
// stream chosen by the solver, and this check follows all sixteen.
// ===========================================================================

// Round-robin bound: a stream that has a beat, ring room, tag room and no hold
// or abort for 23 cycles in a row is picked in one of them.
module sd_issue_fair_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] abort_hit,
    input logic [15:0] ing_queue_ready,
    input logic [15:0] stg_room,
    input logic        dsp_tag_room,
    input logic [15:0] dsp_hold,
    input logic [15:0] grant
);

  localparam int WAIT_MAX = 22;

  wire [15:0] ready = ing_queue_ready & stg_room & ~dsp_hold & ~abort_hit & {16{dsp_tag_room}};
  logic [4:0] wait_q[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) wait_q[s] <= '0;
    end else begin
      for (int s = 0; s < 16; s++) begin
        if (ready[s] && !grant[s]) begin
          if (wait_q[s] != 5'd31) wait_q[s] <= wait_q[s] + 5'd1;
        end else begin
          wait_q[s] <= '0;
        end
      end
    end
  end

  for (genvar s = 0; s < 16; s++) begin : g_stream
    a_pick_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[s] <= 5'(WAIT_MAX))
    else $error("stream %0d ready for %0d cycles without a pick", s, wait_q[s]);
  end

endmodule

bind sd_issue sd_issue_fair_checker u_sd_issue_fair_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort_hit      (abort_hit),
    .ing_queue_ready(ing_queue_ready),
    .stg_room       (stg_room),
    .dsp_tag_room   (dsp_tag_room),
    .dsp_hold       (dsp_hold),
    .grant          (grant)
);
