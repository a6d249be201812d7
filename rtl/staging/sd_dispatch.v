// Chunk tags, record nodes, slot grants and abort sequencing. Every beat at the
// loop exit stage turns into nodes in stream order (a chunk at its first byte,
// an END marker at a final beat), each taking a tag reserved at issue, and new
// chunks queue for a hash slot in arrival order. An abort drops the stream's
// open chunk, then appends the ABORT marker while the stream is held at issue.
module sd_dispatch (
    input wire clk,
    input wire rst_n,

    input wire        stg_s1_valid,
    input wire [ 3:0] stg_s1_stream,
    input wire [ 3:0] stg_s1_nbytes,
    input wire        stg_s1_final,
    input wire [47:0] stg_s1_base,
    input wire        stg_s1_open,
    input wire [ 2:0] stg_s1_open_pos,
    input wire        stg_s1_cut,
    input wire [ 2:0] stg_s1_cut_pos,
    input wire [ 1:0] stg_s1_cut_reason,
    input wire [16:0] stg_s1_cut_len,
    input wire        stg_s1_end,
    input wire [16:0] stg_s1_end_len,
    input wire [12:0] stg_s1_ring,

    input wire        reg_abort_valid,
    input wire [15:0] reg_abort_mask,
    input wire        stg_tok_valid,
    input wire [15:0] stg_tok_mask,
    input wire [79:0] stg_tok_count,

    input  wire        iss_rsv_valid,
    input  wire [ 3:0] iss_rsv_stream,
    input  wire        iss_rsv_final,
    output reg         dsp_tag_room,
    output reg  [15:0] dsp_hold,

    input  wire [207:0] stg_wr_byte,
    output reg  [ 15:0] dsp_live,
    output wire         dsp_rel_valid,
    output wire [  3:0] dsp_rel_stream,
    output wire [  8:0] dsp_rel_word,
    output wire         dsp_rd_valid,
    output wire [  3:0] dsp_rd_stream,
    output wire [  7:0] dsp_rd_addr,
    input  wire         stg_rd_ready,
    input  wire [127:0] stg_rd_data,

    output wire         dsp_blk_valid,
    output wire [  3:0] dsp_blk_slot,
    output wire [511:0] dsp_blk_data,
    output wire         dsp_blk_first,
    output wire         dsp_blk_last,
    output wire [  5:0] dsp_blk_tag,
    output reg  [ 15:0] dsp_slot_kill,
    input  wire [ 15:0] sha_buf_empty,
    input  wire [ 15:0] sha_blk_start,
    input  wire [ 15:0] sha_slot_done,

    output reg         dsp_app0_valid,
    output reg  [ 5:0] dsp_app0_tag,
    output reg  [ 3:0] dsp_app0_stream,
    output reg  [ 1:0] dsp_app0_kind,
    output reg  [47:0] dsp_app0_offset,
    output reg  [ 7:0] dsp_app0_count,
    output reg         dsp_app1_valid,
    output reg  [ 5:0] dsp_app1_tag,
    output reg  [ 3:0] dsp_app1_stream,
    output reg  [ 1:0] dsp_app1_kind,
    output reg  [47:0] dsp_app1_offset,
    output reg  [ 7:0] dsp_app1_count,
    output reg         dsp_close0_valid,
    output reg  [ 5:0] dsp_close0_tag,
    output reg  [16:0] dsp_close0_len,
    output reg  [ 1:0] dsp_close0_reason,
    output reg         dsp_close1_valid,
    output reg  [ 5:0] dsp_close1_tag,
    output reg  [16:0] dsp_close1_len,
    output reg  [ 1:0] dsp_close1_reason,
    output reg         dsp_drop_valid,
    output reg  [ 5:0] dsp_drop_tag,
    input  wire        rec_free_valid,
    input  wire [ 5:0] rec_free_tag,

    output wire dsp_idle
);

  // The shared include also holds constants of the other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NSTREAM = SD_NUM_STREAMS;
  localparam integer NTAG = SD_NUM_TAGS;
  localparam integer PTR_W = SD_RING_PTR_W;
  localparam integer SEQ_W = SD_TAG_W + 1;
  localparam integer COUNT_W = SD_TAG_W + 1;
  localparam integer HELD_W = 3;
  localparam integer MARK_DEPTH = 4;
  localparam integer MARK_PTR_W = 2;
  localparam integer MARK_CNT_W = 3;

  localparam [COUNT_W-1:0] COUNT_ONE = 7'd1;
  localparam [COUNT_W-1:0] COUNT_TWO = 7'd2;
  localparam [COUNT_W-1:0] ROOM_TAGS = 7'd4;
  localparam [COUNT_W-1:0] MARKER_TAGS = 7'd5;
  localparam [SEQ_W-1:0] SEQ_ONE = 7'd1;
  localparam [SD_TAG_W-1:0] TAG_ONE = {{(SD_TAG_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [SD_OFFSET_W-1:0] OFFSET_ONE = {{(SD_OFFSET_W - 1) {1'b0}}, 1'b1};
  localparam [HELD_W-1:0] HELD_ONE = 3'd1;
  localparam [HELD_W-1:0] HELD_TWO = 3'd2;
  localparam [MARK_CNT_W-1:0] MARK_CNT_ONE = 3'd1;
  localparam [MARK_PTR_W-1:0] MARK_PTR_ONE = 2'd1;

  integer s;
  integer t;

  // per stream
  reg [NSTREAM-1:0] open_valid_q;
  reg [NSTREAM-1:0] open_granted_q;
  reg [SD_TAG_W-1:0] open_tag_q[0:NSTREAM-1];
  reg [SD_SLOT_W-1:0] open_slot_q[0:NSTREAM-1];
  reg [SEQ_W-1:0] alloc_seq_q[0:NSTREAM-1];
  reg [HELD_W-1:0] held_tags_q[0:NSTREAM-1];
  reg [SD_OFFSET_W-1:0] close_off_q[0:NSTREAM-1];
  reg [NSTREAM-1:0] drop_pend_q;
  reg [MARK_CNT_W-1:0] mark_cnt_q[0:NSTREAM-1];
  reg [MARK_PTR_W-1:0] mark_rd_q[0:NSTREAM-1];
  reg [SD_INST_W-1:0] mark_count_q[0:NSTREAM*MARK_DEPTH-1];

  // per tag
  reg [SD_STREAM_W-1:0] tag_stream_q[0:NTAG-1];
  reg [SEQ_W-1:0] tag_seq_q[0:NTAG-1];
  reg [PTR_W-1:0] tag_start_q[0:NTAG-1];
  reg [PTR_W-1:0] tag_end_q[0:NTAG-1];
  reg [SD_LEN_W-1:0] tag_len_q[0:NTAG-1];
  reg [NTAG-1:0] tag_closed_q;
  reg [NTAG-1:0] tag_queued_q;
  reg [NTAG-1:0] tag_dropped_q;
  reg [NTAG-1:0] tag_free_pend_q;

  // grant queue, its head entry in flops
  reg grant_head_q;
  reg [SD_TAG_W-1:0] grant_tag_q;
  reg [SD_STREAM_W-1:0] grant_stream_q;
  reg [SD_TAG_W-1:0] grant_fifo_q[0:NTAG-1];
  reg [SD_TAG_W-1:0] grant_rd_q;
  reg [SD_TAG_W-1:0] grant_wr_q;
  reg [COUNT_W-1:0] grant_count_q;

  // reserved tags
  reg [COUNT_W-1:0] held_total_q;

  wire [5:0] pool_head0;
  wire [5:0] pool_head1;
  wire [6:0] pool_count;

  wire [SD_NUM_SLOTS-1:0] bld_slot_free;
  wire [SEQ_W*NSTREAM-1:0] bld_rd_seq;
  wire bld_idle;

  wire [NSTREAM-1:0] tok_hit = stg_tok_valid ? stg_tok_mask : {NSTREAM{1'b0}};

  // beat at the loop exit stage
  wire [SD_STREAM_W-1:0] bs = stg_s1_stream;
  wire beat = stg_s1_valid;
  wire chunk_new = beat && stg_s1_open;
  wire end_node = beat && stg_s1_final;
  wire cut_close = beat && stg_s1_cut;
  wire end_close = beat && stg_s1_end;
  wire old_close = cut_close || (end_close && !stg_s1_open);
  wire [SD_TAG_W-1:0] old_tag = open_tag_q[bs];
  wire [SD_TAG_W-1:0] tag_a = pool_head0;
  wire [SD_TAG_W-1:0] tag_b = chunk_new ? pool_head1 : pool_head0;

  wire [PTR_W-1:0] open_ring = stg_s1_ring + {{(PTR_W - 3) {1'b0}}, stg_s1_open_pos};
  wire [PTR_W-1:0] cut_ring = stg_s1_ring + {{(PTR_W - 3) {1'b0}}, stg_s1_cut_pos} + PTR_ONE;
  wire [PTR_W-1:0] end_ring = stg_s1_ring + {{(PTR_W - 4) {1'b0}}, stg_s1_nbytes};
  wire [SD_OFFSET_W-1:0] open_offset = stg_s1_base + {{(SD_OFFSET_W - 3) {1'b0}}, stg_s1_open_pos};
  wire [SD_OFFSET_W-1:0] cut_offset = stg_s1_base + {{(SD_OFFSET_W - 3) {1'b0}}, stg_s1_cut_pos} +
      OFFSET_ONE;
  wire [SD_OFFSET_W-1:0] end_offset = stg_s1_base + {{(SD_OFFSET_W - 4) {1'b0}}, stg_s1_nbytes};
  wire [PTR_W-1:0] old_close_end = cut_close ? cut_ring : end_ring;
  wire [SD_LEN_W-1:0] old_close_len = cut_close ? stg_s1_cut_len : stg_s1_end_len;

  // head of the grant queue
  wire grant_any = grant_head_q;
  wire [SD_TAG_W-1:0] grant_tag = grant_tag_q;
  wire [SD_STREAM_W-1:0] grant_stream = grant_stream_q;
  wire grant_is_open = open_valid_q[grant_stream] && open_tag_q[grant_stream] == grant_tag;
  wire grant_drop = tag_dropped_q[grant_tag] || (tok_hit[grant_stream] && grant_is_open) ||
      (drop_pend_q[grant_stream] && open_tag_q[grant_stream] == grant_tag);
  wire grant_skip = grant_any && grant_drop;
  wire grant_go = grant_any && !grant_drop && (|bld_slot_free);
  wire grant_closing = old_close && bs == grant_stream && grant_is_open;
  wire grant_beat = beat && bs == grant_stream;
  wire grant_stays_open = grant_is_open && !(grant_beat && (old_close || stg_s1_final));
  reg [SD_SLOT_W-1:0] grant_slot;
  always @* begin
    grant_slot = {SD_SLOT_W{1'b0}};
    for (t = SD_NUM_SLOTS - 1; t >= 0; t = t - 1) begin
      if (bld_slot_free[t]) begin
        grant_slot = t[SD_SLOT_W-1:0];
      end
    end
  end

  // drops, one per cycle
  reg [SD_STREAM_W-1:0] drop_stream;
  always @* begin
    drop_stream = {SD_STREAM_W{1'b0}};
    for (s = NSTREAM - 1; s >= 0; s = s - 1) begin
      if (drop_pend_q[s]) begin
        drop_stream = s[SD_STREAM_W-1:0];
      end
    end
  end
  wire drop_go = |drop_pend_q;
  wire [SD_TAG_W-1:0] drop_tag = open_tag_q[drop_stream];

  // ABORT markers
  reg [NSTREAM-1:0] mark_ready;
  reg [NSTREAM-1:0] mark_pending;
  reg [SD_STREAM_W-1:0] mark_stream;
  always @* begin
    mark_stream = {SD_STREAM_W{1'b0}};
    for (s = NSTREAM - 1; s >= 0; s = s - 1) begin
      mark_pending[s] = mark_cnt_q[s] != {MARK_CNT_W{1'b0}};
      mark_ready[s]   = mark_pending[s] && !drop_pend_q[s];
      if (mark_ready[s]) begin
        mark_stream = s[SD_STREAM_W-1:0];
      end
    end
  end
  wire [COUNT_W-1:0] tags_spare = pool_count - held_total_q;
  // A marker leaves four tags for the two issues that tag room may not have
  // counted yet.
  wire mark_go = (|mark_ready) && !end_node && tags_spare >= MARKER_TAGS;
  wire [SD_INST_W-1:0] mark_count = mark_count_q[{mark_stream, mark_rd_q[mark_stream]}];

  // tags taken and returned
  // A tag freed while its dropped chunk still waits in the grant queue goes back
  // to the pool when the queue skips it, so the stale entry never meets a reuse.
  wire [1:0] pool_take = {1'b0, chunk_new} + {1'b0, end_node} + {1'b0, mark_go};
  wire free_defer = rec_free_valid && tag_queued_q[rec_free_tag] &&
      !(grant_skip && grant_tag == rec_free_tag);
  wire pool_put0 = rec_free_valid && !free_defer;
  wire pool_put1 = grant_skip && tag_free_pend_q[grant_tag];

  sd_tag_pool u_pool (
      .clk                (clk),
      .rst_n              (rst_n),
      .dsp_pool_take      (pool_take),
      .dsp_pool_put0_valid(pool_put0),
      .dsp_pool_put0_tag  (rec_free_tag),
      .dsp_pool_put1_valid(pool_put1),
      .dsp_pool_put1_tag  (grant_tag),
      .dsp_pool_head0     (pool_head0),
      .dsp_pool_head1     (pool_head1),
      .dsp_pool_count     (pool_count)
  );

  // tag reservations
  wire iss_keep = iss_rsv_valid && !tok_hit[iss_rsv_stream];
  wire [COUNT_W-1:0] iss_need = !iss_keep ? {COUNT_W{1'b0}} : iss_rsv_final ? COUNT_TWO : COUNT_ONE;
  wire [COUNT_W-1:0] beat_need = !beat ? {COUNT_W{1'b0}} : stg_s1_final ? COUNT_TWO : COUNT_ONE;
  reg [COUNT_W-1:0] tok_return;
  reg [COUNT_W-1:0] tok_return_q;
  always @* begin
    tok_return = {COUNT_W{1'b0}};
    for (s = 0; s < NSTREAM; s = s + 1) begin
      if (tok_hit[s]) begin
        tok_return = tok_return + {{(COUNT_W - HELD_W) {1'b0}}, held_tags_q[s]};
      end
    end
  end
  // An abort's reservations come back a cycle late, which only holds tags longer.
  wire [COUNT_W-1:0] held_total_d = held_total_q + iss_need - beat_need - tok_return_q;
  wire [COUNT_W-1:0] pool_count_d = pool_count + {{(COUNT_W - 1) {1'b0}}, pool_put0} +
      {{(COUNT_W - 1) {1'b0}}, pool_put1} - {{(COUNT_W - 2) {1'b0}}, pool_take};

  // slots to kill
  reg [SD_NUM_SLOTS-1:0] kill;
  always @* begin
    kill = {SD_NUM_SLOTS{1'b0}};
    for (s = 0; s < NSTREAM; s = s + 1) begin
      if (tok_hit[s] && open_valid_q[s] && open_granted_q[s]) begin
        kill[open_slot_q[s]] = 1'b1;
      end
    end
  end

  // A live chunk is one whose final block is not yet built. At an abort we
  // report the count without the dropped chunk, for the rewind.
  always @* begin
    for (s = 0; s < NSTREAM; s = s + 1) begin
      dsp_live[s] = bld_rd_seq[SEQ_W*s+:SEQ_W] !=
          (alloc_seq_q[s] - ((tok_hit[s] && open_valid_q[s]) ? SEQ_ONE : {SEQ_W{1'b0}}));
    end
  end

  // stream state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= {NSTREAM{1'b0}};
      open_granted_q <= {NSTREAM{1'b0}};
      drop_pend_q <= {NSTREAM{1'b0}};
      for (s = 0; s < NSTREAM; s = s + 1) begin
        open_tag_q[s]  <= {SD_TAG_W{1'b0}};
        open_slot_q[s] <= {SD_SLOT_W{1'b0}};
        alloc_seq_q[s] <= {SEQ_W{1'b0}};
        held_tags_q[s] <= {HELD_W{1'b0}};
        close_off_q[s] <= {SD_OFFSET_W{1'b0}};
        mark_cnt_q[s]  <= {MARK_CNT_W{1'b0}};
        mark_rd_q[s]   <= {MARK_PTR_W{1'b0}};
      end
      for (t = 0; t < NSTREAM * MARK_DEPTH; t = t + 1) begin
        mark_count_q[t] <= {SD_INST_W{1'b0}};
      end
    end else begin
      for (s = 0; s < NSTREAM; s = s + 1) begin
        // reservations
        if (tok_hit[s]) begin
          held_tags_q[s] <= {HELD_W{1'b0}};
        end else begin
          held_tags_q[s] <= held_tags_q[s] +
              ((iss_keep && iss_rsv_stream == s[SD_STREAM_W-1:0]) ?
                (iss_rsv_final ? HELD_TWO : HELD_ONE) : {HELD_W{1'b0}}) -
              ((beat && bs == s[SD_STREAM_W-1:0]) ?
                (stg_s1_final ? HELD_TWO : HELD_ONE) : {HELD_W{1'b0}});
        end

        // open chunk
        if (tok_hit[s]) begin
          if (open_valid_q[s]) begin
            drop_pend_q[s] <= 1'b1;
            alloc_seq_q[s] <= alloc_seq_q[s] - SEQ_ONE;
          end
          open_valid_q[s]   <= 1'b0;
          open_granted_q[s] <= 1'b0;
        end else if (beat && bs == s[SD_STREAM_W-1:0]) begin
          if (chunk_new && !end_close) begin
            open_valid_q[s] <= 1'b1;
            open_tag_q[s] <= tag_a;
            open_granted_q[s] <= 1'b0;
          end else if (old_close || stg_s1_final) begin
            open_valid_q[s]   <= 1'b0;
            open_granted_q[s] <= 1'b0;
          end else if (grant_go && grant_stream == s[SD_STREAM_W-1:0] && grant_stays_open) begin
            open_granted_q[s] <= 1'b1;
            open_slot_q[s] <= grant_slot;
          end
          if (chunk_new) begin
            alloc_seq_q[s] <= alloc_seq_q[s] + SEQ_ONE;
          end
        end else if (grant_go && grant_stream == s[SD_STREAM_W-1:0] && grant_stays_open) begin
          open_granted_q[s] <= 1'b1;
          open_slot_q[s] <= grant_slot;
        end

        if (drop_go && drop_stream == s[SD_STREAM_W-1:0]) begin
          drop_pend_q[s] <= 1'b0;
        end

        // ABORT offset
        if (mark_go && mark_stream == s[SD_STREAM_W-1:0]) begin
          close_off_q[s] <= {SD_OFFSET_W{1'b0}};
        end else if (beat && bs == s[SD_STREAM_W-1:0]) begin
          if (stg_s1_final) begin
            close_off_q[s] <= {SD_OFFSET_W{1'b0}};
          end else if (stg_s1_cut) begin
            close_off_q[s] <= cut_offset;
          end
        end

        // waiting ABORT markers
        if (tok_hit[s]) begin
          mark_count_q[{
            s[SD_STREAM_W-1:0], mark_rd_q[s]+mark_cnt_q[s][MARK_PTR_W-1:0]
          }] <= stg_tok_count[SD_INST_W*s+:SD_INST_W];
        end
        if (mark_go && mark_stream == s[SD_STREAM_W-1:0]) begin
          mark_rd_q[s] <= mark_rd_q[s] + MARK_PTR_ONE;
        end
        mark_cnt_q[s] <= mark_cnt_q[s] + (tok_hit[s] ? MARK_CNT_ONE : {MARK_CNT_W{1'b0}}) -
            ((mark_go && mark_stream == s[SD_STREAM_W-1:0]) ? MARK_CNT_ONE : {MARK_CNT_W{1'b0}});
      end
    end
  end

  // tag state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_closed_q <= {NTAG{1'b0}};
      tag_queued_q <= {NTAG{1'b0}};
      tag_dropped_q <= {NTAG{1'b0}};
      tag_free_pend_q <= {NTAG{1'b0}};
    end else begin
      if (chunk_new) begin
        tag_closed_q[tag_a] <= end_close;
        tag_queued_q[tag_a] <= 1'b1;
        tag_dropped_q[tag_a] <= 1'b0;
        tag_free_pend_q[tag_a] <= 1'b0;
      end
      if (old_close) begin
        tag_closed_q[old_tag] <= 1'b1;
      end
      if (drop_go && tag_queued_q[drop_tag] && !(grant_skip && grant_tag == drop_tag)) begin
        tag_dropped_q[drop_tag] <= 1'b1;
      end
      if (free_defer) begin
        tag_free_pend_q[rec_free_tag] <= 1'b1;
      end
      if (grant_go || grant_skip) begin
        tag_queued_q[grant_tag] <= 1'b0;
      end
      if (grant_skip) begin
        tag_dropped_q[grant_tag]   <= 1'b0;
        tag_free_pend_q[grant_tag] <= 1'b0;
      end
    end
  end

  // tag data
  always @(posedge clk) begin
    if (chunk_new) begin
      tag_stream_q[tag_a] <= bs;
      tag_seq_q[tag_a] <= alloc_seq_q[bs];
      tag_start_q[tag_a] <= open_ring;
      tag_end_q[tag_a] <= end_ring;
      tag_len_q[tag_a] <= stg_s1_end_len;
    end
    if (old_close) begin
      tag_end_q[old_tag] <= old_close_end;
      tag_len_q[old_tag] <= old_close_len;
    end
  end

  // grant queue
  wire grant_pop = grant_go || grant_skip;
  wire grant_load = !grant_head_q || grant_pop;
  wire grant_stored = grant_count_q != {COUNT_W{1'b0}};
  wire grant_push = chunk_new && !(grant_load && !grant_stored);
  wire [SD_TAG_W-1:0] grant_next_tag = grant_fifo_q[grant_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_head_q <= 1'b0;
      grant_tag_q <= {SD_TAG_W{1'b0}};
      grant_stream_q <= {SD_STREAM_W{1'b0}};
      grant_rd_q <= {SD_TAG_W{1'b0}};
      grant_wr_q <= {SD_TAG_W{1'b0}};
      grant_count_q <= {COUNT_W{1'b0}};
      held_total_q <= {COUNT_W{1'b0}};
      tok_return_q <= {COUNT_W{1'b0}};
    end else begin
      if (grant_load) begin
        if (grant_stored) begin
          grant_head_q <= 1'b1;
          grant_tag_q <= grant_next_tag;
          grant_stream_q <= tag_stream_q[grant_next_tag];
        end else begin
          grant_head_q <= chunk_new;
          grant_tag_q <= tag_a;
          grant_stream_q <= bs;
        end
      end
      if (grant_push) begin
        grant_wr_q <= grant_wr_q + TAG_ONE;
      end
      if (grant_load && grant_stored) begin
        grant_rd_q <= grant_rd_q + TAG_ONE;
      end
      grant_count_q <= grant_count_q + (grant_push ? COUNT_ONE : {COUNT_W{1'b0}}) -
          ((grant_load && grant_stored) ? COUNT_ONE : {COUNT_W{1'b0}});
      held_total_q <= held_total_d;
      tok_return_q <= tok_return;
    end
  end

  always @(posedge clk) begin
    if (grant_push) begin
      grant_fifo_q[grant_wr_q] <= tag_a;
    end
  end

  // nodes and closes to the record unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_app0_valid <= 1'b0;
      dsp_app0_tag <= {SD_TAG_W{1'b0}};
      dsp_app0_stream <= {SD_STREAM_W{1'b0}};
      dsp_app0_kind <= SD_KIND_CHUNK;
      dsp_app0_offset <= {SD_OFFSET_W{1'b0}};
      dsp_app0_count <= 8'd0;
      dsp_app1_valid <= 1'b0;
      dsp_app1_tag <= {SD_TAG_W{1'b0}};
      dsp_app1_stream <= {SD_STREAM_W{1'b0}};
      dsp_app1_kind <= SD_KIND_END;
      dsp_app1_offset <= {SD_OFFSET_W{1'b0}};
      dsp_app1_count <= 8'd0;
      dsp_close0_valid <= 1'b0;
      dsp_close0_tag <= {SD_TAG_W{1'b0}};
      dsp_close0_len <= {SD_LEN_W{1'b0}};
      dsp_close0_reason <= SD_REASON_NONE;
      dsp_close1_valid <= 1'b0;
      dsp_close1_tag <= {SD_TAG_W{1'b0}};
      dsp_close1_len <= {SD_LEN_W{1'b0}};
      dsp_close1_reason <= SD_REASON_NONE;
      dsp_drop_valid <= 1'b0;
      dsp_drop_tag <= {SD_TAG_W{1'b0}};
    end else begin
      dsp_app0_valid <= chunk_new;
      dsp_app0_tag <= tag_a;
      dsp_app0_stream <= bs;
      dsp_app0_kind <= SD_KIND_CHUNK;
      dsp_app0_offset <= open_offset;
      dsp_app0_count <= 8'd0;

      dsp_app1_valid <= end_node || mark_go;
      dsp_app1_tag <= tag_b;
      dsp_app1_stream <= end_node ? bs : mark_stream;
      dsp_app1_kind <= end_node ? SD_KIND_END : SD_KIND_ABORT;
      dsp_app1_offset <= end_node ? end_offset : close_off_q[mark_stream];
      dsp_app1_count <= end_node ? 8'd0 : {{(8 - SD_INST_W) {1'b0}}, mark_count};

      dsp_close0_valid <= cut_close;
      dsp_close0_tag <= old_tag;
      dsp_close0_len <= stg_s1_cut_len;
      dsp_close0_reason <= stg_s1_cut_reason;

      dsp_close1_valid <= end_close;
      dsp_close1_tag <= stg_s1_open ? tag_a : old_tag;
      dsp_close1_len <= stg_s1_end_len;
      dsp_close1_reason <= SD_REASON_END;

      dsp_drop_valid <= drop_go;
      dsp_drop_tag <= drop_tag;
    end
  end

  // issue and SHA controls
  // Tag room stays low while a marker waits, so the loop drains and app1 frees.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_hold <= {NSTREAM{1'b0}};
      dsp_tag_room <= 1'b0;
      dsp_slot_kill <= {SD_NUM_SLOTS{1'b0}};
    end else begin
      dsp_hold <= (reg_abort_valid ? reg_abort_mask : {NSTREAM{1'b0}}) | tok_hit | drop_pend_q |
          mark_pending;
      dsp_tag_room <= (pool_count_d - held_total_d) >= ROOM_TAGS && !(|mark_pending);
      dsp_slot_kill <= kill;
    end
  end

  // block builder and slot table
  sd_block_builder u_builder (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dsp_grant_valid     (grant_go),
      .dsp_grant_slot      (grant_slot),
      .dsp_grant_tag       (grant_tag),
      .dsp_grant_stream    (grant_stream),
      .dsp_grant_seq       (tag_seq_q[grant_tag]),
      .dsp_grant_start     (tag_start_q[grant_tag]),
      .dsp_grant_closed    (tag_closed_q[grant_tag] || grant_closing),
      .dsp_grant_end       (grant_closing ? old_close_end : tag_end_q[grant_tag]),
      .dsp_grant_len       (grant_closing ? old_close_len : tag_len_q[grant_tag]),
      .dsp_slot_close_valid(old_close && open_granted_q[bs]),
      .dsp_slot_close_slot (open_slot_q[bs]),
      .dsp_slot_close_end  (old_close_end),
      .dsp_slot_close_len  (old_close_len),
      .dsp_kill            (kill),
      .bld_slot_free       (bld_slot_free),
      .bld_rd_seq          (bld_rd_seq),
      .bld_idle            (bld_idle),
      .stg_wr_byte         (stg_wr_byte),
      .dsp_rd_valid        (dsp_rd_valid),
      .dsp_rd_stream       (dsp_rd_stream),
      .dsp_rd_addr         (dsp_rd_addr),
      .stg_rd_ready        (stg_rd_ready),
      .stg_rd_data         (stg_rd_data),
      .dsp_rel_valid       (dsp_rel_valid),
      .dsp_rel_stream      (dsp_rel_stream),
      .dsp_rel_word        (dsp_rel_word),
      .dsp_blk_valid       (dsp_blk_valid),
      .dsp_blk_slot        (dsp_blk_slot),
      .dsp_blk_data        (dsp_blk_data),
      .dsp_blk_first       (dsp_blk_first),
      .dsp_blk_last        (dsp_blk_last),
      .dsp_blk_tag         (dsp_blk_tag),
      .sha_buf_empty       (sha_buf_empty),
      .sha_blk_start       (sha_blk_start),
      .sha_slot_done       (sha_slot_done)
  );

  assign dsp_idle = !stg_tok_valid && !grant_head_q && tok_return_q == {COUNT_W{1'b0}} &&
      drop_pend_q == {NSTREAM{1'b0}} && !(|mark_pending) && held_total_q == {COUNT_W{1'b0}} &&
      pool_count == NTAG[COUNT_W-1:0] && bld_idle;

endmodule
