// Top-level testbench of sd_delta

`timescale 1ns / 1ps

module sd_delta_tb_top;

  import sd_delta_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  sd_delta_tb_if tb (.clk(clk));

  sd_delta dut (
      .clk                 (clk),
      .rst_n               (tb.rst_n),
      .s_axis_tdata        (tb.s_axis_tdata),
      .s_axis_tkeep        (tb.s_axis_tkeep),
      .s_axis_tuser        (tb.s_axis_tuser),
      .s_axis_tid          (tb.s_axis_tid),
      .s_axis_tlast        (tb.s_axis_tlast),
      .s_axis_tvalid       (tb.s_axis_tvalid),
      .s_axis_tready       (tb.s_axis_tready),
      .m_axis_delta_tdata  (tb.m_axis_delta_tdata),
      .m_axis_delta_tkeep  (tb.m_axis_delta_tkeep),
      .m_axis_delta_tid    (tb.m_axis_delta_tid),
      .m_axis_delta_tlast  (tb.m_axis_delta_tlast),
      .m_axis_delta_tvalid (tb.m_axis_delta_tvalid),
      .m_axis_delta_tready (tb.m_axis_delta_tready),
      .m_axis_result_tdata (tb.m_axis_result_tdata),
      .m_axis_result_tid   (tb.m_axis_result_tid),
      .m_axis_result_tlast (tb.m_axis_result_tlast),
      .m_axis_result_tvalid(tb.m_axis_result_tvalid),
      .m_axis_result_tready(tb.m_axis_result_tready),
      .paddr               (tb.paddr),
      .psel                (tb.psel),
      .penable             (tb.penable),
      .pwrite              (tb.pwrite),
      .pwdata              (tb.pwdata),
      .pstrb               (tb.pstrb),
      .pprot               (tb.pprot),
      .prdata              (tb.prdata),
      .pready              (tb.pready),
      .pslverr             (tb.pslverr),
      .irq                 (tb.irq)
  );

  sd_delta_tb_port_checks checks (.tb(tb));

  // The test files below see env, tb and clk. Each defines
  // run_<group>_test(name, found), which runs the named test when the file
  // owns it and returns when its stimulus is done; finish() then waits for
  // every record and delta and prints the result line. Module tasks are
  // inlined into this initial block, and gcc takes many minutes over one
  // long function, so the tests themselves are best written as class methods.
  sd_delta_env env;
  int unsigned seed = 1;

  `include "sd_delta_data_tests.svh"
  `include "sd_delta_ctrl_tests.svh"
  `include "sd_delta_cover_tests.svh"
  `include "sd_delta_first_access_tests.svh"

  // cycle watchdog
  longint max_cycles = 50000000;
  always @(posedge clk)
    if (tb.cycle > max_cycles) fail($sformatf("cycle limit of %0d reached", max_cycles));

  initial begin
    string test;
    bit found_data, found_ctrl, found_cover, found_first;
    if (!$value$plusargs("TEST=%s", test)) test = "identical";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_errors=%d", error_limit));
    void'($urandom(seed));
    test_name = {"delta_", test};
    note($sformatf("seed %0d", seed));

    // An edge on rst_n, so the asynchronous resets act before the first clock.
    tb.rst_n = 1'b1;
    #1;
    tb.rst_n = 1'b0;

    // The synchronized reset inside may start low from a random initial
    // state and then has no edge, so the bound checkers wait for the first
    // clock edge.
    $assertoff(0, dut);
    fork
      begin
        @(posedge clk);
        @(negedge clk);
        $asserton(0, dut);
      end
    join_none

    env = new(tb);
    env.start();
    run_data_test(test, found_data);
    if (!found_data) run_ctrl_test(test, found_ctrl);
    if (!found_data && !found_ctrl) run_cover_test(test, found_cover);
    if (!found_data && !found_ctrl && !found_cover) run_first_access_test(test, found_first);
    if (!found_data && !found_ctrl && !found_cover && !found_first) fail({"unknown test ", test});
    env.finish();
  end

endmodule
