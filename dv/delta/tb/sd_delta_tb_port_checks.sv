// Handshake, TKEEP and reset assertions on the ports of sd_delta

module sd_delta_tb_port_checks (
    sd_delta_tb_if tb
);

  import sd_delta_tb_pkg::error;

  // Edges since rst_n rose. The block leaves reset on the second one and its
  // registered outputs may follow one edge later.
  int reset_age;
  always @(posedge tb.clk or negedge tb.rst_n)
    if (!tb.rst_n) reset_age <= 0;
    else if (reset_age < 8) reset_age <= reset_age + 1;

  // Flops hold random values until the first edge in reset, because a reset
  // that starts low has no edge in simulation, so the checks start with the
  // second edge.
  wire in_reset = !tb.rst_n || reset_age < 2;
  wire check_quiet = in_reset && tb.cycle >= 2;
  wire running = tb.rst_n && reset_age >= 4;

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge tb.clk) check_quiet |->
                   !tb.s_axis_tready && !tb.pready && !tb.m_axis_delta_tvalid &&
                   !tb.m_axis_result_tvalid && !tb.irq)
  else
    error($sformatf("output high in reset: tready %0d pready %0d delta tvalid %0d result tvalid %0d irq %0d",
                    $sampled(tb.s_axis_tready), $sampled(tb.pready), $sampled(tb.m_axis_delta_tvalid),
                    $sampled(tb.m_axis_result_tvalid), $sampled(tb.irq)));

  // known handshakes once out of reset
  a_known :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   !$isunknown({tb.s_axis_tready, tb.m_axis_delta_tvalid, tb.m_axis_result_tvalid,
                                tb.pready, tb.irq}))
  else error("X on a valid, a ready or irq after reset");

  a_known_delta :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_delta_tvalid |->
                   !$isunknown({tb.m_axis_delta_tdata, tb.m_axis_delta_tkeep, tb.m_axis_delta_tid,
                                tb.m_axis_delta_tlast}))
  else error("X in a valid delta beat");

  a_known_result :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_result_tvalid |->
                   !$isunknown({tb.m_axis_result_tdata, tb.m_axis_result_tid, tb.m_axis_result_tlast}))
  else error("X in a valid record beat");

  a_known_apb :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.psel && tb.penable && tb.pready |-> !$isunknown({tb.prdata, tb.pslverr}))
  else error("X on PRDATA or PSLVERR in an APB access phase");

  a_apb_no_wait :
  assert property (@(posedge tb.clk) running && tb.psel && tb.penable |-> tb.pready)
  else error("PREADY low in an APB access phase outside reset");

  // delta stream
  a_delta_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_delta_tvalid && !tb.m_axis_delta_tready |=>
                   tb.m_axis_delta_tvalid && $stable(tb.m_axis_delta_tdata) &&
                   $stable(tb.m_axis_delta_tkeep) && $stable(tb.m_axis_delta_tid) &&
                   $stable(tb.m_axis_delta_tlast))
  else error("delta beat withdrawn or changed before TREADY");

  a_delta_keep_full :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_delta_tvalid && !tb.m_axis_delta_tlast |-> tb.m_axis_delta_tkeep == 8'hFF)
  else error($sformatf("delta beat without TLAST has TKEEP %08b", $sampled(tb.m_axis_delta_tkeep)));

  // The last beat keeps 0 to 7 low lanes.
  a_delta_keep_last :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_delta_tvalid && tb.m_axis_delta_tlast |->
                   tb.m_axis_delta_tkeep != 8'hFF &&
                   (tb.m_axis_delta_tkeep & (tb.m_axis_delta_tkeep + 8'd1)) == 8'h00)
  else error($sformatf("last delta beat has TKEEP %08b", $sampled(tb.m_axis_delta_tkeep)));

  a_delta_lanes_zero :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_delta_tvalid |->
                   (tb.m_axis_delta_tdata & ~{{8{tb.m_axis_delta_tkeep[7]}}, {8{tb.m_axis_delta_tkeep[6]}},
                                              {8{tb.m_axis_delta_tkeep[5]}}, {8{tb.m_axis_delta_tkeep[4]}},
                                              {8{tb.m_axis_delta_tkeep[3]}}, {8{tb.m_axis_delta_tkeep[2]}},
                                              {8{tb.m_axis_delta_tkeep[1]}}, {8{tb.m_axis_delta_tkeep[0]}}}) == 64'h0)
  else error("delta beat with an unkept lane not 0");

  // result stream
  a_result_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.m_axis_result_tvalid && !tb.m_axis_result_tready |=>
                   tb.m_axis_result_tvalid && $stable(tb.m_axis_result_tdata) &&
                   $stable(tb.m_axis_result_tid) && $stable(tb.m_axis_result_tlast))
  else error("record beat withdrawn or changed before TREADY");

  // the bench's own input stream and APB requests
  a_input_hold :
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.s_axis_tvalid && !tb.s_axis_tready |=>
                   tb.s_axis_tvalid && $stable(tb.s_axis_tdata) && $stable(tb.s_axis_tkeep) &&
                   $stable(tb.s_axis_tuser) && $stable(tb.s_axis_tid) && $stable(tb.s_axis_tlast))
  else error("bench withdrew or changed an input beat before TREADY");

  a_apb_hold :
  assert property (@(posedge tb.clk) disable iff (!tb.rst_n)
                   tb.psel && tb.penable && !tb.pready |=>
                   tb.psel && tb.penable && $stable(tb.paddr) && $stable(tb.pwrite) &&
                   $stable(tb.pwdata))
  else error("bench changed an APB access before PREADY");

endmodule
