// Grant queue order in dispatch, followed for one chunk chosen by the solver
module sd_fv_grant_order (
    input wire         clk,
    input wire         rst_n,
    input wire         stg_s1_valid,
    input wire [  3:0] stg_s1_stream,
    input wire [  3:0] stg_s1_nbytes,
    input wire         stg_s1_final,
    input wire         stg_s1_open,
    input wire [  2:0] stg_s1_open_pos,
    input wire         stg_s1_cut,
    input wire [  2:0] stg_s1_cut_pos,
    input wire         stg_s1_end,
    input wire         reg_abort_valid,
    input wire [ 15:0] reg_abort_mask,
    input wire         stg_tok_valid,
    input wire [ 15:0] stg_tok_mask,
    input wire         iss_rsv_valid,
    input wire [  3:0] iss_rsv_stream,
    input wire         iss_rsv_final,
    input wire         rec_free_valid,
    input wire [  5:0] rec_free_tag,
    input wire         pick_chunk
);

  localparam integer COUNT_W = 8;

  wire         dsp_tag_room;
  wire [ 15:0] dsp_hold;
  wire [ 15:0] dsp_live;
  wire         dsp_rel_valid;
  wire [  3:0] dsp_rel_stream;
  wire [  8:0] dsp_rel_word;
  wire         dsp_rd_valid;
  wire [  3:0] dsp_rd_stream;
  wire [  7:0] dsp_rd_addr;
  wire         dsp_blk_valid;
  wire [  3:0] dsp_blk_slot;
  wire [511:0] dsp_blk_data;
  wire         dsp_blk_first;
  wire         dsp_blk_last;
  wire [  5:0] dsp_blk_tag;
  wire [ 15:0] dsp_slot_kill;
  wire         dsp_app0_valid;
  wire [  5:0] dsp_app0_tag;
  wire [  3:0] dsp_app0_stream;
  wire [  1:0] dsp_app0_kind;
  wire [ 47:0] dsp_app0_offset;
  wire [  7:0] dsp_app0_count;
  wire         dsp_app1_valid;
  wire [  5:0] dsp_app1_tag;
  wire [  3:0] dsp_app1_stream;
  wire [  1:0] dsp_app1_kind;
  wire [ 47:0] dsp_app1_offset;
  wire [  7:0] dsp_app1_count;
  wire         dsp_close0_valid;
  wire [  5:0] dsp_close0_tag;
  wire [ 16:0] dsp_close0_len;
  wire [  1:0] dsp_close0_reason;
  wire         dsp_close1_valid;
  wire [  5:0] dsp_close1_tag;
  wire [ 16:0] dsp_close1_len;
  wire [  1:0] dsp_close1_reason;
  wire         dsp_drop_valid;
  wire [  5:0] dsp_drop_tag;
  wire         dsp_idle;

  // The builder's free slots are a cut point in the proof script, so a grant
  // may find a slot or not in any cycle.
  sd_dispatch u_dispatch (
      .clk              (clk),
      .rst_n            (rst_n),
      .stg_s1_valid     (stg_s1_valid),
      .stg_s1_stream    (stg_s1_stream),
      .stg_s1_nbytes    (stg_s1_nbytes),
      .stg_s1_final     (stg_s1_final),
      .stg_s1_base      (48'd0),
      .stg_s1_open      (stg_s1_open),
      .stg_s1_open_pos  (stg_s1_open_pos),
      .stg_s1_cut       (stg_s1_cut),
      .stg_s1_cut_pos   (stg_s1_cut_pos),
      .stg_s1_cut_reason(2'd1),
      .stg_s1_cut_len   (17'd0),
      .stg_s1_end       (stg_s1_end),
      .stg_s1_end_len   (17'd0),
      .stg_s1_ring      (13'd0),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .stg_tok_valid    (stg_tok_valid),
      .stg_tok_mask     (stg_tok_mask),
      .stg_tok_count    (80'd0),
      .iss_rsv_valid    (iss_rsv_valid),
      .iss_rsv_stream   (iss_rsv_stream),
      .iss_rsv_final    (iss_rsv_final),
      .dsp_tag_room     (dsp_tag_room),
      .dsp_hold         (dsp_hold),
      .stg_wr_byte      (208'd0),
      .dsp_live         (dsp_live),
      .dsp_rel_valid    (dsp_rel_valid),
      .dsp_rel_stream   (dsp_rel_stream),
      .dsp_rel_word     (dsp_rel_word),
      .dsp_rd_valid     (dsp_rd_valid),
      .dsp_rd_stream    (dsp_rd_stream),
      .dsp_rd_addr      (dsp_rd_addr),
      .stg_rd_ready     (1'b1),
      .stg_rd_data      (128'd0),
      .dsp_blk_valid    (dsp_blk_valid),
      .dsp_blk_slot     (dsp_blk_slot),
      .dsp_blk_data     (dsp_blk_data),
      .dsp_blk_first    (dsp_blk_first),
      .dsp_blk_last     (dsp_blk_last),
      .dsp_blk_tag      (dsp_blk_tag),
      .dsp_slot_kill    (dsp_slot_kill),
      .sha_buf_empty    (16'hFFFF),
      .sha_blk_start    (16'd0),
      .sha_slot_done    (16'd0),
      .dsp_app0_valid   (dsp_app0_valid),
      .dsp_app0_tag     (dsp_app0_tag),
      .dsp_app0_stream  (dsp_app0_stream),
      .dsp_app0_kind    (dsp_app0_kind),
      .dsp_app0_offset  (dsp_app0_offset),
      .dsp_app0_count   (dsp_app0_count),
      .dsp_app1_valid   (dsp_app1_valid),
      .dsp_app1_tag     (dsp_app1_tag),
      .dsp_app1_stream  (dsp_app1_stream),
      .dsp_app1_kind    (dsp_app1_kind),
      .dsp_app1_offset  (dsp_app1_offset),
      .dsp_app1_count   (dsp_app1_count),
      .dsp_close0_valid (dsp_close0_valid),
      .dsp_close0_tag   (dsp_close0_tag),
      .dsp_close0_len   (dsp_close0_len),
      .dsp_close0_reason(dsp_close0_reason),
      .dsp_close1_valid (dsp_close1_valid),
      .dsp_close1_tag   (dsp_close1_tag),
      .dsp_close1_len   (dsp_close1_len),
      .dsp_close1_reason(dsp_close1_reason),
      .dsp_drop_valid   (dsp_drop_valid),
      .dsp_drop_tag     (dsp_drop_tag),
      .rec_free_valid   (rec_free_valid),
      .rec_free_tag     (rec_free_tag),
      .dsp_idle         (dsp_idle)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end
  wire live = started_q && rst_n;

  // chunks queued and taken off the queue, granted or skipped
  wire arrive = u_dispatch.chunk_new;
  wire leave = u_dispatch.grant_go || u_dispatch.grant_skip;
  reg [COUNT_W-1:0] arrived_q;
  reg [COUNT_W-1:0] left_q;
  reg armed_q;
  reg [COUNT_W-1:0] index_q;
  reg [5:0] tag_q;
  reg [63:0] appended_q;

  // The counts wrap, so they are only compared as differences.
  wire [COUNT_W-1:0] waiting = arrived_q - left_q;
  wire [COUNT_W-1:0] place = index_q - left_q;
  wire watched_leaves = leave && armed_q && place == {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin : b_shadow
    if (!rst_n) begin
      arrived_q <= {COUNT_W{1'b0}};
      left_q <= {COUNT_W{1'b0}};
      armed_q <= 1'b0;
      appended_q <= 64'd0;
    end else begin
      if (arrive) arrived_q <= arrived_q + 1'b1;
      if (leave) left_q <= left_q + 1'b1;
      if (arrive && !armed_q && pick_chunk) begin
        armed_q <= 1'b1;
        index_q <= arrived_q;
        tag_q <= u_dispatch.tag_a;
      end
      if (watched_leaves) armed_q <= 1'b0;
      if (rec_free_valid) appended_q[rec_free_tag] <= 1'b0;
      if (dsp_app0_valid) appended_q[dsp_app0_tag] <= 1'b1;
      if (dsp_app1_valid) appended_q[dsp_app1_tag] <= 1'b1;
    end
  end

  // Environment. Issue reserves the tags that a beat takes, the record unit
  // frees only appended tags, and no more chunks wait than there are tags.
  always @* begin
    if (live) begin
      assume ({5'd0, u_dispatch.pool_take} <= u_dispatch.pool_count);
      if (rec_free_valid) assume (appended_q[rec_free_tag]);
      if (arrive && !leave) assume (waiting < 8'd64);
    end
  end

  // the watched chunk leaves the queue in its turn
  always @* begin
    if (live) begin
      if (leave) assert (waiting != {COUNT_W{1'b0}});
      if (watched_leaves) assert (u_dispatch.grant_tag == tag_q);
    end
  end

  // Induction strengthening. The head register and the FIFO hold exactly the
  // waiting chunks, and the watched chunk sits at its place among them.
  wire [6:0] stored = u_dispatch.grant_count_q;
  wire [5:0] read_ptr = u_dispatch.grant_rd_q;
  wire [5:0] fifo_addr = read_ptr + place[5:0] - 6'd1;
  always @* begin
    if (live) begin
      assert (stored <= 7'd64);
      assert (u_dispatch.grant_wr_q == read_ptr + stored[5:0]);
      assert (waiting == {1'b0, stored} + {7'd0, u_dispatch.grant_head_q});
      if (!u_dispatch.grant_head_q) assert (stored == 7'd0);
      if (armed_q) begin
        assert (place < waiting);
        if (place == {COUNT_W{1'b0}}) begin
          assert (u_dispatch.grant_head_q && u_dispatch.grant_tag_q == tag_q);
        end else begin
          assert (place <= {1'b0, stored});
          assert (u_dispatch.grant_fifo_q[fifo_addr] == tag_q);
        end
      end
    end
  end

endmodule
