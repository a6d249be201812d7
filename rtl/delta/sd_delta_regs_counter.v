// 64-bit record counter with the carry into the high word registered
module sd_delta_regs_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cnt_add,
    input  wire [31:0] cnt_inc,
    output wire [31:0] cnt_low,
    output wire [31:0] cnt_high
);

  reg  [31:0] low_q;
  reg  [31:0] high_q;
  reg         carry_q;

  wire [32:0] low_sum = {1'b0, low_q} + {1'b0, cnt_inc};

  // The high word takes the carry a cycle late, so readers see it with the
  // pending carry already added.
  wire [31:0] high_now = high_q + {31'd0, carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= 32'd0;
      high_q  <= 32'd0;
      carry_q <= 1'b0;
    end else begin
      high_q  <= high_now;
      carry_q <= cnt_add && low_sum[32];
      if (cnt_add) begin
        low_q <= low_sum[31:0];
      end
    end
  end

  assign cnt_low  = low_q;
  assign cnt_high = high_now;

endmodule
