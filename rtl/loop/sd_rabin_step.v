// Rabin fingerprint step over one or more bytes, first byte in the low bits
module sd_rabin_step #(
    parameter integer BYTES = 1
) (
    input  wire [       62:0] step_hash_in,
    input  wire [BYTES*8-1:0] step_bytes_in,
    input  wire [BYTES*8-1:0] step_bytes_out,
    output wire [       62:0] step_hash_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_rabin_poly.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HASH_W = SD_RABIN_DEGREE;
  localparam integer TOP = HASH_W - 8;

  localparam [8*HASH_W-1:0] SHIFT_ROWS = {
    SD_RABIN_SHIFT_ROW_7,
    SD_RABIN_SHIFT_ROW_6,
    SD_RABIN_SHIFT_ROW_5,
    SD_RABIN_SHIFT_ROW_4,
    SD_RABIN_SHIFT_ROW_3,
    SD_RABIN_SHIFT_ROW_2,
    SD_RABIN_SHIFT_ROW_1,
    SD_RABIN_SHIFT_ROW_0
  };
  localparam [8*HASH_W-1:0] OUT_ROWS = {
    SD_RABIN_OUT_ROW_7,
    SD_RABIN_OUT_ROW_6,
    SD_RABIN_OUT_ROW_5,
    SD_RABIN_OUT_ROW_4,
    SD_RABIN_OUT_ROW_3,
    SD_RABIN_OUT_ROW_2,
    SD_RABIN_OUT_ROW_1,
    SD_RABIN_OUT_ROW_0
  };

  // F*x^8 + in + out*x^512, with the eight bits shifted past x^62 folded back
  function [HASH_W-1:0] rabin_byte;
    input [HASH_W-1:0] hash;
    input [7:0] byte_in;
    input [7:0] byte_out;
    integer bit_index;
    begin
      rabin_byte = {hash[TOP-1:0], byte_in};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        rabin_byte = rabin_byte
            ^ ({HASH_W{hash[TOP+bit_index]}} & SHIFT_ROWS[bit_index*HASH_W+:HASH_W])
            ^ ({HASH_W{byte_out[bit_index]}} & OUT_ROWS[bit_index*HASH_W+:HASH_W]);
      end
    end
  endfunction

  wire [HASH_W-1:0] chain[0:BYTES];

  assign chain[0] = step_hash_in;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_byte
      assign chain[byte_index+1] = rabin_byte(
          chain[byte_index], step_bytes_in[byte_index*8+:8], step_bytes_out[byte_index*8+:8]
      );
    end
  endgenerate

  assign step_hash_out = chain[BYTES];

endmodule
