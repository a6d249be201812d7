// Layout stand-in for the block builder, read in place of its RTL in one run.
// Every input is captured by sd_pnr_fold, and the folded bits feed the
// sd_pnr_load chain that drives every output, so the logic around the builder
// keeps its paths to and from flops at the builder boundary. The flops need
// no reset, so rst_n is unused and waived for slang here and for Verilator at
// the port.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module sd_block_builder (
    input wire clk,
    // verilator lint_off UNUSEDSIGNAL
    input wire rst_n,
    // verilator lint_on UNUSEDSIGNAL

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
    output wire         dsp_rel_valid,
    output wire [  3:0] dsp_rel_stream,
    output wire [  8:0] dsp_rel_word,

    output wire         dsp_blk_valid,
    output wire [  3:0] dsp_blk_slot,
    output wire [511:0] dsp_blk_data,
    output wire         dsp_blk_first,
    output wire         dsp_blk_last,
    output wire [  5:0] dsp_blk_tag,
    input  wire [ 15:0] sha_buf_empty,
    input  wire [ 15:0] sha_blk_start,
    input  wire [ 15:0] sha_slot_done
);

  localparam integer IN_W = 502;
  localparam integer CAPTURE_W = 504;
  localparam integer OUT_W = 681;

  wire [7:0] fold;

  // inputs, padded to whole fold rows
  sd_pnr_fold #(
      .WIDTH (CAPTURE_W),
      .FOLD_W(8)
  ) u_fold (
      .clk(clk),
      .fold_in({
        {(CAPTURE_W - IN_W) {1'b0}},
        dsp_grant_valid,
        dsp_grant_slot,
        dsp_grant_tag,
        dsp_grant_stream,
        dsp_grant_seq,
        dsp_grant_start,
        dsp_grant_closed,
        dsp_grant_end,
        dsp_grant_len,
        dsp_slot_close_valid,
        dsp_slot_close_slot,
        dsp_slot_close_end,
        dsp_slot_close_len,
        dsp_kill,
        stg_wr_byte,
        stg_rd_ready,
        stg_rd_data,
        sha_buf_empty,
        sha_blk_start,
        sha_slot_done
      }),
      .fold_out(fold)
  );

  // outputs
  wire [OUT_W-1:0] load;

  sd_pnr_load #(
      .WIDTH(OUT_W),
      .LANES(8)
  ) u_load (
      .clk    (clk),
      .load_in(fold),
      .load_q (load)
  );

  assign {
    bld_slot_free,
    bld_rd_seq,
    bld_idle,
    dsp_rd_valid,
    dsp_rd_stream,
    dsp_rd_addr,
    dsp_rel_valid,
    dsp_rel_stream,
    dsp_rel_word,
    dsp_blk_valid,
    dsp_blk_slot,
    dsp_blk_data,
    dsp_blk_first,
    dsp_blk_last,
    dsp_blk_tag
  } = load;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
