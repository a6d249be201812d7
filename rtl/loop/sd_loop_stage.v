// Cut test, chunk count and the beat's open and cut fields for one byte
module sd_loop_stage #(
    parameter integer BYTE = 0
) (
    input  wire [ 3:0] stage_nbytes,
    input  wire [63:0] stage_hash,
    input  wire [63:0] stage_mask_strict,
    input  wire [63:0] stage_mask_loose,
    input  wire        stage_at_max,
    input  wire        stage_at_min,
    input  wire        stage_at_avg,
    input  wire [16:0] stage_count,
    input  wire        stage_empty,
    input  wire        stage_open_in,
    input  wire [ 2:0] stage_open_pos_in,
    input  wire        stage_cut_in,
    input  wire [ 2:0] stage_cut_pos_in,
    input  wire [ 1:0] stage_cut_reason_in,
    input  wire [16:0] stage_cut_len_in,
    output wire [16:0] stage_count_out,
    output wire        stage_empty_out,
    output wire        stage_open_out,
    output wire [ 2:0] stage_open_pos_out,
    output wire        stage_cut_out,
    output wire [ 2:0] stage_cut_pos_out,
    output wire [ 1:0] stage_cut_reason_out,
    output wire [16:0] stage_cut_len_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [SD_NBYTES_W-1:0] BYTE_NUM = BYTE[SD_NBYTES_W-1:0];
  localparam [2:0] BYTE_POS = BYTE[2:0];

  wire byte_valid = stage_nbytes > BYTE_NUM;

  // masked zero test
  wire strict_clear = ~|(stage_hash & stage_mask_strict);
  wire loose_clear = ~|(stage_hash & stage_mask_loose);
  wire match = stage_at_min & (stage_at_avg ? loose_clear : strict_clear);

  wire cut_here = byte_valid & (match | stage_at_max);

  // chunk count after this byte
  wire [SD_LEN_W-1:0] count_inc = stage_count + 1'b1;

  assign stage_count_out = !byte_valid ? stage_count : cut_here ? {SD_LEN_W{1'b0}} : count_inc;
  assign stage_empty_out = byte_valid ? cut_here : stage_empty;

  // beat fields
  wire open_here = byte_valid & stage_empty;

  assign stage_open_out = stage_open_in | open_here;
  assign stage_open_pos_out = open_here ? BYTE_POS : stage_open_pos_in;
  assign stage_cut_out = stage_cut_in | cut_here;
  assign stage_cut_pos_out = cut_here ? BYTE_POS : stage_cut_pos_in;
  assign stage_cut_reason_out = !cut_here ? stage_cut_reason_in
      : match ? SD_REASON_MATCH : SD_REASON_MAX;
  assign stage_cut_len_out = cut_here ? count_inc : stage_cut_len_in;

endmodule
