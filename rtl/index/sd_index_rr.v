// Round-robin arbiter, the requester after the last one taken goes first
module sd_index_rr #(
    parameter integer WIDTH = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] rr_request,
    input  wire             rr_take,
    output wire [WIDTH-1:0] rr_grant
);

  reg  [WIDTH-1:0] above_q;
  wire [WIDTH-1:0] masked;
  wire [WIDTH-1:0] pool;

  assign masked   = rr_request & above_q;
  assign pool     = (|masked) ? masked : rr_request;
  assign rr_grant = pool & (~pool + {{(WIDTH - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= {WIDTH{1'b0}};
    end else if (rr_take && |rr_grant) begin
      above_q <= ~(rr_grant | (rr_grant -{{(WIDTH - 1) {1'b0}}, 1'b1}));
    end
  end

endmodule
