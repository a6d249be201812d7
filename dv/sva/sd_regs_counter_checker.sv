// Assertions for sd_regs_counter, bound to every instance
module sd_regs_counter_checker #(
    parameter integer INC_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [INC_W-1:0] cnt_inc,
    input logic [     31:0] cnt_low,
    input logic [     31:0] cnt_high
);

  // plain 64-bit reference count
  logic [63:0] count_ref_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_ref_q <= 64'd0;
    else count_ref_q <= count_ref_q + 64'(cnt_inc);
  end

  // also the regs_counter proof
  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) {cnt_high, cnt_low} == count_ref_q);

endmodule

bind sd_regs_counter sd_regs_counter_checker #(
    .INC_W(INC_W)
) u_sd_regs_counter_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .cnt_inc (cnt_inc),
    .cnt_low (cnt_low),
    .cnt_high(cnt_high)
);
