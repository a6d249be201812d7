// Two-port RAM, one read and one write port, one-cycle read
module sd_ram_1r1w #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 128,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ram_ren,
    input  wire [ADDR_W-1:0] ram_raddr,
    output wire [ WIDTH-1:0] ram_rdata,
    input  wire              ram_wen,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata
);

`ifdef SD_ASAP7_MACROS
  generate
    if (WIDTH == 64 && DEPTH == 128) begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (ram_ren),
          .raddr_in (ram_raddr),
          .rdata_out(ram_rdata),
          .wen_in   (ram_wen),
          .waddr_in (ram_waddr),
          .wdata_in (ram_wdata),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else if (WIDTH == 64 && DEPTH == 64) begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (ram_ren),
          .raddr_in (ram_raddr),
          .rdata_out(ram_rdata),
          .wen_in   (ram_wen),
          .waddr_in (ram_waddr),
          .wdata_in (ram_wdata),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else begin : g_flops
      sd_ram_1r1w_model #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk      (clk),
          .ram_ren  (ram_ren),
          .ram_raddr(ram_raddr),
          .ram_rdata(ram_rdata),
          .ram_wen  (ram_wen),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_wdata)
      );
    end
  endgenerate
`else
  sd_ram_1r1w_model #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_model (
      .clk      (clk),
      .ram_ren  (ram_ren),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_wen  (ram_wen),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );
`endif

endmodule
