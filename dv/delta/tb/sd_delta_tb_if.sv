// Port bundle of sd_delta as seen by the testbench

interface sd_delta_tb_if (
    input logic clk
);

  logic        rst_n;
  longint      cycle = 0;

  // data in
  logic [63:0] s_axis_tdata;
  logic [ 7:0] s_axis_tkeep;
  logic        s_axis_tuser;
  logic [ 7:0] s_axis_tid;
  logic        s_axis_tlast;
  logic        s_axis_tvalid;
  logic        s_axis_tready;

  // delta out
  logic [63:0] m_axis_delta_tdata;
  logic [ 7:0] m_axis_delta_tkeep;
  logic [ 7:0] m_axis_delta_tid;
  logic        m_axis_delta_tlast;
  logic        m_axis_delta_tvalid;
  logic        m_axis_delta_tready;

  // results out
  logic [63:0] m_axis_result_tdata;
  logic [ 7:0] m_axis_result_tid;
  logic        m_axis_result_tlast;
  logic        m_axis_result_tvalid;
  logic        m_axis_result_tready;

  // registers
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic        irq;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
