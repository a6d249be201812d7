// Anchor search over packed beats. Each byte is looked up in its own copy of
// the T table, the eight window hashes of a beat are formed from those words
// and the last 15 of the part, and the first lane that passes the mask and
// lies at least 8 positions after the previous anchor is picked. The beat
// leaves unchanged with the anchor's position, hash and window. All four
// stages hold together while the output is stalled.
module sd_delta_anchor (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] cfg_anchor_mask,
    input  wire         ing_valid,
    output wire         ing_ready,
    input  wire [ 63:0] ing_data,
    input  wire [  3:0] ing_count,
    input  wire [ 16:0] ing_pos,
    input  wire         ing_first,
    input  wire         ing_last,
    input  wire         ing_base,
    input  wire         ing_delta,
    input  wire [  7:0] ing_tag,
    output reg          anc_valid,
    input  wire         anc_ready,
    output reg  [ 63:0] anc_data,
    output reg  [  3:0] anc_count,
    output reg  [ 16:0] anc_pos,
    output reg          anc_first,
    output reg          anc_last,
    output reg          anc_base,
    output reg          anc_delta,
    output reg  [  7:0] anc_tag,
    output reg          anc_hit,
    output reg  [ 15:0] anc_hit_pos,
    output reg  [ 31:0] anc_hit_hash,
    output reg  [127:0] anc_hit_window,
    output wire         anc_idle
);

  `include "sd_delta_params.vh"
  `include "sd_delta_t.vh"

  localparam integer BYTE_W = 8;
  localparam integer LANES = SD_DELTA_BEAT_BYTES;
  localparam integer LANE_W = 3;
  localparam integer T_ENTRIES = 1 << BYTE_W;
  localparam integer HIST = SD_DELTA_WINDOW - 1;
  localparam integer SPAN = HIST + LANES;
  localparam integer HW = SD_DELTA_HASH_W;

  // beat fields carried down the stages, tag at bit 0
  localparam integer FIRST_BIT = SD_DELTA_TAG_W + 3;
  localparam integer POS_LSB = SD_DELTA_TAG_W + 4;
  localparam integer COUNT_LSB = POS_LSB + SD_DELTA_POS_W;
  localparam integer DATA_LSB = COUNT_LSB + SD_DELTA_COUNT_W;
  localparam integer BEAT_FIELDS_W = DATA_LSB + SD_DELTA_BEAT_W;

  // the first position that can be an anchor, lane 7 of the beat at 8
  localparam [SD_DELTA_POS_W-1:0] POS_SECOND_BEAT = 17'd8;

  // the whole stage stalls while the output is held
  wire advance = !anc_valid || anc_ready;
  assign ing_ready = advance;

  wire [BEAT_FIELDS_W-1:0] ing_fields = {
    ing_data, ing_count, ing_pos, ing_first, ing_last, ing_base, ing_delta, ing_tag
  };

  // Column k of T (bit k of every word) at bits 256k + 255 to 256k. The
  // lookup is written as a decode and one AND-OR per bit, because a case or a
  // constant array indexed by the byte is turned into a ROM that the flow
  // refuses.
  function [HW*T_ENTRIES-1:0] t_columns;
    input integer entries;
    integer value;
    integer column;
    reg [HW-1:0] word;
    begin
      t_columns = {(HW * T_ENTRIES) {1'b0}};
      for (value = 0; value < entries; value = value + 1) begin
        word = sd_delta_t(value[BYTE_W-1:0]);
        for (column = 0; column < HW; column = column + 1) begin
          t_columns[T_ENTRIES*column+value] = word[column];
        end
      end
    end
  endfunction

  localparam [HW*T_ENTRIES-1:0] T_COLUMNS = t_columns(T_ENTRIES);

  // s1: table words of the beat
  reg s1_valid_q;
  reg [BEAT_FIELDS_W-1:0] s1_fields_q;
  reg [HW-1:0] s1_word_q[0:LANES-1];

  reg [T_ENTRIES-1:0] byte_decode[0:LANES-1];
  always @* begin : b_decode
    integer i;
    integer value;
    for (i = 0; i < LANES; i = i + 1) begin
      for (value = 0; value < T_ENTRIES; value = value + 1) begin
        byte_decode[i][value] = ing_data[BYTE_W*i+:BYTE_W] == value[BYTE_W-1:0];
      end
    end
  end

  wire [HW-1:0] lane_word[0:LANES-1];
  genvar lane;
  genvar bit_num;
  generate
    for (bit_num = 0; bit_num < HW; bit_num = bit_num + 1) begin : g_t_bit
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign lane_word[lane][bit_num] = |(byte_decode[lane] & T_COLUMNS[T_ENTRIES*bit_num+:T_ENTRIES]);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= ing_valid;
    end
  end

  always @(posedge clk) begin : b_s1
    integer i;
    if (advance) begin
      s1_fields_q <= ing_fields;
      for (i = 0; i < LANES; i = i + 1) begin
        s1_word_q[i] <= lane_word[i];
      end
    end
  end

  wire [SD_DELTA_BEAT_W-1:0] s1_data = s1_fields_q[DATA_LSB+:SD_DELTA_BEAT_W];

  // Part history, the last 15 bytes and their table words, oldest first.
  // Entries from before the part only reach lanes below position 15.
  reg [HW-1:0] hist_word_q[0:HIST-1];
  reg [BYTE_W-1:0] hist_byte_q[0:HIST-1];

  reg [HW-1:0] span_word[0:SPAN-1];
  reg [BYTE_W*SPAN-1:0] span_bytes;
  always @* begin : b_span
    integer k;
    for (k = 0; k < SPAN; k = k + 1) begin
      if (k < HIST) begin
        span_word[k] = hist_word_q[k];
        span_bytes[BYTE_W*k+:BYTE_W] = hist_byte_q[k];
      end else begin
        span_word[k] = s1_word_q[k-HIST];
        span_bytes[BYTE_W*k+:BYTE_W] = s1_data[BYTE_W*(k-HIST)+:BYTE_W];
      end
    end
  end

  always @(posedge clk) begin : b_hist
    integer k;
    if (advance && s1_valid_q) begin
      for (k = 0; k < HIST; k = k + 1) begin
        hist_word_q[k] <= span_word[k+LANES];
        hist_byte_q[k] <= span_bytes[BYTE_W*(k+LANES)+:BYTE_W];
      end
    end
  end

  // s2: window hashes, lane i ends at span entry i + 15
  reg [HW-1:0] window_hash[0:LANES-1];
  always @* begin : b_hash
    integer i;
    integer j;
    reg [HW-1:0] word;
    for (i = 0; i < LANES; i = i + 1) begin
      window_hash[i] = {HW{1'b0}};
      for (j = 0; j < SD_DELTA_WINDOW; j = j + 1) begin
        word = span_word[i+HIST-j];
        window_hash[i] = window_hash[i] ^ ((word << j) | (word >> (HW - j)));
      end
    end
  end

  reg s2_valid_q;
  reg [BEAT_FIELDS_W-1:0] s2_fields_q;
  reg [HW-1:0] s2_hash_q[0:LANES-1];
  reg [BYTE_W*SPAN-1:0] s2_span_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always @(posedge clk) begin : b_s2
    integer i;
    if (advance) begin
      s2_fields_q <= s1_fields_q;
      s2_span_q   <= span_bytes;
      for (i = 0; i < LANES; i = i + 1) begin
        s2_hash_q[i] <= window_hash[i];
      end
    end
  end

  // s3: mask test, lanes of the beat at positions 15 to 65,535
  wire [SD_DELTA_COUNT_W-1:0] s2_count = s2_fields_q[COUNT_LSB+:SD_DELTA_COUNT_W];
  wire [SD_DELTA_POS_W-1:0] s2_pos = s2_fields_q[POS_LSB+:SD_DELTA_POS_W];
  wire s2_pos_low = s2_pos < (POS_SECOND_BEAT + POS_SECOND_BEAT);
  wire s2_pos_second = s2_pos == POS_SECOND_BEAT;

  reg [LANES-1:0] mask_pass;
  always @* begin : b_pass
    integer i;
    for (i = 0; i < LANES; i = i + 1) begin
      mask_pass[i] = (s2_hash_q[i][SD_DELTA_MASK_W-1:0] & cfg_anchor_mask) == {SD_DELTA_MASK_W{1'b0}} &&
          i[SD_DELTA_COUNT_W-1:0] < s2_count && !s2_pos[SD_DELTA_POS_W-1] &&
          (!s2_pos_low || (s2_pos_second && i == LANES - 1));
    end
  end

  reg s3_valid_q;
  reg [BEAT_FIELDS_W-1:0] s3_fields_q;
  reg [HW-1:0] s3_hash_q[0:LANES-1];
  reg [BYTE_W*SPAN-1:0] s3_span_q;
  reg [LANES-1:0] s3_pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always @(posedge clk) begin : b_s3
    integer i;
    if (advance) begin
      s3_fields_q <= s2_fields_q;
      s3_span_q   <= s2_span_q;
      s3_pass_q   <= mask_pass;
      for (i = 0; i < LANES; i = i + 1) begin
        s3_hash_q[i] <= s2_hash_q[i];
      end
    end
  end

  // Anchor pick with the 8-position gap. Only an anchor in the previous beat
  // of the part can be closer than 8, and then lane i needs i >= its lane.
  wire s3_first = s3_fields_q[FIRST_BIT];
  wire [SD_DELTA_BPOS_W-1:LANE_W] s3_beat = s3_fields_q[POS_LSB+LANE_W+:SD_DELTA_BPOS_W-LANE_W];

  reg gap_hit_q;
  reg [LANE_W-1:0] gap_lane_q;

  reg pick_hit;
  reg [LANE_W-1:0] pick_lane;
  always @* begin : b_pick
    integer i;
    pick_hit  = 1'b0;
    pick_lane = {LANE_W{1'b0}};
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      if (s3_pass_q[i] && (s3_first || !gap_hit_q || i[LANE_W-1:0] >= gap_lane_q)) begin
        pick_hit  = 1'b1;
        pick_lane = i[LANE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_hit_q  <= 1'b0;
      gap_lane_q <= {LANE_W{1'b0}};
    end else if (advance && s3_valid_q) begin
      gap_hit_q  <= pick_hit;
      gap_lane_q <= pick_lane;
    end
  end

  reg [SD_DELTA_WINDOW_W-1:0] pick_window;
  reg [HW-1:0] pick_hash;
  always @* begin : b_select
    integer i;
    pick_window = s3_span_q[SD_DELTA_WINDOW_W-1:0];
    pick_hash   = s3_hash_q[0];
    for (i = 1; i < LANES; i = i + 1) begin
      if (pick_lane == i[LANE_W-1:0]) begin
        pick_window = s3_span_q[BYTE_W*i+:SD_DELTA_WINDOW_W];
        pick_hash   = s3_hash_q[i];
      end
    end
  end

  // out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anc_valid <= 1'b0;
      anc_hit   <= 1'b0;
    end else if (advance) begin
      anc_valid <= s3_valid_q;
      anc_hit   <= s3_valid_q && pick_hit;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      {anc_data, anc_count, anc_pos, anc_first, anc_last, anc_base, anc_delta, anc_tag} <= s3_fields_q;
      anc_hit_pos <= {s3_beat, pick_lane};
      anc_hit_hash <= pick_hash;
      anc_hit_window <= pick_window;
    end
  end

  assign anc_idle = !s1_valid_q && !s2_valid_q && !s3_valid_q && !anc_valid;

endmodule
