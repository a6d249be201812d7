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

// ===========================================================================
// Properties shared with the formal proofs in dv/formal. The proofs follow one
// byte or one queue entry chosen by the solver, and these checks follow all of
// them on every stream.
// ===========================================================================

// Byte order from the port to the queue writes, and queue order to the reads
module sd_ingress_order_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] s_axis_tdata,
    input logic [ 7:0] s_axis_tkeep,
    input logic [ 3:0] s_axis_tid,
    input logic        s_axis_tlast,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        reg_abort_valid,
    input logic [15:0] reg_abort_mask,
    input logic        reg_release_valid,
    input logic [15:0] reg_release_mask,
    input logic        push,
    input logic [ 3:0] mrg_tid_q,
    input logic        push_final,
    input logic [ 3:0] push_nbytes,
    input logic [63:0] push_data,
    input logic        iss_rsv_valid,
    input logic [ 3:0] iss_rsv_stream,
    input logic [15:0] ing_head_final,
    input logic [63:0] ing_head_nbytes,
    input logic [63:0] ing_queue_rdata
);

  localparam int QUEUE_DEPTH = 8;
  localparam logic [8:0] END_MARK = 9'h100;

  typedef struct packed {
    logic        final_beat;
    logic [3:0]  nbytes;
    logic [63:0] data;
  } entry_t;

  // Bytes taken and not yet written to a queue, with a marker for each
  // instance end, and entries written and not yet read.
  logic [8:0] bytes_q[16][$];
  entry_t entries_q[16][$];
  logic [15:0] drop_q;
  logic read_check_q;
  logic [63:0] read_expect_q;
  logic merge_error_q;
  logic queue_error_q;
  logic full_error_q;

  wire [15:0] abort_hit = reg_abort_valid ? reg_abort_mask : 16'd0;
  wire [15:0] release_hit = reg_release_valid ? reg_release_mask : 16'd0;
  wire accept = s_axis_tvalid && s_axis_tready;
  wire take = accept && !(drop_q[s_axis_tid] && !release_hit[s_axis_tid]) && !abort_hit[s_axis_tid];
  wire write = push && !abort_hit[mrg_tid_q];
  wire read = iss_rsv_valid && !abort_hit[iss_rsv_stream];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) begin
        bytes_q[s].delete();
        entries_q[s].delete();
      end
      drop_q <= '0;
      read_check_q <= 1'b0;
      merge_error_q <= 1'b0;
      queue_error_q <= 1'b0;
      full_error_q <= 1'b0;
    end else begin
      merge_error_q <= 1'b0;
      queue_error_q <= 1'b0;
      full_error_q <= 1'b0;
      read_check_q <= 1'b0;

      // queue read: side flags now, RAM data in the next cycle
      if (read) begin
        if (entries_q[iss_rsv_stream].size() == 0) begin
          queue_error_q <= 1'b1;
        end else begin
          if (entries_q[iss_rsv_stream][0].final_beat != ing_head_final[iss_rsv_stream] ||
              entries_q[iss_rsv_stream][0].nbytes != ing_head_nbytes[4*iss_rsv_stream+:4]) begin
            $display("ingress: head flags of stream %0d differ from the entry written", iss_rsv_stream);
            queue_error_q <= 1'b1;
          end
          read_check_q  <= 1'b1;
          read_expect_q <= entries_q[iss_rsv_stream][0].data;
          void'(entries_q[iss_rsv_stream].pop_front());
        end
      end

      // queue write: the next bytes of the stream, then its end marker
      if (write) begin
        if (entries_q[mrg_tid_q].size() >= QUEUE_DEPTH) full_error_q <= 1'b1;
        entries_q[mrg_tid_q].push_back({push_final, push_nbytes, push_data});
        if (!push_final && push_nbytes != 4'd8) merge_error_q <= 1'b1;
        for (int i = 0; i < int'(push_nbytes); i++) begin
          if (bytes_q[mrg_tid_q].size() == 0 || bytes_q[mrg_tid_q][0] != {1'b0, push_data[8*i+:8]}) begin
            $display("ingress: stream %0d byte %0d of a queue write is wrong", mrg_tid_q, i);
            merge_error_q <= 1'b1;
          end
          if (bytes_q[mrg_tid_q].size() != 0) void'(bytes_q[mrg_tid_q].pop_front());
        end
        if (push_final) begin
          if (bytes_q[mrg_tid_q].size() == 0 || bytes_q[mrg_tid_q][0] != END_MARK) begin
            $display("ingress: final queue write of stream %0d is not at the instance end", mrg_tid_q);
            merge_error_q <= 1'b1;
          end
          if (bytes_q[mrg_tid_q].size() != 0) void'(bytes_q[mrg_tid_q].pop_front());
        end
      end

      // port
      if (take) begin
        for (int i = 0; i < 8; i++) begin
          if (s_axis_tkeep[i]) bytes_q[s_axis_tid].push_back({1'b0, s_axis_tdata[8*i+:8]});
        end
        if (s_axis_tlast) bytes_q[s_axis_tid].push_back(END_MARK);
      end

      // abort and drop state
      for (int s = 0; s < 16; s++) begin
        if (abort_hit[s]) begin
          bytes_q[s].delete();
          entries_q[s].delete();
          drop_q[s] <= 1'b1;
        end else if (release_hit[s]) begin
          drop_q[s] <= 1'b0;
        end
      end
    end
  end

  a_byte_order :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_error_q)
  else $error("queue write out of byte order");

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_error_q)
  else $error("queue read out of write order");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !full_error_q)
  else $error("queue written while it holds 8 entries");

  a_queue_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_check_q |-> ing_queue_rdata == read_expect_q)
  else $error("queue read data differs from the entry written");

endmodule

bind sd_ingress sd_ingress_order_checker u_sd_ingress_order_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tdata     (s_axis_tdata),
    .s_axis_tkeep     (s_axis_tkeep),
    .s_axis_tid       (s_axis_tid),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .reg_abort_valid  (reg_abort_valid),
    .reg_abort_mask   (reg_abort_mask),
    .reg_release_valid(reg_release_valid),
    .reg_release_mask (reg_release_mask),
    .push             (push),
    .mrg_tid_q        (mrg_tid_q),
    .push_final       (push_final),
    .push_nbytes      (push_nbytes),
    .push_data        (merged[63:0]),
    .iss_rsv_valid    (iss_rsv_valid),
    .iss_rsv_stream   (iss_rsv_stream),
    .ing_head_final   (ing_head_final),
    .ing_head_nbytes  (ing_head_nbytes),
    .ing_queue_rdata  (ing_queue_rdata)
);
