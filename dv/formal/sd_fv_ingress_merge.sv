// Byte order from the port to the queue writes, followed for one stream and one byte
module sd_fv_ingress_merge (
    input wire        clk,
    input wire        rst_n,
    input wire [63:0] s_axis_tdata,
    input wire [ 7:0] s_axis_tkeep,
    input wire [ 3:0] s_axis_tid,
    input wire        s_axis_tlast,
    input wire        s_axis_tvalid,
    input wire        reg_enable,
    input wire        reg_abort_valid,
    input wire [15:0] reg_abort_mask,
    input wire        reg_release_valid,
    input wire [15:0] reg_release_mask,
    input wire        lp_out_valid,
    input wire [ 3:0] lp_out_stream,
    input wire        lp_out_final,
    input wire        pick_byte,
    input wire [ 2:0] pick_lane,
    input wire        pick_end
);

  localparam integer COUNT_W = 7;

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

  // The queue-full stall is a cut point in the proof script, so the merge
  // stage may be held in any cycle and no queue has to fill up first.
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
      .iss_rsv_valid    (1'b0),
      .iss_rsv_stream   (4'd0),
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

  // Reduced environment. Beats carry two stream numbers, and each byte has
  // only bit 0 free. The ingress never looks at the data and merges bytes by
  // selecting or ORing whole bytes, so a byte that lands in the wrong place or
  // picks up another one still shows up as a wrong bit 0 for some data.
  always @* begin
    if (live) begin
      assume (s_axis_tid < 4'd2);
      assume ((s_axis_tdata & 64'hFEFE_FEFE_FEFE_FEFE) == 64'd0);
    end
  end

  // stream rules for the watched stream
  wire abort_hit = reg_abort_valid && reg_abort_mask[watch];
  wire release_hit = reg_release_valid && reg_release_mask[watch];
  reg drop_q;
  wire accept = s_axis_tvalid && s_axis_tready && s_axis_tid == watch;
  wire take = accept && !(drop_q && !release_hit) && !abort_hit;
  wire push = u_ingress.push && u_ingress.mrg_tid_q == watch && !abort_hit;

  // kept bytes of the beat and the rank of the picked lane
  reg [3:0] keep_count;
  reg [3:0] pick_rank;
  always @* begin : b_keep
    integer i;
    keep_count = 4'd0;
    pick_rank  = 4'd0;
    for (i = 0; i < 8; i = i + 1) begin
      if (i < pick_lane) pick_rank = pick_rank + {3'd0, s_axis_tkeep[i]};
      keep_count = keep_count + {3'd0, s_axis_tkeep[i]};
    end
  end
  wire [7:0] pick_value = s_axis_tdata[{pick_lane, 3'b000}+:8];

  // bytes and instance ends taken and queued since the last abort
  reg [COUNT_W-1:0] in_bytes_q;
  reg [COUNT_W-1:0] queued_bytes_q;
  reg [COUNT_W-1:0] in_ends_q;
  reg [COUNT_W-1:0] queued_ends_q;
  reg byte_armed_q;
  reg [COUNT_W-1:0] byte_pos_q;
  reg [7:0] byte_value_q;
  reg end_armed_q;
  reg [COUNT_W-1:0] end_index_q;
  reg [COUNT_W-1:0] end_pos_q;

  wire [3:0] push_nbytes = u_ingress.push_nbytes;
  wire push_final = u_ingress.push_final;
  wire [COUNT_W-1:0] push_end = queued_bytes_q + {{(COUNT_W - 4) {1'b0}}, push_nbytes};

  // The counts wrap, so they are only compared as differences.
  wire [COUNT_W-1:0] bytes_ahead = in_bytes_q - queued_bytes_q;
  wire [COUNT_W-1:0] ends_waiting = in_ends_q - queued_ends_q;
  wire [COUNT_W-1:0] byte_rank = byte_pos_q - queued_bytes_q;
  wire [COUNT_W-1:0] end_rank = end_index_q - queued_ends_q;
  wire [COUNT_W-1:0] push_bytes = {{(COUNT_W - 4) {1'b0}}, push_nbytes};
  wire byte_here = byte_armed_q && byte_rank < push_bytes;
  wire end_here = end_armed_q && push_final && end_rank == {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
      in_bytes_q <= {COUNT_W{1'b0}};
      queued_bytes_q <= {COUNT_W{1'b0}};
      in_ends_q <= {COUNT_W{1'b0}};
      queued_ends_q <= {COUNT_W{1'b0}};
      byte_armed_q <= 1'b0;
      end_armed_q <= 1'b0;
    end else begin
      if (abort_hit) begin
        drop_q <= 1'b1;
        in_bytes_q <= {COUNT_W{1'b0}};
        queued_bytes_q <= {COUNT_W{1'b0}};
        in_ends_q <= {COUNT_W{1'b0}};
        queued_ends_q <= {COUNT_W{1'b0}};
        byte_armed_q <= 1'b0;
        end_armed_q <= 1'b0;
      end else begin
        if (release_hit) drop_q <= 1'b0;
        if (take) begin
          in_bytes_q <= in_bytes_q + {{(COUNT_W - 4) {1'b0}}, keep_count};
          if (s_axis_tlast) in_ends_q <= in_ends_q + 1'b1;
          if (!byte_armed_q && pick_byte && s_axis_tkeep[pick_lane]) begin
            byte_armed_q <= 1'b1;
            byte_pos_q <= in_bytes_q + {{(COUNT_W - 4) {1'b0}}, pick_rank};
            byte_value_q <= pick_value;
          end
          if (!end_armed_q && pick_end && s_axis_tlast) begin
            end_armed_q <= 1'b1;
            end_index_q <= in_ends_q;
            end_pos_q <= in_bytes_q + {{(COUNT_W - 4) {1'b0}}, keep_count};
          end
        end
        // a watched byte or end is let go once it is queued
        if (push) begin
          queued_bytes_q <= push_end;
          if (push_final) queued_ends_q <= queued_ends_q + 1'b1;
          if (byte_here) byte_armed_q <= 1'b0;
          if (end_here) end_armed_q <= 1'b0;
        end
      end
    end
  end

  // queue writes: full unless final, never ahead of the input, the watched
  // end exactly at its place and the watched byte in its lane
  always @* begin
    if (live && push) begin
      assert (push_nbytes <= 4'd8);
      assert (push_final || push_nbytes == 4'd8);
      assert (push_bytes <= bytes_ahead);
      if (push_final) assert (ends_waiting != {COUNT_W{1'b0}});
      if (end_here) assert (push_end == end_pos_q);
      if (byte_here) assert (u_ingress.merged[{byte_rank[2:0], 3'b000}+:8] == byte_value_q);
    end
  end

  // Induction strengthening. The bytes and ends taken and not yet queued sit,
  // in order, in the stream's residue or the merge stage holding it, then in
  // the two buffer entries, and the watched byte and end are among them.
  function automatic [3:0] kept(input [7:0] keep);
    integer i;
    begin
      kept = 4'd0;
      for (i = 0; i < 8; i = i + 1) kept = kept + {3'd0, keep[i]};
    end
  endfunction

  function automatic [7:0] kept_byte(input [63:0] data, input [7:0] keep, input [3:0] index);
    integer i;
    reg [3:0] rank;
    begin
      kept_byte = 8'd0;
      rank = 4'd0;
      for (i = 0; i < 8; i = i + 1) begin
        if (keep[i] && rank == index) kept_byte = data[8*i+:8];
        rank = rank + {3'd0, keep[i]};
      end
    end
  endfunction

  wire in_merge = u_ingress.mrg_valid_q && u_ingress.mrg_live_q && u_ingress.mrg_tid_q == watch;
  wire in_buf0 = u_ingress.buf_valid_q[0] && u_ingress.buf_live_q[0] && u_ingress.buf_tid_q[0] == watch;
  wire in_buf1 = u_ingress.buf_valid_q[1] && u_ingress.buf_live_q[1] && u_ingress.buf_tid_q[1] == watch;
  wire [COUNT_W-1:0] residue_bytes = in_merge ? {COUNT_W{1'b0}} :
      {{(COUNT_W - 3) {1'b0}}, u_ingress.residue_len_q[watch]};
  wire [COUNT_W-1:0] merge_bytes = in_merge ? {{(COUNT_W - 4) {1'b0}}, u_ingress.mrg_total_q} : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] buf0_bytes = in_buf0 ? {{(COUNT_W - 4) {1'b0}}, kept(u_ingress.buf_keep_q[0])} : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] buf1_bytes = in_buf1 ? {{(COUNT_W - 4) {1'b0}}, kept(u_ingress.buf_keep_q[1])} : {COUNT_W{1'b0}};
  wire merge_end = in_merge && u_ingress.mrg_last_q;
  wire buf0_end = in_buf0 && u_ingress.buf_last_q[0];
  wire buf1_end = in_buf1 && u_ingress.buf_last_q[1];
  wire [COUNT_W-1:0] ends_ahead = {{(COUNT_W - 2) {1'b0}}, 2'(merge_end) + 2'(buf0_end) + 2'(buf1_end)};

  // where the watched end and byte are, counted from the queue side
  wire [1:0] ends_before_buf0 = {1'b0, merge_end};
  wire [1:0] ends_before_buf1 = {1'b0, merge_end} + {1'b0, buf0_end};
  wire [COUNT_W-1:0] buf0_start = residue_bytes + merge_bytes;
  wire [COUNT_W-1:0] buf1_start = buf0_start + buf0_bytes;
  wire [COUNT_W-1:0] buf0_rank = byte_rank - buf0_start;
  wire [COUNT_W-1:0] buf1_rank = byte_rank - buf1_start;
  wire [6:0] residue_rank = {byte_rank[3:0], 3'b000};

  always @* begin
    if (live) begin
      assert (!u_ingress.buf_valid_q[1] || u_ingress.buf_valid_q[0]);
      assert (!u_ingress.tready_q || !u_ingress.buf_valid_q[1]);
      assert (u_ingress.mrg_residue_len_q <= u_ingress.mrg_total_q[2:0] || u_ingress.mrg_total_q[3]);
      assert (drop_q == u_ingress.drop_q[watch]);
      assert (bytes_ahead == buf1_start + buf1_bytes);
      assert (ends_waiting == ends_ahead);

      if (end_armed_q) begin
        assert (end_rank < ends_waiting);
        if (merge_end && end_rank == {COUNT_W{1'b0}}) begin
          assert (end_pos_q == queued_bytes_q + merge_bytes);
        end else if (buf0_end && end_rank == {{(COUNT_W - 2) {1'b0}}, ends_before_buf0}) begin
          assert (end_pos_q == queued_bytes_q + buf1_start);
        end else begin
          assert (buf1_end && end_rank == {{(COUNT_W - 2) {1'b0}}, ends_before_buf1});
          assert (end_pos_q == queued_bytes_q + buf1_start + buf1_bytes);
        end
      end

      if (byte_armed_q) begin
        assert (byte_rank < bytes_ahead);
        if (byte_rank < residue_bytes) begin
          assert (u_ingress.residue_data_q[watch][residue_rank+:8] == byte_value_q);
        end else if (byte_rank < merge_bytes) begin
          assert (u_ingress.merged[{byte_rank[3:0], 3'b000}+:8] == byte_value_q);
        end else if (byte_rank < buf1_start) begin
          assert (kept_byte(u_ingress.buf_data_q[0], u_ingress.buf_keep_q[0], buf0_rank[3:0]) == byte_value_q);
        end else begin
          assert (kept_byte(u_ingress.buf_data_q[1], u_ingress.buf_keep_q[1], buf1_rank[3:0]) == byte_value_q);
        end
      end
    end
  end

endmodule
