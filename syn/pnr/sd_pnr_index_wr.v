// Layout harness: bucket write port with the write-back fields loaded from a shift register
module sd_pnr_index_wr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] load_in,
    input  wire [ 15:0] wr_request,
    input  wire [ 31:0] wr_step,
    input  wire [ 31:0] wr_slot,
    output wire [ 15:0] wr_issue,
    output wire         wr_response,
    output wire [  3:0] wr_response_wb,
    output wire         wr_response_error,
    output wire         wr_busy,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  3:0] m_axi_awid,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready
);

  `include "sd_params.vh"

  localparam integer WBS = SD_WB_ENTRIES;
  localparam integer BUCKET_W = SD_AXI_ADDR_W - 7;

  wire [WBS*BUCKET_W-1:0] bucket;
  wire [WBS*BUCKET_W-1:0] new_bucket;
  wire [      WBS*64-1:0] locator;
  wire [     WBS*256-1:0] digest;

  sd_pnr_load #(
      .WIDTH(WBS * (256 + 64 + 2 * BUCKET_W)),
      .LANES(8)
  ) u_load (
      .clk    (clk),
      .load_in(load_in),
      .load_q ({digest, locator, new_bucket, bucket})
  );

  sd_index_wr #(
      .WBS(WBS)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_request       (wr_request),
      .wr_step          (wr_step),
      .wr_slot          (wr_slot),
      .wr_bucket        (bucket),
      .wr_new_bucket    (new_bucket),
      .wr_locator       (locator),
      .wr_digest        (digest),
      .wr_issue         (wr_issue),
      .wr_response      (wr_response),
      .wr_response_wb   (wr_response_wb),
      .wr_response_error(wr_response_error),
      .wr_busy          (wr_busy),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

endmodule
