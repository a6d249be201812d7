// Shared simulation model of the ASAP7 one-port fakeram macros
module sd_fakeram_model #(
    parameter integer WIDTH  = 128,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem_q[0:DEPTH-1];
  integer             row;

  // Read data holds while ce_in is low and is undefined after a write. An
  // unknown enable or address spoils the read and every row it may write.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b0) begin
        rd_out <= mem_q[addr_in];
      end else begin
        rd_out <= {WIDTH{1'bx}};
      end

      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (row = 0; row < DEPTH; row = row + 1) begin
            mem_q[row] <= {WIDTH{1'bx}};
          end
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          mem_q[addr_in] <= wd_in;
        end else begin
          mem_q[addr_in] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
