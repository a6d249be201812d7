// Queue order per stream, from the queue writes to the scheduler reads
module sd_fv_ingress_queue (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_abort_valid,
    input wire [15:0] reg_abort_mask,
    input wire        pick_valid,
    input wire [ 3:0] pick_stream,
    input wire        pick_entry
);

  localparam integer COUNT_W = 5;

  // Picks are registered into the pop, as in the issue scheduler. A stream is
  // picked only with a queued beat, never while it is aborted and never in the
  // cycle of its own pop, which the issue gap covers with room to spare.
  reg        iss_rsv_valid;
  reg [ 3:0] iss_rsv_stream;
  reg [ 3:0] iss_rsv_nbytes;
  reg        iss_rsv_final;

  wire        s_axis_tready;
  wire [15:0] ing_queue_ready;
  wire [15:0] ing_head_final;
  wire [63:0] ing_head_nbytes;
  wire [63:0] ing_queue_rdata;
  wire        ing_idle;
  wire [15:0] ing_open;
  wire [15:0] ing_drop;
  wire [79:0] ing_inst_pending;
  wire [ 3:0] ing_cnt_bytes;

  // The port side is cut off in the proof script, so the merge stage offers
  // any beat to any stream in any cycle.
  sd_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tdata     (64'd0),
      .s_axis_tkeep     (8'd0),
      .s_axis_tid       (4'd0),
      .s_axis_tlast     (1'b0),
      .s_axis_tvalid    (1'b0),
      .s_axis_tready    (s_axis_tready),
      .reg_enable       (1'b0),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .reg_release_valid(1'b0),
      .reg_release_mask (16'd0),
      .lp_out_valid     (1'b0),
      .lp_out_stream    (4'd0),
      .lp_out_final     (1'b0),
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_rsv_valid <= 1'b0;
    end else begin
      iss_rsv_valid <= pick_valid;
    end
  end

  always @(posedge clk) begin
    iss_rsv_stream <= pick_stream;
    iss_rsv_nbytes <= ing_head_nbytes[{pick_stream, 2'b00}+:4];
    iss_rsv_final  <= ing_head_final[pick_stream];
  end

  always @* begin
    if (live && pick_valid) begin
      assume (ing_queue_ready[pick_stream]);
      assume (!(reg_abort_valid && reg_abort_mask[pick_stream]));
      assume (!(iss_rsv_valid && iss_rsv_stream == pick_stream));
    end
  end

  // entries of the watched stream written and popped since the last abort
  wire abort_hit = reg_abort_valid && reg_abort_mask[watch];
  wire push = u_ingress.push && u_ingress.mrg_tid_q == watch && !abort_hit;
  wire pop = iss_rsv_valid && iss_rsv_stream == watch && !abort_hit;

  reg [COUNT_W-1:0] pushed_q;
  reg [COUNT_W-1:0] popped_q;
  reg armed_q;
  reg [COUNT_W-1:0] entry_index_q;
  reg [63:0] entry_data_q;
  reg [3:0] entry_nbytes_q;
  reg entry_final_q;
  reg [6:0] entry_addr_q;
  reg read_valid_q;
  reg abort_seen_q;

  // The counts wrap, so they are only compared as differences.
  wire [COUNT_W-1:0] waiting = pushed_q - popped_q;
  wire [COUNT_W-1:0] entry_rank = entry_index_q - popped_q;
  wire entry_out = pop && armed_q && entry_rank == {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= {COUNT_W{1'b0}};
      popped_q <= {COUNT_W{1'b0}};
      armed_q <= 1'b0;
      read_valid_q <= 1'b0;
      abort_seen_q <= 1'b0;
    end else begin
      read_valid_q <= entry_out;
      abort_seen_q <= abort_hit;
      if (abort_hit) begin
        pushed_q <= {COUNT_W{1'b0}};
        popped_q <= {COUNT_W{1'b0}};
        armed_q <= 1'b0;
      end else begin
        if (push) begin
          pushed_q <= pushed_q + 1'b1;
          if (!armed_q && pick_entry) begin
            armed_q <= 1'b1;
            entry_index_q <= pushed_q;
            entry_data_q <= u_ingress.merged[63:0];
            entry_nbytes_q <= u_ingress.push_nbytes;
            entry_final_q <= u_ingress.push_final;
            entry_addr_q <= u_ingress.push_addr;
          end
        end
        if (pop) popped_q <= popped_q + 1'b1;
        if (entry_out) armed_q <= 1'b0;
      end
    end
  end

  // no overflow or underflow, and the watched entry leaves whole and in turn
  always @* begin
    if (live) begin
      if (push) assert (waiting < 5'd8);
      if (pop) assert (waiting != 5'd0);
      if (entry_out) begin
        assert (iss_rsv_nbytes == entry_nbytes_q);
        assert (iss_rsv_final == entry_final_q);
      end
      if (read_valid_q) assert (ing_queue_rdata == entry_data_q);
    end
  end

  // Induction strengthening. Every queue keeps its pointers and occupancy in
  // step, the shadow count matches the watched queue, a pending pop reads an
  // entry that is not being written, and the watched entry sits in its slot
  // until it is popped.
  wire [3:0] occupancy = u_ingress.occupancy_q[watch];
  wire [2:0] read_ptr = u_ingress.read_ptr_q[watch];
  wire [2:0] write_ptr = u_ingress.write_ptr_q[watch];
  wire write_pending = u_ingress.wr_valid_q && u_ingress.wr_addr_q[6:3] == watch && !abort_seen_q;
  wire [6:0] head_addr = {iss_rsv_stream, u_ingress.read_ptr_q[iss_rsv_stream]};

  always @* begin : b_strengthen
    integer s;
    if (live) begin
      for (s = 0; s < 16; s = s + 1) begin
        assert (u_ingress.occupancy_q[s] <= 4'd8);
        assert (u_ingress.write_ptr_q[s] == u_ingress.read_ptr_q[s] + u_ingress.occupancy_q[s][2:0]);
      end
      assert (waiting == {1'b0, occupancy});
      if (iss_rsv_valid) begin
        assert (u_ingress.occupancy_q[iss_rsv_stream] != 4'd0);
        assert (iss_rsv_nbytes == u_ingress.entry_nbytes_q[head_addr]);
        assert (iss_rsv_final == u_ingress.entry_final_q[head_addr]);
      end
      if (write_pending) begin
        assert (occupancy != 4'd0);
        assert (u_ingress.wr_addr_q[2:0] == write_ptr - 3'd1);
        if (iss_rsv_valid && iss_rsv_stream == watch) assert (occupancy >= 4'd2);
      end
      if (armed_q) begin
        assert (entry_rank < waiting);
        assert (entry_addr_q == {watch, read_ptr + entry_rank[2:0]});
        assert (u_ingress.entry_nbytes_q[entry_addr_q] == entry_nbytes_q);
        assert (u_ingress.entry_final_q[entry_addr_q] == entry_final_q);
        if (u_ingress.wr_valid_q && u_ingress.wr_addr_q == entry_addr_q) begin
          assert (u_ingress.wr_data_q == entry_data_q);
        end else begin
          assert (u_ingress.u_queue.u_model.mem_q[entry_addr_q] == entry_data_q);
        end
      end
    end
  end

endmodule
