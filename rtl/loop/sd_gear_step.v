// Gear hash step over one or two bytes, first byte's table word in the low bits
module sd_gear_step #(
    parameter integer BYTES = 1
) (
    // The top BYTES bits of the state shift out of the 64-bit hash, and with
    // two bytes the top bit of the first word does too.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        63:0] step_hash_in,
    input  wire [BYTES*64-1:0] step_words,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [        63:0] step_hash_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HASH_W = SD_HASH_W;

  generate
    if (BYTES == 1) begin : g_one
      assign step_hash_out = {step_hash_in[HASH_W-2:0], 1'b0} + step_words;
    end else begin : g_two
      // We fold the three terms into a sum and a carry word first, so two
      // bytes still cost one carry chain.
      wire [HASH_W-1:0] term_hash = {step_hash_in[HASH_W-3:0], 2'b00};
      wire [HASH_W-1:0] term_first = {step_words[HASH_W-2:0], 1'b0};
      wire [HASH_W-1:0] term_second = step_words[2*HASH_W-1:HASH_W];
      wire [HASH_W-1:0] partial_sum = term_hash ^ term_first ^ term_second;
      wire [HASH_W-2:0] partial_carry = (term_hash[HASH_W-2:0] & term_first[HASH_W-2:0])
          | (term_hash[HASH_W-2:0] & term_second[HASH_W-2:0])
          | (term_first[HASH_W-2:0] & term_second[HASH_W-2:0]);

      assign step_hash_out = partial_sum + {partial_carry, 1'b0};
    end
  endgenerate

endmodule
