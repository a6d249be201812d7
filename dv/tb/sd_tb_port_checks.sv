// Protocol and reset assertions on the ports of sd_top

module sd_tb_port_checks (
    sd_tb_if tb
);

  import sd_tb_pkg::fail;

  // Edges since rst_n rose. The block leaves reset on the second one, and a
  // registered ready may follow one edge later, so "high outside reset" is
  // checked from the fourth edge on.
  int reset_age;
  always @(posedge tb.clk or negedge tb.rst_n)
    if (!tb.rst_n) reset_age <= 0;
    else if (reset_age < 8) reset_age <= reset_age + 1;

  // At power-up the flops hold random values until the first clock edge in
  // reset, because an asynchronous reset that starts low has no edge in
  // simulation, so the reset checks start with the second edge.
  wire in_reset = !tb.rst_n || reset_age < 2;
  wire check_quiet = in_reset && tb.cycle >= 2;
  wire running = tb.rst_n && reset_age >= 4;

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge tb.clk) check_quiet |->
                   !tb.s_axis_tready && !tb.pready && !tb.m_axis_tvalid && !tb.m_axi_arvalid &&
                   !tb.m_axi_awvalid && !tb.m_axi_wvalid && !tb.m_axi_rready && !tb.m_axi_bready &&
                   !tb.irq)
  else
    fail($sformatf("output high in reset: tready %0d pready %0d m_axis_tvalid %0d arvalid %0d awvalid %0d wvalid %0d rready %0d bready %0d irq %0d",
                   $sampled(tb.s_axis_tready), $sampled(tb.pready), $sampled(tb.m_axis_tvalid),
                   $sampled(tb.m_axi_arvalid), $sampled(tb.m_axi_awvalid), $sampled(tb.m_axi_wvalid),
                   $sampled(tb.m_axi_rready), $sampled(tb.m_axi_bready), $sampled(tb.irq)));

  a_responses_ready :
  assert property (@(posedge tb.clk) running |-> tb.m_axi_rready && tb.m_axi_bready)
  else fail("m_axi_rready or m_axi_bready low outside reset");

  a_apb_no_wait :
  assert property (@(posedge tb.clk) running && tb.psel && tb.penable |-> tb.pready)
  else fail("PREADY low in an APB access phase outside reset");

  // record stream
  a_record_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_tvalid && !tb.m_axis_tready |=>
                   tb.m_axis_tvalid && $stable(tb.m_axis_tdata) && $stable(tb.m_axis_tid) &&
                   $stable(tb.m_axis_tlast))
  else fail("record beat withdrawn or changed before TREADY");

  // index memory requests
  a_ar_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axi_arvalid && !tb.m_axi_arready |=>
                   tb.m_axi_arvalid && $stable(tb.m_axi_araddr) && $stable(tb.m_axi_arid) &&
                   $stable(tb.m_axi_arlen) && $stable(tb.m_axi_arsize) && $stable(tb.m_axi_arburst))
  else fail("AR withdrawn or changed before ARREADY");

  a_aw_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axi_awvalid && !tb.m_axi_awready |=>
                   tb.m_axi_awvalid && $stable(tb.m_axi_awaddr) && $stable(tb.m_axi_awid) &&
                   $stable(tb.m_axi_awlen) && $stable(tb.m_axi_awsize) && $stable(tb.m_axi_awburst))
  else fail("AW withdrawn or changed before AWREADY");

  a_w_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axi_wvalid && !tb.m_axi_wready |=>
                   tb.m_axi_wvalid && $stable(tb.m_axi_wdata) && $stable(tb.m_axi_wstrb) &&
                   $stable(tb.m_axi_wlast))
  else fail("W withdrawn or changed before WREADY");

  // The bench's own input stream. A reset pulse between two edges is not
  // seen low at any edge, so the check is held off until the release.
  a_input_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.s_axis_tvalid && !tb.s_axis_tready |=>
                   tb.s_axis_tvalid && $stable(tb.s_axis_tdata) && $stable(tb.s_axis_tkeep) &&
                   $stable(tb.s_axis_tid) && $stable(tb.s_axis_tlast))
  else fail("bench withdrew or changed an input beat before TREADY");

  a_apb_hold :
  assert property (@(posedge tb.clk) disable iff (!tb.rst_n)
                   tb.psel && tb.penable && !tb.pready |=>
                   tb.psel && tb.penable && $stable(tb.paddr) && $stable(tb.pwrite) &&
                   $stable(tb.pwdata))
  else fail("bench changed an APB access before PREADY");

endmodule
