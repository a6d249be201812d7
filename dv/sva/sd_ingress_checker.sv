// Assertions on the ingress port, input buffer and beat queues
module sd_ingress_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [ 3:0] s_axis_tid,
    input logic        reg_enable,
    input logic [15:0] abort_hit,
    input logic        take,
    input logic [ 1:0] buf_valid_q,
    input logic        mrg_valid_q,
    input logic        mrg_live_q,
    input logic        mrg_stall,
    input logic        push,
    input logic [ 3:0] mrg_tid_q,
    input logic        iss_rsv_valid,
    input logic [ 3:0] iss_rsv_stream,
    input logic        wr_valid_q,
    input logic [ 6:0] wr_addr_q,
    input logic [ 3:0] occupancy_q   [16],
    input logic [ 2:0] read_ptr_q    [16],
    input logic [ 4:0] pending_q     [16],
    input logic [15:0] take_hit,
    input logic [15:0] done_hit,
    input logic [15:0] in_instance_q,
    input logic        ing_idle
);

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  localparam logic [3:0] QUEUE_FULL = 4'd8;
  localparam logic [4:0] PENDING_MAX = 5'd31;

  // port
  a_no_tready_in_reset :
  assert property (@(posedge clk) !rst_n && powered_q |-> !s_axis_tready)
  else $error("tready high in reset");

  a_no_tready_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_enable |-> !s_axis_tready)
  else $error("tready high while ENABLE is clear");

  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !buf_valid_q[1])
  else $error("input buffer overflow");

  a_buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid_q[1] |-> buf_valid_q[0])
  else $error("input buffer entry 1 valid without entry 0");

  // queues
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> occupancy_q[mrg_tid_q] != QUEUE_FULL)
  else $error("queue overflow on stream %0d", mrg_tid_q);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_rsv_valid |-> occupancy_q[iss_rsv_stream] != 4'd0)
  else $error("queue underflow on stream %0d", iss_rsv_stream);

  a_stall_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_valid_q && mrg_live_q && mrg_stall |-> occupancy_q[mrg_tid_q] == QUEUE_FULL)
  else $error("merge stalled with queue room");

  a_queue_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_rsv_valid && wr_valid_q |-> {iss_rsv_stream, read_ptr_q[iss_rsv_stream]} != wr_addr_q)
  else $error("queue RAM read and write of one address");

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_idle |-> buf_valid_q == 2'b00 && !mrg_valid_q && !wr_valid_q)
  else $error("idle with a beat in the pipeline");

  // per-stream counters
  for (genvar s = 0; s < 16; s++) begin : g_stream
    a_occupancy_range :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy_q[s] <= QUEUE_FULL)
    else $error("stream %0d occupancy %0d", s, occupancy_q[s]);

    a_pending_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_hit[s] && !in_instance_q[s] && !done_hit[s] && !abort_hit[s] |-> pending_q[s] != PENDING_MAX)
    else $error("stream %0d pending instance count wraps", s);

    a_pending_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_hit[s] && !abort_hit[s] |-> pending_q[s] != 5'd0)
    else $error("stream %0d final beat left the loop with no instance pending", s);

    a_open_has_pending :
    assert property (@(posedge clk) disable iff (!rst_n) in_instance_q[s] |-> pending_q[s] != 5'd0)
    else $error("stream %0d open instance not counted", s);
  end

endmodule

bind sd_ingress sd_ingress_checker u_sd_ingress_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tid    (s_axis_tid),
    .reg_enable    (reg_enable),
    .abort_hit     (abort_hit),
    .take          (take),
    .buf_valid_q   (buf_valid_q),
    .mrg_valid_q   (mrg_valid_q),
    .mrg_live_q    (mrg_live_q),
    .mrg_stall     (mrg_stall),
    .push          (push),
    .mrg_tid_q     (mrg_tid_q),
    .iss_rsv_valid (iss_rsv_valid),
    .iss_rsv_stream(iss_rsv_stream),
    .wr_valid_q    (wr_valid_q),
    .wr_addr_q     (wr_addr_q),
    .occupancy_q   (occupancy_q),
    .read_ptr_q    (read_ptr_q),
    .pending_q     (pending_q),
    .take_hit      (take_hit),
    .done_hit      (done_hit),
    .in_instance_q (in_instance_q),
    .ing_idle      (ing_idle)
);
