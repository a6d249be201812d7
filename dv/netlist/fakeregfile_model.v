// Shared simulation model of the ASAP7 1R1W fakeregfile macros
module sd_fakeregfile_model #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] mem_q[0:DEPTH-1];
  integer             row;

  // A read of the row being written returns X, as in the RTL model.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in === 1'b1 && (wen_in === 1'b0 || waddr_in != raddr_in)) begin
        rdata_out <= mem_q[raddr_in];
      end else begin
        rdata_out <= {WIDTH{1'bx}};
      end
    end
  end

  // masked write, an unknown enable or address spoils what it may write
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (row = 0; row < DEPTH; row = row + 1) begin
          mem_q[row] <= {WIDTH{1'bx}};
        end
      end else if (wen_in === 1'b1) begin
        mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        mem_q[waddr_in] <= {WIDTH{1'bx}};
      end
    end
  end

endmodule
