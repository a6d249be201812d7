// Layout harness: captures a wide unit output and folds it by XOR
module sd_pnr_fold #(
    parameter integer WIDTH  = 256,
    parameter integer FOLD_W = 8
) (
    input  wire              clk,
    input  wire [ WIDTH-1:0] fold_in,
    output wire [FOLD_W-1:0] fold_out
);

  localparam integer ROWS = WIDTH / FOLD_W;

  genvar row;
  genvar column;

  reg  [ WIDTH-1:0] capture_q;
  reg  [FOLD_W-1:0] fold_q;
  wire [FOLD_W-1:0] fold;

  always @(posedge clk) begin
    capture_q <= fold_in;
  end

  // one XOR tree per output bit
  generate
    for (column = 0; column < FOLD_W; column = column + 1) begin : g_column
      wire [ROWS-1:0] bits;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        assign bits[row] = capture_q[row*FOLD_W+column];
      end
      assign fold[column] = ^bits;
    end
  endgenerate

  always @(posedge clk) begin
    fold_q <= fold;
  end

  assign fold_out = fold_q;

endmodule
