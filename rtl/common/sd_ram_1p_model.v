// Behavioural one-port RAM, read data undefined after a write
module sd_ram_1p_model #(
    parameter integer WIDTH = 128,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];

  // The macro leaves rd_out unspecified on a write cycle, so we drive X to
  // expose any reader that samples it.
  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
        ram_rdata <= {WIDTH{1'bx}};
      end else begin
        ram_rdata <= mem_q[ram_addr];
      end
    end
  end

endmodule
