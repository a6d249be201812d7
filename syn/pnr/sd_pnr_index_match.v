// Layout harness: digest compare with the stored digests loaded from a shift register
module sd_pnr_index_match (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] load_in,
    input  wire [  5:0] cfg_bucket_bits,
    input  wire [ 47:0] cfg_index_base,
    input  wire         match_in_valid,
    input  wire [  5:0] match_in_tag,
    input  wire [255:0] match_in_digest,
    output wire         match_valid_b,
    output wire [  5:0] match_tag_b,
    output wire [  7:0] match_digest_fold,
    output wire [ 40:0] match_bucket_b,
    output wire [ 39:0] match_equal_b,
    output wire [ 39:0] match_same_b,
    output wire         match_ahead_equal_b,
    output wire         match_ahead_same_b,
    output wire         match_busy
);

  `include "sd_params.vh"

  localparam integer ENTRIES = SD_PROBE_ENTRIES + SD_WB_ENTRIES;

  wire [ENTRIES*256-1:0] entry_digest;
  wire [          255:0] digest_b;

  sd_pnr_load #(
      .WIDTH(ENTRIES * 256),
      .LANES(8)
  ) u_load (
      .clk    (clk),
      .load_in(load_in),
      .load_q (entry_digest)
  );

  sd_index_match #(
      .ENTRIES(ENTRIES)
  ) u_match (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_bucket_bits    (cfg_bucket_bits),
      .cfg_index_base     (cfg_index_base),
      .match_in_valid     (match_in_valid),
      .match_in_tag       (match_in_tag),
      .match_in_digest    (match_in_digest),
      .match_entry_digest (entry_digest),
      .match_valid_b      (match_valid_b),
      .match_tag_b        (match_tag_b),
      .match_digest_b     (digest_b),
      .match_bucket_b     (match_bucket_b),
      .match_equal_b      (match_equal_b),
      .match_same_b       (match_same_b),
      .match_ahead_equal_b(match_ahead_equal_b),
      .match_ahead_same_b (match_ahead_same_b),
      .match_busy         (match_busy)
  );

  sd_pnr_fold #(
      .WIDTH (256),
      .FOLD_W(8)
  ) u_fold (
      .clk     (clk),
      .fold_in (digest_b),
      .fold_out(match_digest_fold)
  );

endmodule
