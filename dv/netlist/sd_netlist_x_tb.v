// Reset of the synthesized sd_top from an unknown state, in Icarus

`timescale 1ns / 1ps

module sd_netlist_x_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer SYNC_CYCLES = 3;
  localparam integer CHECK_CYCLES = 600;
  localparam integer REPORT_LIMIT = 20;
  localparam integer CONTROL_W = 10;

  reg          clk;
  reg          rst_n;

  // quiet inputs
  reg  [ 63:0] s_axis_tdata;
  reg  [  7:0] s_axis_tkeep;
  reg  [  3:0] s_axis_tid;
  reg          s_axis_tlast;
  reg          s_axis_tvalid;
  reg          m_axis_tready;
  reg          m_axi_arready;
  reg  [127:0] m_axi_rdata;
  reg  [  3:0] m_axi_rid;
  reg  [  1:0] m_axi_rresp;
  reg          m_axi_rlast;
  reg          m_axi_rvalid;
  reg          m_axi_awready;
  reg          m_axi_wready;
  reg  [  3:0] m_axi_bid;
  reg  [  1:0] m_axi_bresp;
  reg          m_axi_bvalid;
  reg  [ 11:0] paddr;
  reg          psel;
  reg          penable;
  reg          pwrite;
  reg  [ 31:0] pwdata;
  reg  [  3:0] pstrb;
  reg  [  2:0] pprot;

  wire         s_axis_tready;
  wire [ 63:0] m_axis_tdata;
  wire [  3:0] m_axis_tid;
  wire         m_axis_tlast;
  wire         m_axis_tvalid;
  wire [ 47:0] m_axi_araddr;
  wire [  3:0] m_axi_arid;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_arvalid;
  wire         m_axi_rready;
  wire [ 47:0] m_axi_awaddr;
  wire [  3:0] m_axi_awid;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_awvalid;
  wire [127:0] m_axi_wdata;
  wire [ 15:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  wire         m_axi_bready;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;

  sd_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tid   (s_axis_tid),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arid   (m_axi_arid),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  wire [CONTROL_W-1:0] control = {
    s_axis_tready,
    m_axis_tvalid,
    m_axi_arvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_rready,
    m_axi_bready,
    pready,
    pslverr,
    irq
  };

  // control output names, most significant bit first
  function [8*13-1:0] control_name;
    input integer bit_index;
    begin
      case (bit_index)
        9: control_name = "s_axis_tready";
        8: control_name = "m_axis_tvalid";
        7: control_name = "m_axi_arvalid";
        6: control_name = "m_axi_awvalid";
        5: control_name = "m_axi_wvalid";
        4: control_name = "m_axi_rready";
        3: control_name = "m_axi_bready";
        2: control_name = "pready";
        1: control_name = "pslverr";
        default: control_name = "irq";
      endcase
    end
  endfunction

  integer cycle;
  integer bit_index;
  integer unknown_samples;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    unknown_samples = 0;
    s_axis_tdata = 64'd0;
    s_axis_tkeep = 8'd0;
    s_axis_tid = 4'd0;
    s_axis_tlast = 1'b0;
    s_axis_tvalid = 1'b0;
    m_axis_tready = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rdata = 128'd0;
    m_axi_rid = 4'd0;
    m_axi_rresp = 2'd0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = 4'd0;
    m_axi_bresp = 2'd0;
    m_axi_bvalid = 1'b0;
    paddr = 12'd0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;

    // Reset leaves X behind it, so the first edge is from X to 0.
    rst_n = 1'bx;
    #2;
    for (bit_index = 0; bit_index < CONTROL_W; bit_index = bit_index + 1) begin
      if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
        unknown_samples = unknown_samples + 1;
      end
    end
    $display("netlist_x: %0d of %0d control outputs unknown before reset", unknown_samples,
             CONTROL_W);
    unknown_samples = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (SYNC_CYCLES) @(posedge clk);

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (bit_index = CONTROL_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          unknown_samples = unknown_samples + 1;
          if (unknown_samples <= REPORT_LIMIT) begin
            $display("netlist_x: %0s is %b in cycle %0d after reset", control_name(bit_index),
                     control[bit_index], cycle);
          end
        end
      end
    end

    $display("netlist_x: %0d control outputs checked for %0d cycles, %0d unknown samples",
             CONTROL_W, CHECK_CYCLES, unknown_samples);
    if (unknown_samples == 0) begin
      $display("SD_TEST_RESULT: PASS");
    end else begin
      $display("SD_TEST_RESULT: FAIL");
    end
    $finish;
  end

endmodule
