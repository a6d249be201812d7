// Behavioural 1R1W RAM, a read of the address being written is undefined
module sd_ram_1r1w_model #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 128,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ram_ren,
    input  wire [ADDR_W-1:0] ram_raddr,
    output reg  [ WIDTH-1:0] ram_rdata,
    input  wire              ram_wen,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata
);

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_wen) begin
      mem_q[ram_waddr] <= ram_wdata;
    end
    if (ram_ren) begin
      if (ram_wen && ram_waddr == ram_raddr) begin
        ram_rdata <= {WIDTH{1'bx}};
      end else begin
        ram_rdata <= mem_q[ram_raddr];
      end
    end
  end

endmodule
