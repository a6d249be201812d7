// Block builder and hash slot table. We keep one entry per SHA-256 slot with
// the chunk it hashes and pick slots round-robin whose block buffer is empty
// and whose chunk has a whole block staged or is closed. A picked block reads
// up to five ring words back to back, is rotated into place and padded, and is
// written to the slot's buffer four cycles after its last read.
module sd_block_builder (
    input wire clk,
    input wire rst_n,

    input  wire         dsp_grant_valid,
    input  wire [  3:0] dsp_grant_slot,
    input  wire [  5:0] dsp_grant_tag,
    input  wire [  3:0] dsp_grant_stream,
    input  wire [  6:0] dsp_grant_seq,
    input  wire [ 12:0] dsp_grant_start,
    input  wire         dsp_grant_closed,
    input  wire [ 12:0] dsp_grant_end,
    input  wire [ 16:0] dsp_grant_len,
    input  wire         dsp_slot_close_valid,
    input  wire [  3:0] dsp_slot_close_slot,
    input  wire [ 12:0] dsp_slot_close_end,
    input  wire [ 16:0] dsp_slot_close_len,
    input  wire [ 15:0] dsp_kill,
    output wire [ 15:0] bld_slot_free,
    output wire [111:0] bld_rd_seq,
    output wire         bld_idle,

    input  wire [207:0] stg_wr_byte,
    output wire         dsp_rd_valid,
    output wire [  3:0] dsp_rd_stream,
    output wire [  7:0] dsp_rd_addr,
    input  wire         stg_rd_ready,
    input  wire [127:0] stg_rd_data,
    output reg          dsp_rel_valid,
    output reg  [  3:0] dsp_rel_stream,
    output reg  [  8:0] dsp_rel_word,

    output reg          dsp_blk_valid,
    output reg  [  3:0] dsp_blk_slot,
    output reg  [511:0] dsp_blk_data,
    output reg          dsp_blk_first,
    output reg          dsp_blk_last,
    output reg  [  5:0] dsp_blk_tag,
    input  wire [ 15:0] sha_buf_empty,
    input  wire [ 15:0] sha_blk_start,
    input  wire [ 15:0] sha_slot_done
);

  // The shared include also holds constants of the other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NSLOT = SD_NUM_SLOTS;
  localparam integer NSTREAM = SD_NUM_STREAMS;
  localparam integer PTR_W = SD_RING_PTR_W;
  localparam integer WORD_W = SD_RING_PTR_W - 4;
  localparam integer SEQ_W = SD_TAG_W + 1;
  localparam integer FILL_W = 7;
  localparam integer COUNT_W = 3;
  localparam integer COOL_W = 2;
  localparam integer BLOCK_BYTES = SD_BLOCK_W / 8;
  localparam integer READ_WORDS = 5;

  localparam [FILL_W-1:0] FULL_BLOCK = 7'd64;
  localparam [5:0] LAST_DATA_FINAL = 6'd55;
  localparam [PTR_W-1:0] BLOCK_PTR = 13'd64;
  localparam [COUNT_W-1:0] COUNT_ONE = 3'd1;
  localparam [SEQ_W-1:0] SEQ_ONE = 7'd1;
  localparam [COOL_W-1:0] KILL_COOL = 2'd3;
  localparam [NSLOT-1:0] SLOT_ONE = {{(NSLOT - 1) {1'b0}}, 1'b1};

  integer q;
  integer s;

  // slot table
  reg [NSLOT-1:0] slot_valid_q;
  reg [NSLOT-1:0] slot_closed_q;
  reg [NSLOT-1:0] slot_first_q;
  reg [NSLOT-1:0] slot_mark_q;
  reg [NSLOT-1:0] slot_done_q;
  reg [NSLOT-1:0] slot_busy_q;
  reg [NSLOT-1:0] slot_final_q;
  reg [COOL_W-1:0] slot_cool_q[0:NSLOT-1];
  reg [SD_TAG_W-1:0] slot_tag_q[0:NSLOT-1];
  reg [SD_STREAM_W-1:0] slot_stream_q[0:NSLOT-1];
  reg [SEQ_W-1:0] slot_seq_q[0:NSLOT-1];
  reg [PTR_W-1:0] slot_rd_q[0:NSLOT-1];
  reg [PTR_W-1:0] slot_end_q[0:NSLOT-1];
  reg [SD_LEN_W-1:0] slot_len_q[0:NSLOT-1];

  // finals started and built
  reg [SEQ_W-1:0] fin_seq_q[0:NSTREAM-1];
  reg [SEQ_W-1:0] rd_seq_q[0:NSTREAM-1];

  wire [PTR_W-1:0] wr_byte[0:NSTREAM-1];
  genvar stream;
  generate
    for (stream = 0; stream < NSTREAM; stream = stream + 1) begin : g_stream
      assign wr_byte[stream] = stg_wr_byte[PTR_W*stream+:PTR_W];
      assign bld_rd_seq[SEQ_W*stream+:SEQ_W] = rd_seq_q[stream];
    end
  endgenerate

  // eligible slots
  // The block with a chunk's last byte, and any padding block after it, waits
  // until the stream's previous chunk has started its final block, because
  // records leave in cut order. An open chunk takes a block only with a byte
  // staged beyond it, as an empty final beat can still close it there.
  reg [NSLOT-1:0] eligible;
  reg [NSLOT-1:0] slot_free;
  reg [PTR_W-1:0] remain;
  reg [PTR_W-1:0] staged;
  reg tail_block;
  always @* begin
    for (q = 0; q < NSLOT; q = q + 1) begin
      remain = slot_end_q[q] - slot_rd_q[q];
      staged = wr_byte[slot_stream_q[q]] - slot_rd_q[q];
      tail_block = slot_closed_q[q] && (slot_mark_q[q] || remain <= BLOCK_PTR);
      eligible[q] = slot_valid_q[q] && !slot_busy_q[q] && !slot_done_q[q] && sha_buf_empty[q] &&
          !dsp_kill[q] && (slot_closed_q[q] || staged > BLOCK_PTR) &&
          (!tail_block || slot_seq_q[q] == fin_seq_q[slot_stream_q[q]]);
      slot_free[q] = !slot_valid_q[q] && slot_cool_q[q] == {COOL_W{1'b0}};
    end
  end

  // round-robin pick
  reg [NSLOT-1:0] rr_mask_q;
  wire [NSLOT-1:0] eligible_after = eligible & rr_mask_q;
  wire [NSLOT-1:0] request = (|eligible_after) ? eligible_after : eligible;
  wire [NSLOT-1:0] pick_onehot = request & (~request + SLOT_ONE);
  reg [SD_SLOT_W-1:0] pick_slot;
  always @* begin
    pick_slot = {SD_SLOT_W{1'b0}};
    for (q = 0; q < NSLOT; q = q + 1) begin
      if (pick_onehot[q]) begin
        pick_slot = pick_slot | q[SD_SLOT_W-1:0];
      end
    end
  end

  // picked slot waiting for the read port
  reg next_valid_q;
  reg [SD_SLOT_W-1:0] next_slot_q;

  // block being read
  reg job_valid_q;
  reg [SD_SLOT_W-1:0] job_slot_q;
  reg [SD_STREAM_W-1:0] job_stream_q;
  reg [SD_TAG_W-1:0] job_tag_q;
  reg [SEQ_W-1:0] job_seq_q;
  reg [SD_RING_AW-1:0] job_addr_q;
  reg [COUNT_W-1:0] job_left_q;
  reg [COUNT_W-1:0] job_word_q;
  reg [3:0] job_off_q;
  reg [FILL_W-1:0] job_fill_q;
  reg job_marker_q;
  reg job_last_q;
  reg job_first_q;
  reg [SD_LEN_W-1:0] job_len_q;
  reg [PTR_W-1:0] job_rd_new_q;

  wire job_killed = dsp_kill[job_slot_q];
  wire next_killed = dsp_kill[next_slot_q];
  assign dsp_rd_valid  = job_valid_q && !job_killed && job_left_q != {COUNT_W{1'b0}};
  assign dsp_rd_stream = job_stream_q;
  assign dsp_rd_addr   = job_addr_q;
  wire read_go = dsp_rd_valid && stg_rd_ready;
  wire job_done = job_valid_q && !job_killed &&
      (job_left_q == {COUNT_W{1'b0}} || (job_left_q == COUNT_ONE && stg_rd_ready));
  wire job_free = !job_valid_q || job_done || job_killed;
  wire next_take = next_valid_q && !next_killed && job_free;
  wire pick = (!next_valid_q || next_take || next_killed) && (|eligible);

  // block shape of the waiting slot
  wire [PTR_W-1:0] next_rd = slot_rd_q[next_slot_q];
  wire [PTR_W-1:0] next_remain = slot_end_q[next_slot_q] - next_rd;
  wire next_closed = slot_closed_q[next_slot_q];
  wire next_mark = slot_mark_q[next_slot_q];
  wire next_short = next_closed && next_remain[PTR_W-1:6] == 0;
  wire [FILL_W-1:0] next_fill = next_mark ? {FILL_W{1'b0}} :
      next_short ? {1'b0, next_remain[5:0]} : FULL_BLOCK;
  wire next_marker = next_short && !next_mark;
  wire next_fits = next_short && next_remain[5:0] <= LAST_DATA_FINAL;
  wire next_last = next_closed && (next_mark || next_fits);
  wire [FILL_W-1:0] next_span = {3'd0, next_rd[3:0]} + next_fill;
  wire [COUNT_W-1:0] next_words = (next_fill == {FILL_W{1'b0}}) ? {COUNT_W{1'b0}} :
      next_span[FILL_W-1:4] + {2'd0, next_span[3:0] != 4'd0};

  // read the job's words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {NSLOT{1'b0}};
      next_valid_q <= 1'b0;
      next_slot_q <= {SD_SLOT_W{1'b0}};
      job_valid_q <= 1'b0;
      job_slot_q <= {SD_SLOT_W{1'b0}};
      job_stream_q <= {SD_STREAM_W{1'b0}};
      job_tag_q <= {SD_TAG_W{1'b0}};
      job_seq_q <= {SEQ_W{1'b0}};
      job_addr_q <= {SD_RING_AW{1'b0}};
      job_left_q <= {COUNT_W{1'b0}};
      job_word_q <= {COUNT_W{1'b0}};
      job_off_q <= 4'd0;
      job_fill_q <= {FILL_W{1'b0}};
      job_marker_q <= 1'b0;
      job_last_q <= 1'b0;
      job_first_q <= 1'b0;
      job_len_q <= {SD_LEN_W{1'b0}};
      job_rd_new_q <= {PTR_W{1'b0}};
    end else begin
      if (pick) begin
        rr_mask_q   <= ~((pick_onehot << 1) - SLOT_ONE);
        next_slot_q <= pick_slot;
      end
      next_valid_q <= pick || (next_valid_q && !next_take && !next_killed);

      if (next_take) begin
        job_valid_q <= 1'b1;
        job_slot_q <= next_slot_q;
        job_stream_q <= slot_stream_q[next_slot_q];
        job_tag_q <= slot_tag_q[next_slot_q];
        job_seq_q <= slot_seq_q[next_slot_q];
        job_addr_q <= next_rd[PTR_W-2:4];
        job_left_q <= next_words;
        job_word_q <= {COUNT_W{1'b0}};
        job_off_q <= next_rd[3:0];
        job_fill_q <= next_fill;
        job_marker_q <= next_marker;
        job_last_q <= next_last;
        job_first_q <= slot_first_q[next_slot_q];
        job_len_q <= slot_len_q[next_slot_q];
        job_rd_new_q <= next_rd + {{(PTR_W - FILL_W) {1'b0}}, next_fill};
      end else if (job_free) begin
        job_valid_q <= 1'b0;
      end else if (read_go) begin
        job_addr_q <= job_addr_q + 1'b1;
        job_left_q <= job_left_q - COUNT_ONE;
        job_word_q <= job_word_q + COUNT_ONE;
      end
    end
  end

  // gathered ring words
  reg capture_q;
  reg [COUNT_W-1:0] capture_word_q;
  reg [SD_RING_WORD_W-1:0] gather_q[0:READ_WORDS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
      capture_word_q <= {COUNT_W{1'b0}};
    end else begin
      capture_q <= read_go;
      capture_word_q <= job_word_q;
    end
  end

  always @(posedge clk) begin
    if (capture_q) begin
      gather_q[capture_word_q] <= stg_rd_data;
    end
  end

  // wait and form stages
  reg wait_valid_q;
  reg [SD_SLOT_W-1:0] wait_slot_q;
  reg [SD_TAG_W-1:0] wait_tag_q;
  reg [3:0] wait_off_q;
  reg [FILL_W-1:0] wait_fill_q;
  reg wait_marker_q;
  reg wait_last_q;
  reg wait_first_q;
  reg [SD_LEN_W-1:0] wait_len_q;

  reg form_valid_q;
  reg [SD_SLOT_W-1:0] form_slot_q;
  reg [SD_TAG_W-1:0] form_tag_q;
  reg [3:0] form_off_q;
  reg [FILL_W-1:0] form_fill_q;
  reg form_marker_q;
  reg form_last_q;
  reg form_first_q;
  reg [SD_LEN_W-1:0] form_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_slot_q <= {SD_SLOT_W{1'b0}};
      wait_tag_q <= {SD_TAG_W{1'b0}};
      wait_off_q <= 4'd0;
      wait_fill_q <= {FILL_W{1'b0}};
      wait_marker_q <= 1'b0;
      wait_last_q <= 1'b0;
      wait_first_q <= 1'b0;
      wait_len_q <= {SD_LEN_W{1'b0}};
      form_valid_q <= 1'b0;
      form_slot_q <= {SD_SLOT_W{1'b0}};
      form_tag_q <= {SD_TAG_W{1'b0}};
      form_off_q <= 4'd0;
      form_fill_q <= {FILL_W{1'b0}};
      form_marker_q <= 1'b0;
      form_last_q <= 1'b0;
      form_first_q <= 1'b0;
      form_len_q <= {SD_LEN_W{1'b0}};
      dsp_blk_valid <= 1'b0;
      dsp_blk_slot <= {SD_SLOT_W{1'b0}};
      dsp_blk_first <= 1'b0;
      dsp_blk_last <= 1'b0;
      dsp_blk_tag <= {SD_TAG_W{1'b0}};
    end else begin
      wait_valid_q <= job_done;
      wait_slot_q <= job_slot_q;
      wait_tag_q <= job_tag_q;
      wait_off_q <= job_off_q;
      wait_fill_q <= job_fill_q;
      wait_marker_q <= job_marker_q;
      wait_last_q <= job_last_q;
      wait_first_q <= job_first_q;
      wait_len_q <= job_len_q;

      form_valid_q <= wait_valid_q && !dsp_kill[wait_slot_q];
      form_slot_q <= wait_slot_q;
      form_tag_q <= wait_tag_q;
      form_off_q <= wait_off_q;
      form_fill_q <= wait_fill_q;
      form_marker_q <= wait_marker_q;
      form_last_q <= wait_last_q;
      form_first_q <= wait_first_q;
      form_len_q <= wait_len_q;

      dsp_blk_valid <= form_valid_q && !dsp_kill[form_slot_q];
      dsp_blk_slot <= form_slot_q;
      dsp_blk_first <= form_first_q;
      dsp_blk_last <= form_last_q;
      dsp_blk_tag <= form_tag_q;
    end
  end

  // rotate into place
  wire [SD_RING_WORD_W*READ_WORDS-1:0] gather_flat = {
    gather_q[4], gather_q[3], gather_q[2], gather_q[1], gather_q[0]
  };
  wire [SD_LEN_W+2:0] bit_length = {form_len_q, 3'b000};

  // SHA-256 padding
  reg [SD_BLOCK_W-1:0] block_data;
  genvar lane;
  generate
    for (lane = 0; lane < BLOCK_BYTES; lane = lane + 1) begin : g_lane
      localparam [FILL_W-1:0] LANE = lane;
      localparam [9:0] LANE_BIT = 8 * lane;
      always @* begin
        if (LANE < form_fill_q) begin
          block_data[8*lane+:8] = gather_flat[{3'b000, form_off_q, 3'b000}+LANE_BIT+:8];
        end else if (form_marker_q && LANE == form_fill_q) begin
          block_data[8*lane+:8] = 8'h80;
        end else if (form_last_q && lane == BLOCK_BYTES - 3) begin
          block_data[8*lane+:8] = {4'd0, bit_length[SD_LEN_W+2:16]};
        end else if (form_last_q && lane == BLOCK_BYTES - 2) begin
          block_data[8*lane+:8] = bit_length[15:8];
        end else if (form_last_q && lane == BLOCK_BYTES - 1) begin
          block_data[8*lane+:8] = bit_length[7:0];
        end else begin
          block_data[8*lane+:8] = 8'h00;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (form_valid_q) begin
      dsp_blk_data <= block_data;
    end
  end

  // release point
  // When a stream's oldest chunk finishes, the release point moves to the read
  // position of the next chunk if a slot already hashes it.
  reg [NSLOT-1:0] successor_hit;
  reg [PTR_W-1:0] successor_rd;
  always @* begin
    successor_rd = {PTR_W{1'b0}};
    for (q = 0; q < NSLOT; q = q + 1) begin
      successor_hit[q] = slot_valid_q[q] && !dsp_kill[q] && slot_stream_q[q] == job_stream_q &&
          slot_seq_q[q] == job_seq_q + SEQ_ONE;
      if (successor_hit[q]) begin
        successor_rd = successor_rd | slot_rd_q[q];
      end
    end
  end
  wire job_oldest = job_seq_q == rd_seq_q[job_stream_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_rel_valid  <= 1'b0;
      dsp_rel_stream <= {SD_STREAM_W{1'b0}};
      dsp_rel_word   <= {WORD_W{1'b0}};
    end else begin
      dsp_rel_valid <= job_done && job_oldest;
      dsp_rel_stream <= job_stream_q;
      dsp_rel_word <= (job_last_q && (|successor_hit)) ? successor_rd[PTR_W-1:4] :
          job_rd_new_q[PTR_W-1:4];
    end
  end

  // slot control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= {NSLOT{1'b0}};
      slot_closed_q <= {NSLOT{1'b0}};
      slot_first_q  <= {NSLOT{1'b0}};
      slot_mark_q   <= {NSLOT{1'b0}};
      slot_done_q   <= {NSLOT{1'b0}};
      slot_busy_q   <= {NSLOT{1'b0}};
      slot_final_q  <= {NSLOT{1'b0}};
      for (q = 0; q < NSLOT; q = q + 1) begin
        slot_cool_q[q] <= {COOL_W{1'b0}};
      end
    end else begin
      for (q = 0; q < NSLOT; q = q + 1) begin
        if (dsp_kill[q] || sha_slot_done[q]) begin
          slot_valid_q[q] <= 1'b0;
          slot_busy_q[q]  <= 1'b0;
          slot_done_q[q]  <= 1'b0;
          slot_final_q[q] <= 1'b0;
        end else if (dsp_grant_valid && dsp_grant_slot == q[SD_SLOT_W-1:0]) begin
          slot_valid_q[q]  <= 1'b1;
          slot_closed_q[q] <= dsp_grant_closed;
          slot_first_q[q]  <= 1'b1;
          slot_mark_q[q]   <= 1'b0;
          slot_done_q[q]   <= 1'b0;
          slot_busy_q[q]   <= 1'b0;
          slot_final_q[q]  <= 1'b0;
        end else begin
          if (dsp_slot_close_valid && dsp_slot_close_slot == q[SD_SLOT_W-1:0]) begin
            slot_closed_q[q] <= 1'b1;
          end
          if (job_done && job_slot_q == q[SD_SLOT_W-1:0]) begin
            slot_first_q[q] <= 1'b0;
            slot_mark_q[q]  <= slot_mark_q[q] || job_marker_q;
            slot_done_q[q]  <= job_last_q;
          end
          // Busy holds through the write cycle, as sha_buf_empty drops a cycle late.
          if (pick && pick_slot == q[SD_SLOT_W-1:0]) begin
            slot_busy_q[q] <= 1'b1;
          end else if (dsp_blk_valid && dsp_blk_slot == q[SD_SLOT_W-1:0]) begin
            slot_busy_q[q] <= 1'b0;
          end
          if (dsp_blk_valid && dsp_blk_slot == q[SD_SLOT_W-1:0]) begin
            slot_final_q[q] <= dsp_blk_last;
          end else if (sha_blk_start[q]) begin
            slot_final_q[q] <= 1'b0;
          end
        end

        // A killed slot rests until the bank has emptied its buffer.
        if (dsp_kill[q]) begin
          slot_cool_q[q] <= KILL_COOL;
        end else if (slot_cool_q[q] != {COOL_W{1'b0}}) begin
          slot_cool_q[q] <= slot_cool_q[q] - 1'b1;
        end
      end
    end
  end

  // slot data
  always @(posedge clk) begin
    for (q = 0; q < NSLOT; q = q + 1) begin
      if (dsp_grant_valid && dsp_grant_slot == q[SD_SLOT_W-1:0]) begin
        slot_tag_q[q] <= dsp_grant_tag;
        slot_stream_q[q] <= dsp_grant_stream;
        slot_seq_q[q] <= dsp_grant_seq;
        slot_rd_q[q] <= dsp_grant_start;
        slot_end_q[q] <= dsp_grant_end;
        slot_len_q[q] <= dsp_grant_len;
      end else begin
        if (dsp_slot_close_valid && dsp_slot_close_slot == q[SD_SLOT_W-1:0]) begin
          slot_end_q[q] <= dsp_slot_close_end;
          slot_len_q[q] <= dsp_slot_close_len;
        end
        if (job_done && job_slot_q == q[SD_SLOT_W-1:0]) begin
          slot_rd_q[q] <= job_rd_new_q;
        end
      end
    end
  end

  // finals per stream
  reg [NSTREAM-1:0] final_started;
  always @* begin
    final_started = {NSTREAM{1'b0}};
    for (q = 0; q < NSLOT; q = q + 1) begin
      if (sha_blk_start[q] && slot_final_q[q] && slot_valid_q[q]) begin
        final_started[slot_stream_q[q]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NSTREAM; s = s + 1) begin
        fin_seq_q[s] <= {SEQ_W{1'b0}};
        rd_seq_q[s]  <= {SEQ_W{1'b0}};
      end
    end else begin
      for (s = 0; s < NSTREAM; s = s + 1) begin
        if (final_started[s]) begin
          fin_seq_q[s] <= fin_seq_q[s] + SEQ_ONE;
        end
        if (job_done && job_last_q && job_stream_q == s[SD_STREAM_W-1:0]) begin
          rd_seq_q[s] <= rd_seq_q[s] + SEQ_ONE;
        end
      end
    end
  end

  assign bld_slot_free = slot_free;
  assign bld_idle = !next_valid_q && !job_valid_q && !wait_valid_q && !form_valid_q &&
      !dsp_blk_valid && slot_valid_q == {NSLOT{1'b0}} && (&slot_free);

endmodule
