// Port bundle of sd_top as seen by the testbench

interface sd_tb_if (
    input logic clk
);

  logic         rst_n;
  longint       cycle = 0;

  // data in
  logic [ 63:0] s_axis_tdata;
  logic [  7:0] s_axis_tkeep;
  logic [  3:0] s_axis_tid;
  logic         s_axis_tlast;
  logic         s_axis_tvalid;
  logic         s_axis_tready;

  // records out
  logic [ 63:0] m_axis_tdata;
  logic [  3:0] m_axis_tid;
  logic         m_axis_tlast;
  logic         m_axis_tvalid;
  logic         m_axis_tready;

  // index memory
  logic [ 47:0] m_axi_araddr;
  logic [  3:0] m_axi_arid;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [127:0] m_axi_rdata;
  logic [  3:0] m_axi_rid;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [ 47:0] m_axi_awaddr;
  logic [  3:0] m_axi_awid;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;

  // registers
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

  logic         irq;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
