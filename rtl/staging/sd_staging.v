// Staging rings and the top of the staging and dispatch unit. Every stream owns
// a ring of 256 words of 16 bytes in a one-port RAM, written one beat per word
// write with the lower half held from the stream's previous beat. Space is
// reserved at issue in whole words and released up to the oldest live chunk's
// read position. An abort rewinds the write side to the word after the stream's
// last closed chunk.
module sd_staging (
    input wire clk,
    input wire rst_n,

    input wire        lp_out_valid,
    input wire [ 3:0] lp_out_stream,
    input wire [63:0] lp_out_data,
    input wire [ 3:0] lp_out_nbytes,
    input wire        lp_out_final,
    input wire [47:0] lp_out_base,
    input wire        lp_out_open,
    input wire [ 2:0] lp_out_open_pos,
    input wire        lp_out_cut,
    input wire [ 2:0] lp_out_cut_pos,
    input wire [ 1:0] lp_out_cut_reason,
    input wire [16:0] lp_out_cut_len,
    input wire        lp_out_end,
    input wire [16:0] lp_out_end_len,

    input  wire        iss_rsv_valid,
    input  wire [ 3:0] iss_rsv_stream,
    input  wire        iss_rsv_final,
    input  wire        iss_rsv_empty,
    output reg  [15:0] stg_room,
    output wire        dsp_tag_room,
    output wire [15:0] dsp_hold,

    input wire        reg_abort_valid,
    input wire [15:0] reg_abort_mask,
    input wire [79:0] ing_inst_pending,

    output wire         dsp_blk_valid,
    output wire [  3:0] dsp_blk_slot,
    output wire [511:0] dsp_blk_data,
    output wire         dsp_blk_first,
    output wire         dsp_blk_last,
    output wire [  5:0] dsp_blk_tag,
    output wire [ 15:0] dsp_slot_kill,
    input  wire [ 15:0] sha_buf_empty,
    input  wire [ 15:0] sha_blk_start,
    input  wire [ 15:0] sha_slot_done,

    output wire        dsp_app0_valid,
    output wire [ 5:0] dsp_app0_tag,
    output wire [ 3:0] dsp_app0_stream,
    output wire [ 1:0] dsp_app0_kind,
    output wire [47:0] dsp_app0_offset,
    output wire [ 7:0] dsp_app0_count,
    output wire        dsp_app1_valid,
    output wire [ 5:0] dsp_app1_tag,
    output wire [ 3:0] dsp_app1_stream,
    output wire [ 1:0] dsp_app1_kind,
    output wire [47:0] dsp_app1_offset,
    output wire [ 7:0] dsp_app1_count,
    output wire        dsp_close0_valid,
    output wire [ 5:0] dsp_close0_tag,
    output wire [16:0] dsp_close0_len,
    output wire [ 1:0] dsp_close0_reason,
    output wire        dsp_close1_valid,
    output wire [ 5:0] dsp_close1_tag,
    output wire [16:0] dsp_close1_len,
    output wire [ 1:0] dsp_close1_reason,
    output wire        dsp_drop_valid,
    output wire [ 5:0] dsp_drop_tag,
    input  wire        rec_free_valid,
    input  wire [ 5:0] rec_free_tag,

    output wire stg_idle,
    output wire dsp_idle
);

  // The shared include also holds constants of the other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NSTREAM = SD_NUM_STREAMS;
  localparam integer PTR_W = SD_RING_PTR_W;
  localparam integer HALF_W = SD_RING_PTR_W - 3;
  localparam integer WORD_W = SD_RING_PTR_W - 4;

  localparam [HALF_W-1:0] HALF_ONE = {{(HALF_W - 1) {1'b0}}, 1'b1};
  localparam [WORD_W-1:0] WORD_ZERO = {WORD_W{1'b0}};

  integer s;

  // loop exit stage
  reg s1_valid_q;
  reg [SD_STREAM_W-1:0] s1_stream_q;
  reg [SD_BEAT_W-1:0] s1_data_q;
  reg [SD_NBYTES_W-1:0] s1_nbytes_q;
  reg s1_final_q;
  reg [SD_OFFSET_W-1:0] s1_base_q;
  reg s1_open_q;
  reg [2:0] s1_open_pos_q;
  reg s1_cut_q;
  reg [2:0] s1_cut_pos_q;
  reg [1:0] s1_cut_reason_q;
  reg [SD_LEN_W-1:0] s1_cut_len_q;
  reg s1_end_q;
  reg [SD_LEN_W-1:0] s1_end_len_q;

  // The abort token trails the abort by a cycle, behind a beat that left the
  // loop earlier and is kept.
  reg tok_valid_q;
  reg [NSTREAM-1:0] tok_mask_q;
  reg [SD_INST_W*NSTREAM-1:0] tok_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_stream_q <= {SD_STREAM_W{1'b0}};
      s1_nbytes_q <= {SD_NBYTES_W{1'b0}};
      s1_final_q <= 1'b0;
      s1_base_q <= {SD_OFFSET_W{1'b0}};
      s1_open_q <= 1'b0;
      s1_open_pos_q <= 3'd0;
      s1_cut_q <= 1'b0;
      s1_cut_pos_q <= 3'd0;
      s1_cut_reason_q <= SD_REASON_NONE;
      s1_cut_len_q <= {SD_LEN_W{1'b0}};
      s1_end_q <= 1'b0;
      s1_end_len_q <= {SD_LEN_W{1'b0}};
      tok_valid_q <= 1'b0;
      tok_mask_q <= {NSTREAM{1'b0}};
      tok_count_q <= {(SD_INST_W * NSTREAM) {1'b0}};
    end else begin
      // A beat at the loop output in an abort cycle still belongs to the loop.
      s1_valid_q <= lp_out_valid && !(reg_abort_valid && reg_abort_mask[lp_out_stream]);
      if (lp_out_valid) begin
        s1_stream_q <= lp_out_stream;
        s1_nbytes_q <= lp_out_nbytes;
        s1_final_q <= lp_out_final;
        s1_base_q <= lp_out_base;
        s1_open_q <= lp_out_open;
        s1_open_pos_q <= lp_out_open_pos;
        s1_cut_q <= lp_out_cut;
        s1_cut_pos_q <= lp_out_cut_pos;
        s1_cut_reason_q <= lp_out_cut_reason;
        s1_cut_len_q <= lp_out_cut_len;
        s1_end_q <= lp_out_end;
        s1_end_len_q <= lp_out_end_len;
      end
      tok_valid_q <= reg_abort_valid;
      tok_mask_q  <= reg_abort_valid ? reg_abort_mask : {NSTREAM{1'b0}};
      if (reg_abort_valid) begin
        tok_count_q <= ing_inst_pending;
      end
    end
  end

  always @(posedge clk) begin
    if (lp_out_valid) begin
      s1_data_q <= lp_out_data;
    end
  end

  // ring pointers, halves and words
  reg [HALF_W-1:0] wr_q[0:NSTREAM-1];
  reg [HALF_W-1:0] rsv_q[0:NSTREAM-1];
  reg [WORD_W-1:0] rel_q[0:NSTREAM-1];
  reg [PTR_W-1:0] last_end_q[0:NSTREAM-1];
  reg [SD_BEAT_W-1:0] held_q[0:NSTREAM-1];

  wire [NSTREAM-1:0] dsp_live;
  wire dsp_rel_valid;
  wire [SD_STREAM_W-1:0] dsp_rel_stream;
  wire [WORD_W-1:0] dsp_rel_word;
  wire dsp_rd_valid;
  wire [SD_STREAM_W-1:0] dsp_rd_stream;
  wire [SD_RING_AW-1:0] dsp_rd_addr;

  wire [HALF_W-1:0] s1_wr = wr_q[s1_stream_q];
  wire s1_write = s1_valid_q && s1_nbytes_q != {SD_NBYTES_W{1'b0}};
  wire [PTR_W-1:0] s1_ring = {s1_wr, 3'b000};
  wire [PTR_W-1:0] s1_cut_ring = s1_ring + {{(PTR_W - 3) {1'b0}}, s1_cut_pos_q} + 13'd1;
  wire [PTR_W-1:0] s1_end_ring = s1_ring + {{(PTR_W - 4) {1'b0}}, s1_nbytes_q};

  reg [HALF_W-1:0] wr_d[0:NSTREAM-1];
  reg [HALF_W-1:0] rsv_d[0:NSTREAM-1];
  reg [WORD_W-1:0] rel_d[0:NSTREAM-1];
  reg [PTR_W-1:0] last_end_d[0:NSTREAM-1];
  reg [WORD_W-1:0] rewind_word;
  reg [WORD_W-1:0] rsv_words;
  reg [WORD_W-1:0] used_words;
  reg [NSTREAM-1:0] room_d;
  reg [NSTREAM-1:0] stream_busy;

  always @* begin
    for (s = 0; s < NSTREAM; s = s + 1) begin
      wr_d[s] = wr_q[s];
      rsv_d[s] = rsv_q[s];
      rel_d[s] = rel_q[s];
      last_end_d[s] = last_end_q[s];

      // beat written, end of the last closed chunk
      if (s1_valid_q && s1_stream_q == s[SD_STREAM_W-1:0]) begin
        if (s1_write) begin
          wr_d[s] = wr_q[s] + HALF_ONE;
        end
        if (s1_end_q) begin
          last_end_d[s] = s1_end_ring;
        end else if (s1_cut_q) begin
          last_end_d[s] = s1_cut_ring;
        end
      end

      if (iss_rsv_valid && !iss_rsv_empty && iss_rsv_stream == s[SD_STREAM_W-1:0]) begin
        rsv_d[s] = rsv_q[s] + HALF_ONE;
      end

      // With no live chunk everything below the write word is free.
      if (!dsp_live[s]) begin
        rel_d[s] = wr_q[s][HALF_W-1:1];
      end else if (dsp_rel_valid && dsp_rel_stream == s[SD_STREAM_W-1:0]) begin
        rel_d[s] = dsp_rel_word;
      end

      // The rewind rounds up to a whole word, so the next full-word write
      // never lands on the tail of a closed chunk that is still unread.
      rewind_word = last_end_q[s][PTR_W-1:4] + {WORD_ZERO[WORD_W-1:1], last_end_q[s][3:0] != 4'd0};
      if (tok_mask_q[s]) begin
        wr_d[s]  = {rewind_word, 1'b0};
        rsv_d[s] = {rewind_word, 1'b0};
        if (!dsp_live[s]) begin
          rel_d[s] = rewind_word;
        end else begin
          rel_d[s] = rel_q[s];
        end
      end

      // A half that starts a word needs the whole word free, as the write has
      // no mask.
      rsv_words = rsv_d[s][HALF_W-1:1] + {WORD_ZERO[WORD_W-1:1], rsv_d[s][0]};
      used_words = rsv_words - rel_d[s];
      room_d[s] = rsv_d[s][0] || !used_words[WORD_W-1];
      stream_busy[s] = rsv_q[s] != wr_q[s];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_room <= {NSTREAM{1'b0}};
      for (s = 0; s < NSTREAM; s = s + 1) begin
        wr_q[s] <= {HALF_W{1'b0}};
        rsv_q[s] <= {HALF_W{1'b0}};
        rel_q[s] <= {WORD_W{1'b0}};
        last_end_q[s] <= {PTR_W{1'b0}};
      end
    end else begin
      stg_room <= room_d;
      for (s = 0; s < NSTREAM; s = s + 1) begin
        wr_q[s] <= wr_d[s];
        rsv_q[s] <= rsv_d[s];
        rel_q[s] <= rel_d[s];
        last_end_q[s] <= last_end_d[s];
      end
    end
  end

  // A beat that starts a word fills both halves with itself, the upper half
  // being rewritten by the next beat together with this one.
  always @(posedge clk) begin
    if (s1_write) begin
      held_q[s1_stream_q] <= s1_data_q;
    end
  end

  wire [SD_RING_WORD_W-1:0] ring_wdata = {s1_data_q, s1_wr[0] ? held_q[s1_stream_q] : s1_data_q};
  wire stg_rd_ready = !(s1_write && s1_stream_q == dsp_rd_stream);

  // ring RAMs, builder reads retry
  wire [SD_RING_WORD_W-1:0] ring_rdata[0:NSTREAM-1];
  genvar ring;
  generate
    for (ring = 0; ring < NSTREAM; ring = ring + 1) begin : g_ring
      localparam [SD_STREAM_W-1:0] RING_ID = ring;
      wire ring_we = s1_write && s1_stream_q == RING_ID;
      wire ring_re = dsp_rd_valid && dsp_rd_stream == RING_ID && !ring_we;
      sd_ram_1p #(
          .WIDTH (SD_RING_WORD_W),
          .DEPTH (SD_RING_WORDS),
          .ADDR_W(SD_RING_AW)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ring_we || ring_re),
          .ram_we   (ring_we),
          .ram_addr (ring_we ? s1_wr[HALF_W-2:1] : dsp_rd_addr),
          .ram_wdata(ring_wdata),
          .ram_rdata(ring_rdata[ring])
      );
    end
  endgenerate

  reg [SD_STREAM_W-1:0] rd_stream_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stream_q <= {SD_STREAM_W{1'b0}};
    end else if (dsp_rd_valid) begin
      rd_stream_q <= dsp_rd_stream;
    end
  end
  wire [SD_RING_WORD_W-1:0] stg_rd_data = ring_rdata[rd_stream_q];

  // write positions for the builder
  wire [ PTR_W*NSTREAM-1:0] stg_wr_byte;
  genvar stream;
  generate
    for (stream = 0; stream < NSTREAM; stream = stream + 1) begin : g_wr_byte
      assign stg_wr_byte[PTR_W*stream+:PTR_W] = {wr_q[stream], 3'b000};
    end
  endgenerate

  sd_dispatch u_dispatch (
      .clk              (clk),
      .rst_n            (rst_n),
      .stg_s1_valid     (s1_valid_q),
      .stg_s1_stream    (s1_stream_q),
      .stg_s1_nbytes    (s1_nbytes_q),
      .stg_s1_final     (s1_final_q),
      .stg_s1_base      (s1_base_q),
      .stg_s1_open      (s1_open_q),
      .stg_s1_open_pos  (s1_open_pos_q),
      .stg_s1_cut       (s1_cut_q),
      .stg_s1_cut_pos   (s1_cut_pos_q),
      .stg_s1_cut_reason(s1_cut_reason_q),
      .stg_s1_cut_len   (s1_cut_len_q),
      .stg_s1_end       (s1_end_q),
      .stg_s1_end_len   (s1_end_len_q),
      .stg_s1_ring      (s1_ring),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .stg_tok_valid    (tok_valid_q),
      .stg_tok_mask     (tok_mask_q),
      .stg_tok_count    (tok_count_q),
      .iss_rsv_valid    (iss_rsv_valid),
      .iss_rsv_stream   (iss_rsv_stream),
      .iss_rsv_final    (iss_rsv_final),
      .dsp_tag_room     (dsp_tag_room),
      .dsp_hold         (dsp_hold),
      .stg_wr_byte      (stg_wr_byte),
      .dsp_live         (dsp_live),
      .dsp_rel_valid    (dsp_rel_valid),
      .dsp_rel_stream   (dsp_rel_stream),
      .dsp_rel_word     (dsp_rel_word),
      .dsp_rd_valid     (dsp_rd_valid),
      .dsp_rd_stream    (dsp_rd_stream),
      .dsp_rd_addr      (dsp_rd_addr),
      .stg_rd_ready     (stg_rd_ready),
      .stg_rd_data      (stg_rd_data),
      .dsp_blk_valid    (dsp_blk_valid),
      .dsp_blk_slot     (dsp_blk_slot),
      .dsp_blk_data     (dsp_blk_data),
      .dsp_blk_first    (dsp_blk_first),
      .dsp_blk_last     (dsp_blk_last),
      .dsp_blk_tag      (dsp_blk_tag),
      .dsp_slot_kill    (dsp_slot_kill),
      .sha_buf_empty    (sha_buf_empty),
      .sha_blk_start    (sha_blk_start),
      .sha_slot_done    (sha_slot_done),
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

  assign stg_idle = !s1_valid_q && !tok_valid_q && stream_busy == {NSTREAM{1'b0}};

endmodule
