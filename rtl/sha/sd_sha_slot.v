// One hash slot: block buffer, chaining value, working variables and schedule
module sd_sha_slot (
    clk,
    rst_n,
    sha_buf_we,
    dsp_blk_data,
    dsp_blk_first,
    dsp_blk_last,
    dsp_blk_tag,
    dsp_slot_kill,
    sha_update_valid,
    sha_update_round,
    sha_update_finish,
    sha_update_load,
    sha_new_a,
    sha_new_e,
    sha_new_hkw,
    sha_new_w,
    sha_dig_take,
    sha_dig_release,
    sha_buf_empty,
    sha_blk_start,
    sha_buf_full,
    sha_is_free,
    sha_is_wait,
    sha_is_rounds,
    sha_is_finish,
    sha_is_digest,
    sha_last_block,
    sha_tag,
    sha_round,
    sha_block,
    sha_hash,
    sha_work,
    sha_window,
    sha_hkw
);
  `include "sd_params.vh"

  localparam integer WORD_W = 32;
  localparam integer BLOCK_WORDS = 16;
  localparam integer ROUND_W = 6;
  localparam [ROUND_W-1:0] LAST_ROUND = 6'd63;

  // initial hash value, H7 in the top word
  localparam [SD_DIGEST_W-1:0] SHA_IV = {
    32'h5be0cd19,
    32'h1f83d9ab,
    32'h9b05688c,
    32'h510e527f,
    32'ha54ff53a,
    32'h3c6ef372,
    32'hbb67ae85,
    32'h6a09e667
  };

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] SLOT_FREE = 3'd0;
  localparam [STATE_W-1:0] SLOT_WAIT = 3'd1;
  localparam [STATE_W-1:0] SLOT_ROUNDS = 3'd2;
  localparam [STATE_W-1:0] SLOT_FINISH = 3'd3;
  localparam [STATE_W-1:0] SLOT_DIGEST = 3'd4;
  localparam [STATE_W-1:0] SLOT_SENT = 3'd5;

  input wire clk;
  input wire rst_n;

  input wire sha_buf_we;
  input wire [SD_BLOCK_W-1:0] dsp_blk_data;
  input wire dsp_blk_first;
  input wire dsp_blk_last;
  input wire [SD_TAG_W-1:0] dsp_blk_tag;
  input wire dsp_slot_kill;

  input wire sha_update_valid;
  input wire sha_update_round;
  input wire sha_update_finish;
  input wire sha_update_load;
  input wire [WORD_W-1:0] sha_new_a;
  input wire [WORD_W-1:0] sha_new_e;
  input wire [WORD_W-1:0] sha_new_hkw;
  input wire [WORD_W-1:0] sha_new_w;

  input wire sha_dig_take;
  input wire sha_dig_release;

  output wire sha_buf_empty;
  output wire sha_blk_start;
  output wire sha_buf_full;
  output wire sha_is_free;
  output wire sha_is_wait;
  output wire sha_is_rounds;
  output wire sha_is_finish;
  output wire sha_is_digest;
  output wire sha_last_block;
  output wire [SD_TAG_W-1:0] sha_tag;
  output wire [ROUND_W-1:0] sha_round;
  output wire [SD_BLOCK_W-1:0] sha_block;
  output wire [SD_DIGEST_W-1:0] sha_hash;
  output wire [SD_DIGEST_W-1:0] sha_work;
  output wire [SD_BLOCK_W-1:0] sha_window;
  output wire [WORD_W-1:0] sha_hkw;

  reg [STATE_W-1:0] sha_state_q;
  reg [STATE_W-1:0] sha_state_d;
  reg sha_buf_full_q;
  reg sha_buf_full_d;
  reg sha_buf_last_q;
  reg sha_buf_empty_q;
  reg sha_blk_start_q;
  reg sha_last_q;
  reg [SD_TAG_W-1:0] sha_tag_q;
  reg [ROUND_W-1:0] sha_round_q;

  reg [SD_BLOCK_W-1:0] sha_block_q;
  reg [SD_DIGEST_W-1:0] sha_hash_q;
  reg [SD_DIGEST_W-1:0] sha_work_q;
  reg [SD_BLOCK_W-1:0] sha_window_q;
  reg [WORD_W-1:0] sha_hkw_q;

  wire [SD_BLOCK_W-1:0] sha_block_words;
  wire [SD_DIGEST_W-1:0] sha_feed_sum;
  wire [SD_DIGEST_W-1:0] sha_work_round;

  // A kill also cancels a write or a stage 2 update of the same cycle.
  wire sha_write = sha_buf_we && !dsp_slot_kill;
  wire sha_start = sha_update_valid && sha_update_load && !dsp_slot_kill;
  wire sha_round_last = sha_update_round && (sha_round_q == LAST_ROUND);

  // message words, bytes big-endian
  genvar word;
  generate
    for (word = 0; word < BLOCK_WORDS; word = word + 1) begin : g_word
      assign sha_block_words[WORD_W*word+:WORD_W] = {
        dsp_blk_data[WORD_W*word+:8],
        dsp_blk_data[WORD_W*word+8+:8],
        dsp_blk_data[WORD_W*word+16+:8],
        dsp_blk_data[WORD_W*word+24+:8]
      };
    end
  endgenerate

  // Every slot has its own feed-forward adders, fed straight from its
  // registers. A shared set would put the stage 2 slot select, which fans out
  // to 512 mux bits, in front of the 32-bit adds.
  generate
    for (word = 0; word < SD_DIGEST_W / WORD_W; word = word + 1) begin : g_feed
      assign sha_feed_sum[WORD_W*word+:WORD_W] = sha_hash_q[WORD_W*word+:WORD_W] +
          sha_work_q[WORD_W*word+:WORD_W];
    end
  endgenerate

  // round shift, a and e from stage 2
  assign sha_work_round = {
    sha_work_q[6*WORD_W+:WORD_W],
    sha_work_q[5*WORD_W+:WORD_W],
    sha_work_q[4*WORD_W+:WORD_W],
    sha_new_e,
    sha_work_q[2*WORD_W+:WORD_W],
    sha_work_q[1*WORD_W+:WORD_W],
    sha_work_q[0*WORD_W+:WORD_W],
    sha_new_a
  };

  // next slot state
  always @(*) begin
    sha_state_d = sha_state_q;
    if (dsp_slot_kill) begin
      sha_state_d = SLOT_FREE;
    end else if (sha_update_valid) begin
      if (sha_update_load) begin
        sha_state_d = SLOT_ROUNDS;
      end else if (sha_update_finish) begin
        sha_state_d = sha_last_q ? SLOT_DIGEST : SLOT_WAIT;
      end else if (sha_round_last) begin
        sha_state_d = SLOT_FINISH;
      end
    end else if (sha_dig_release) begin
      sha_state_d = SLOT_FREE;
    end else if (sha_dig_take) begin
      sha_state_d = SLOT_SENT;
    end else if (sha_write && dsp_blk_first && (sha_state_q == SLOT_FREE)) begin
      sha_state_d = SLOT_WAIT;
    end
  end

  always @(*) begin
    sha_buf_full_d = sha_buf_full_q;
    if (dsp_slot_kill) begin
      sha_buf_full_d = 1'b0;
    end else if (sha_write) begin
      sha_buf_full_d = 1'b1;
    end else if (sha_start) begin
      sha_buf_full_d = 1'b0;
    end
  end

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sha_state_q <= SLOT_FREE;
      sha_buf_full_q <= 1'b0;
      sha_buf_last_q <= 1'b0;
      sha_buf_empty_q <= 1'b0;
      sha_blk_start_q <= 1'b0;
      sha_last_q <= 1'b0;
      sha_tag_q <= {SD_TAG_W{1'b0}};
      sha_round_q <= {ROUND_W{1'b0}};
    end else begin
      sha_state_q <= sha_state_d;
      sha_buf_full_q <= sha_buf_full_d;
      sha_buf_empty_q <= !sha_buf_full_d;
      sha_blk_start_q <= sha_start;

      if (sha_write) begin
        sha_buf_last_q <= dsp_blk_last;
      end

      if (sha_write && dsp_blk_first) begin
        sha_tag_q <= dsp_blk_tag;
      end

      if (sha_update_valid && sha_update_load) begin
        sha_last_q  <= sha_buf_last_q;
        sha_round_q <= {ROUND_W{1'b0}};
      end else if (sha_update_valid && sha_update_round) begin
        sha_round_q <= sha_round_q + 1'b1;
      end
    end
  end

  // Data registers carry no reset. The control state never reads them before
  // a first block has loaded them.
  always @(posedge clk) begin
    if (sha_write) begin
      sha_block_q <= sha_block_words;
    end

    if (sha_write && dsp_blk_first) begin
      sha_hash_q <= SHA_IV;
    end else if (sha_update_valid && sha_update_finish) begin
      sha_hash_q <= sha_feed_sum;
    end

    // a block loaded from idle starts from the chaining value as it is
    if (sha_update_valid && sha_update_load) begin
      sha_work_q <= sha_update_finish ? sha_feed_sum : sha_hash_q;
      sha_window_q <= sha_block_q;
      sha_hkw_q <= sha_new_hkw;
    end else if (sha_update_valid && sha_update_round) begin
      sha_work_q <= sha_work_round;
      sha_window_q <= {sha_new_w, sha_window_q[SD_BLOCK_W-1:WORD_W]};
      sha_hkw_q <= sha_new_hkw;
    end
  end

  assign sha_buf_empty = sha_buf_empty_q;
  assign sha_blk_start = sha_blk_start_q;
  assign sha_buf_full = sha_buf_full_q;
  assign sha_is_free = (sha_state_q == SLOT_FREE);
  assign sha_is_wait = (sha_state_q == SLOT_WAIT);
  assign sha_is_rounds = (sha_state_q == SLOT_ROUNDS);
  assign sha_is_finish = (sha_state_q == SLOT_FINISH);
  assign sha_is_digest = (sha_state_q == SLOT_DIGEST);
  assign sha_last_block = sha_last_q;
  assign sha_tag = sha_tag_q;
  assign sha_round = sha_round_q;
  assign sha_block = sha_block_q;
  assign sha_hash = sha_hash_q;
  assign sha_work = sha_work_q;
  assign sha_window = sha_window_q;
  assign sha_hkw = sha_hkw_q;

endmodule
