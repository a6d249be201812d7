// Sketch of every target part. Each target anchor's hash runs through twelve
// constant multiplies with an add over three stages, and every feature
// keeps its running maximum. At the end of the target the features are moved
// to a snapshot, and a CRC-64/XZ over four features per cycle gives the three
// super-features while the next target is already folding.
module sd_delta_sketch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        anc_valid,
    input  wire        anc_ready,
    input  wire        anc_last,
    input  wire        anc_base,
    input  wire        anc_hit,
    input  wire [31:0] anc_hit_hash,
    output wire        sk_ready,
    output reg         sk_valid,
    output reg  [31:0] sk_anchors,
    output reg  [63:0] sk_sf0,
    output reg  [63:0] sk_sf1,
    output reg  [63:0] sk_sf2,
    output wire        sk_idle
);

  `include "sd_delta_params.vh"
  `include "sd_delta_tables.vh"

  localparam integer HW = SD_DELTA_HASH_W;
  localparam integer FEATURES = SD_DELTA_FEATURES;
  localparam integer GROUP = 4;
  localparam integer GROUP_W = GROUP * HW;
  localparam integer FEATURES_W = FEATURES * HW;
  localparam integer SF_W = SD_DELTA_SF_W;
  localparam integer ANCHORS_W = 16;
  localparam integer STEP_W = 2;
  localparam [STEP_W-1:0] STEP_LAST = 2'd2;
  localparam [SF_W-1:0] CRC_POLY = 64'hC96C5795D7870F42;

  localparam [FEATURES_W-1:0] MUL_ALL = {
    SD_DELTA_M_11,
    SD_DELTA_M_10,
    SD_DELTA_M_9,
    SD_DELTA_M_8,
    SD_DELTA_M_7,
    SD_DELTA_M_6,
    SD_DELTA_M_5,
    SD_DELTA_M_4,
    SD_DELTA_M_3,
    SD_DELTA_M_2,
    SD_DELTA_M_1,
    SD_DELTA_M_0
  };
  localparam [FEATURES_W-1:0] ADD_ALL = {
    SD_DELTA_A_11,
    SD_DELTA_A_10,
    SD_DELTA_A_9,
    SD_DELTA_A_8,
    SD_DELTA_A_7,
    SD_DELTA_A_6,
    SD_DELTA_A_5,
    SD_DELTA_A_4,
    SD_DELTA_A_3,
    SD_DELTA_A_2,
    SD_DELTA_A_1,
    SD_DELTA_A_0
  };

  // Rows of the reflected CRC-64 over 128 message bits, message bit j being
  // bit j % 8 of byte j / 8. Row k masks the message bits whose XOR is
  // register bit k from an all-zero start, so the whole CRC is one XOR tree
  // per bit plus the constant of an all-zero message.
  function [SF_W*GROUP_W-1:0] crc_rows;
    input [SF_W-1:0] poly;
    integer j;
    integer k;
    reg [GROUP_W-1:0] feedback;
    begin
      crc_rows = {(SF_W * GROUP_W) {1'b0}};
      for (j = 0; j < GROUP_W; j = j + 1) begin
        feedback = crc_rows[GROUP_W-1:0];
        feedback[j] = !feedback[j];
        crc_rows = crc_rows >> GROUP_W;
        for (k = 0; k < SF_W; k = k + 1) begin
          if (poly[k]) begin
            crc_rows[GROUP_W*k+:GROUP_W] = crc_rows[GROUP_W*k+:GROUP_W] ^ feedback;
          end
        end
      end
    end
  endfunction

  // CRC-64/XZ of a zero message, init and final XOR all ones
  function [SF_W-1:0] crc_zero;
    input [SF_W-1:0] poly;
    integer j;
    begin
      crc_zero = {SF_W{1'b1}};
      for (j = 0; j < GROUP_W; j = j + 1) begin
        crc_zero = crc_zero[0] ? (crc_zero >> 1) ^ poly : crc_zero >> 1;
      end
      crc_zero = ~crc_zero;
    end
  endfunction

  localparam [SF_W*GROUP_W-1:0] CRC_ROWS = crc_rows(CRC_POLY);
  localparam [SF_W-1:0] CRC_ZERO = crc_zero(CRC_POLY);

  // Positive digits of the non-adjacent form of a multiplier M, so that
  // M = POS - NEG with NEG = POS - M. The two products need about a third
  // fewer partial products than M alone.
  function [HW-1:0] naf_positive;
    input [HW-1:0] value;
    integer k;
    reg [HW:0] rest;
    begin
      naf_positive = {HW{1'b0}};
      rest = {1'b0, value};
      for (k = 0; k < HW; k = k + 1) begin
        if (rest[k] && rest[k+1]) begin
          rest = rest + ({{HW{1'b0}}, 1'b1} << k);
        end else if (rest[k]) begin
          naf_positive[k] = 1'b1;
        end
      end
    end
  endfunction

  // pipeline tokens: an anchor hash, a target end, or both
  reg s1_anchor_q;
  reg s1_end_q;
  reg s2_anchor_q;
  reg s2_end_q;
  reg s3_anchor_q;
  reg s3_end_q;

  // mix state
  reg snap_valid_q;
  reg [STEP_W-1:0] snap_step_q;
  reg [FEATURES_W-1:0] snap_q;
  reg [ANCHORS_W-1:0] snap_count_q;

  // An end waits in s3 while the snapshot is still being mixed, and then the
  // whole pipeline holds.
  wire snap_free = !snap_valid_q || snap_step_q == STEP_LAST;
  wire advance = !s3_end_q || snap_free;
  assign sk_ready = advance;

  wire take = anc_valid && anc_ready && !anc_base;
  wire take_anchor = take && anc_hit;
  wire take_end = take && anc_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_anchor_q <= 1'b0;
      s1_end_q <= 1'b0;
      s2_anchor_q <= 1'b0;
      s2_end_q <= 1'b0;
      s3_anchor_q <= 1'b0;
      s3_end_q <= 1'b0;
    end else if (advance) begin
      s1_anchor_q <= take_anchor;
      s1_end_q <= take_end;
      s2_anchor_q <= s1_anchor_q;
      s2_end_q <= s1_end_q;
      s3_anchor_q <= s2_anchor_q;
      s3_end_q <= s2_end_q;
    end
  end

  wire fold_anchor = advance && s3_anchor_q;
  wire fold_end = advance && s3_end_q;

  reg [ANCHORS_W-1:0] count_q;
  wire [ANCHORS_W-1:0] count_next = s3_anchor_q ? count_q + 1'b1 : count_q;
  wire [FEATURES_W-1:0] feature_next;

  // features
  genvar g;
  generate
    for (g = 0; g < FEATURES; g = g + 1) begin : g_feature
      localparam [HW-1:0] MUL_POS = naf_positive(MUL_ALL[HW*g+:HW]);
      localparam [HW-1:0] MUL_NEG = MUL_POS - MUL_ALL[HW*g+:HW];
      localparam [HW-1:0] ADD = ADD_ALL[HW*g+:HW];

      reg [HW-1:0] pos_s1_q;
      reg [HW-1:0] neg_s1_q;
      reg [HW-1:0] diff_s2_q;
      reg [HW-1:0] value_s3_q;
      reg [HW-1:0] feature_q;

      // s1: products with the positive and the negative digits
      always @(posedge clk) begin
        if (advance && take_anchor) begin
          pos_s1_q <= anc_hit_hash * MUL_POS;
          neg_s1_q <= anc_hit_hash * MUL_NEG;
        end
      end

      // s2: M * h
      always @(posedge clk) begin
        if (advance && s1_anchor_q) begin
          diff_s2_q <= pos_s1_q - neg_s1_q;
        end
      end

      // s3: M * h + A, low 32 bits
      always @(posedge clk) begin
        if (advance && s2_anchor_q) begin
          value_s3_q <= diff_s2_q + ADD;
        end
      end

      // running maximum, restarted after every target
      wire [HW-1:0] feature_max = value_s3_q > feature_q ? value_s3_q : feature_q;
      assign feature_next[HW*g+:HW] = s3_anchor_q ? feature_max : feature_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          feature_q <= {HW{1'b0}};
        end else if (fold_end) begin
          feature_q <= {HW{1'b0}};
        end else if (fold_anchor) begin
          feature_q <= feature_max;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {ANCHORS_W{1'b0}};
    end else if (fold_end) begin
      count_q <= {ANCHORS_W{1'b0}};
    end else if (fold_anchor) begin
      count_q <= count_next;
    end
  end

  // snapshot, mixed one group of four features per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      snap_step_q  <= {STEP_W{1'b0}};
    end else if (fold_end) begin
      snap_valid_q <= 1'b1;
      snap_step_q  <= {STEP_W{1'b0}};
    end else if (snap_valid_q) begin
      snap_valid_q <= snap_step_q != STEP_LAST;
      snap_step_q  <= snap_step_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fold_end) begin
      snap_q <= feature_next;
      snap_count_q <= count_next;
    end else if (snap_valid_q) begin
      snap_q <= snap_q >> GROUP_W;
    end
  end

  reg [SF_W-1:0] crc;
  always @* begin : b_crc
    integer k;
    for (k = 0; k < SF_W; k = k + 1) begin
      crc[k] = ^(snap_q[GROUP_W-1:0] & CRC_ROWS[GROUP_W*k+:GROUP_W]) ^ CRC_ZERO[k];
    end
  end

  wire [SF_W-1:0] super_feature = snap_count_q == {ANCHORS_W{1'b0}} ? {SF_W{1'b0}} : crc;
  wire mix_done = snap_valid_q && snap_step_q == STEP_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_valid <= 1'b0;
    end else begin
      sk_valid <= mix_done;
    end
  end

  always @(posedge clk) begin
    if (snap_valid_q) begin
      case (snap_step_q)
        2'd0: sk_sf0 <= super_feature;
        2'd1: sk_sf1 <= super_feature;
        default: sk_sf2 <= super_feature;
      endcase
    end
    if (mix_done) begin
      sk_anchors <= {{(SD_DELTA_COUNT32_W - ANCHORS_W) {1'b0}}, snap_count_q};
    end
  end

  assign sk_idle = !s1_anchor_q && !s1_end_q && !s2_anchor_q && !s2_end_q && !s3_anchor_q &&
      !s3_end_q && !snap_valid_q && !sk_valid;

endmodule
