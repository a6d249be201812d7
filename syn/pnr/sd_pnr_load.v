// Layout harness: shift register that drives a wide unit input from a few pins
module sd_pnr_load #(
    parameter integer WIDTH = 256,
    parameter integer LANES = 8
) (
    input  wire             clk,
    input  wire [LANES-1:0] load_in,
    output wire [WIDTH-1:0] load_q
);

  // Every lane steps LANES bits up the bus each cycle, so neighbouring flops
  // of a lane feed bits of the same entry.
  reg [WIDTH-1:0] chain_q;

  always @(posedge clk) begin
    chain_q <= {chain_q[WIDTH-LANES-1:0], load_in};
  end

  assign load_q = chain_q;

endmodule
