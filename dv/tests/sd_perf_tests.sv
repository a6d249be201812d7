// End-to-end perf tests of sd_top

`timescale 1ns / 1ps

package sd_perf_tests_pkg;

  import sd_tb_pkg::*;

  class sd_perf_tests;
    sd_vif_t vif;

    function new(sd_vif_t vif);
      this.vif = vif;
    endfunction

    function bit has(string name);
      return 1'b0;
    endfunction

    task run(string name);
      fail({"unknown test ", name});
    endtask
  endclass

endpackage
