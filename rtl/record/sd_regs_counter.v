// 64-bit event counter with the carry into the high word registered
module sd_regs_counter #(
    parameter integer INC_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [INC_W-1:0] cnt_inc,
    output wire [     31:0] cnt_low,
    output wire [     31:0] cnt_high
);

  reg  [31:0] low_q;
  reg  [31:0] high_q;
  reg         carry_q;

  wire [32:0] low_sum = {1'b0, low_q} + {{(33 - INC_W) {1'b0}}, cnt_inc};

  // The high word takes the carry a cycle late, so readers see it with the
  // pending carry already added.
  wire [31:0] high_now = high_q + {31'd0, carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= 32'd0;
      high_q  <= 32'd0;
      carry_q <= 1'b0;
    end else begin
      low_q   <= low_sum[31:0];
      carry_q <= low_sum[32];
      high_q  <= high_now;
    end
  end

  assign cnt_low  = low_q;
  assign cnt_high = high_now;

endmodule
