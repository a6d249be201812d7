// Digest compare pipeline against every in-flight entry
//
// An accepted digest is registered in stage A, where it is compared in 16-bit
// groups with the stored digest of every entry and with the digest one stage
// ahead of it, and where its home bucket index is shifted out. Stage B reduces
// the groups to one equal bit per entry and adds the bucket offset to the
// index base. The caller corrects the result for entries written between the
// two stages.
module sd_index_match #(
    parameter integer ENTRIES = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [            5:0] cfg_bucket_bits,
    // Bits 6:0 are zero, the register refuses anything else.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           47:0] cfg_index_base,
    /* verilator lint_on UNUSEDSIGNAL */
    // accepted digest
    input  wire                   match_in_valid,
    input  wire [            5:0] match_in_tag,
    input  wire [          255:0] match_in_digest,
    // stored digests, probes first
    input  wire [ENTRIES*256-1:0] match_entry_digest,
    // stage B
    output wire                   match_valid_b,
    output wire [            5:0] match_tag_b,
    output wire [          255:0] match_digest_b,
    output wire [           40:0] match_bucket_b,
    output wire [    ENTRIES-1:0] match_equal_b,
    output wire [    ENTRIES-1:0] match_same_b,
    output wire                   match_ahead_equal_b,
    output wire                   match_ahead_same_b,
    output wire                   match_busy
);

  `include "sd_params.vh"

  localparam integer GROUPS = 16;
  localparam integer GROUP_W = 16;
  localparam integer KEY_W = 32;
  localparam [5:0] KEY_BITS = 6'd32;

  genvar e;
  genvar g;

  // configuration derived once
  reg  [KEY_W-1:0] key_mask_q;
  reg  [      5:0] key_shift_q;
  wire [      5:0] bucket_bits;

  assign bucket_bits = cfg_bucket_bits > KEY_BITS ? KEY_BITS : cfg_bucket_bits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_mask_q  <= {KEY_W{1'b0}};
      key_shift_q <= KEY_BITS;
    end else begin
      key_mask_q  <= ~({KEY_W{1'b1}} >> bucket_bits);
      key_shift_q <= KEY_BITS - bucket_bits;
    end
  end

  // stage A
  reg              valid_a_q;
  reg  [      5:0] tag_a_q;
  reg  [    255:0] digest_a_q;
  wire [KEY_W-1:0] key_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= match_in_valid;
    end
  end

  always @(posedge clk) begin
    if (match_in_valid) begin
      tag_a_q    <= match_in_tag;
      digest_a_q <= match_in_digest;
    end
  end

  assign key_a = {digest_a_q[7:0], digest_a_q[15:8], digest_a_q[23:16], digest_a_q[31:24]};

  // stage B
  reg                       valid_b_q;
  reg  [               5:0] tag_b_q;
  reg  [             255:0] digest_b_q;
  reg  [         KEY_W-1:0] index_b_q;
  reg  [ENTRIES*GROUPS-1:0] group_b_q;
  reg  [       ENTRIES-1:0] same_b_q;
  reg  [        GROUPS-1:0] ahead_group_b_q;
  reg                       ahead_same_b_q;
  wire [ENTRIES*GROUPS-1:0] group_a;
  wire [       ENTRIES-1:0] same_a;
  wire [        GROUPS-1:0] ahead_group_a;
  wire                      ahead_same_a;
  wire [         KEY_W-1:0] key_b;

  assign key_b = {digest_b_q[7:0], digest_b_q[15:8], digest_b_q[23:16], digest_b_q[31:24]};

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [255:0] stored;
      wire [KEY_W-1:0] stored_key;
      assign stored = match_entry_digest[e*256+:256];
      assign stored_key = {stored[7:0], stored[15:8], stored[23:16], stored[31:24]};
      assign same_a[e] = ((key_a ^ stored_key) & key_mask_q) == {KEY_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        assign group_a[e*GROUPS+g] = digest_a_q[g*GROUP_W+:GROUP_W] == stored[g*GROUP_W+:GROUP_W];
      end
    end
    for (g = 0; g < GROUPS; g = g + 1) begin : g_ahead
      assign ahead_group_a[g] = digest_a_q[g*GROUP_W+:GROUP_W] == digest_b_q[g*GROUP_W+:GROUP_W];
    end
  endgenerate

  assign ahead_same_a = ((key_a ^ key_b) & key_mask_q) == {KEY_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always @(posedge clk) begin
    if (valid_a_q) begin
      tag_b_q         <= tag_a_q;
      digest_b_q      <= digest_a_q;
      index_b_q       <= key_a >> key_shift_q;
      group_b_q       <= group_a;
      same_b_q        <= same_a;
      ahead_group_b_q <= ahead_group_a;
      ahead_same_b_q  <= ahead_same_a;
    end
  end

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_reduce
      assign match_equal_b[e] = &group_b_q[e*GROUPS+:GROUPS];
    end
  endgenerate

  assign match_valid_b       = valid_b_q;
  assign match_tag_b         = tag_b_q;
  assign match_digest_b      = digest_b_q;
  assign match_bucket_b      = cfg_index_base[47:7] + {9'd0, index_b_q};
  assign match_same_b        = same_b_q;
  assign match_ahead_equal_b = &ahead_group_b_q;
  assign match_ahead_same_b  = ahead_same_b_q;
  assign match_busy          = valid_a_q || valid_b_q;

endmodule
