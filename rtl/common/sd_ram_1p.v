// One-port RAM, one-cycle read, no write mask
module sd_ram_1p #(
    parameter integer WIDTH = 128,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

`ifdef SD_ASAP7_MACROS
  generate
    if (WIDTH == 128 && DEPTH == 256) begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );
    end else if (WIDTH == 64 && DEPTH == 256) begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );
    end else if (WIDTH == 256 && DEPTH == 64) begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );
    end else if (WIDTH == 256 && DEPTH == 256) begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );
    end else if (WIDTH == 34 && DEPTH == 256) begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );
    end else begin : g_flops
      sd_ram_1p_model #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (ram_we),
          .ram_addr (ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(ram_rdata)
      );
    end
  endgenerate
`else
  sd_ram_1p_model #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_model (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );
`endif

endmodule
