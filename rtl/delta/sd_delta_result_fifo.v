// Small flop queue for the parts of a record
module sd_delta_result_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer AW = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_push,
    input  wire [WIDTH-1:0] fifo_push_data,
    input  wire             fifo_pop,
    output wire [WIDTH-1:0] fifo_head,
    output wire             fifo_empty
);

  reg [WIDTH-1:0] mem_q   [0:DEPTH-1];
  reg [   AW-1:0] wr_q;
  reg [   AW-1:0] rd_q;
  reg [     AW:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q    <= {AW{1'b0}};
      rd_q    <= {AW{1'b0}};
      count_q <= {(AW + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        wr_q <= wr_q + 1'b1;
      end
      if (fifo_pop) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + {{AW{1'b0}}, fifo_push} - {{AW{1'b0}}, fifo_pop};
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      mem_q[wr_q] <= fifo_push_data;
    end
  end

  assign fifo_head  = mem_q[rd_q];
  assign fifo_empty = count_q == {(AW + 1) {1'b0}};

endmodule
