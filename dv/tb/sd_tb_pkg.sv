// Top-level testbench classes for sd_top

`timescale 1ns / 1ps

package sd_tb_pkg;

  `include "sd_params.vh"
  `include "sd_record.vh"
  `include "sd_bucket.vh"
  `include "sd_regs.vh"

  // The audit calls the memory back through tb_mem_read64, so the export and
  // the context imports are declared here, next to the memory they read.
  `define SD_MODEL_TB_MEM
  `include "sd_model_dpi.svh"
  `undef SD_MODEL_TB_MEM

  typedef virtual sd_tb_if sd_vif_t;

  // test outcome
  string test_name = "unnamed";
  bit    test_failed = 0;

  function automatic void fail(string reason);
    if (!test_failed) begin
      test_failed = 1;
      $display("SD_TEST_RESULT: FAIL %s %s", test_name, reason);
    end
    $fatal(1, "%s", reason);
  endfunction

  function automatic void pass();
    if (!test_failed) $display("SD_TEST_RESULT: PASS %s", test_name);
  endfunction

  function automatic void note(string text);
    $display("[%s] %s", test_name, text);
  endfunction

  // helpers
  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint unsigned random64();
    return {$urandom, $urandom};
  endfunction

  function automatic string hex256(bit [255:0] value);
    return $sformatf("%064h", value);
  endfunction

  // Digest bytes in SHA-256 output order, the first eight by default
  function automatic string digest_text(bit [255:0] digest, int bytes = 8);
    string text = "";
    for (int i = 0; i < bytes; i++) text = {text, $sformatf("%02h", digest[8*i+:8])};
    return text;
  endfunction

  // Random mask with the given number of bits among bits high..low.
  function automatic longint unsigned random_mask(int ones, int high, int low);
    longint unsigned mask = 0;
    int placed = 0;
    while (placed < ones) begin
      int bit_index = low + ($urandom % (high - low + 1));
      if (!mask[bit_index]) begin
        mask[bit_index] = 1'b1;
        placed++;
      end
    end
    return mask;
  endfunction

  // Memory seen by the audit
  class sd_mem_view;
    virtual function longint unsigned read64(longint unsigned addr);
      return 0;
    endfunction
  endclass

  sd_mem_view mem_view;

  function automatic longint unsigned tb_mem_read64(longint unsigned addr);
    if (mem_view == null) return 0;
    return mem_view.read64(addr);
  endfunction

  `include "sd_record_item.svh"
  `include "sd_apb_driver.svh"
  `include "sd_scoreboard.svh"
  `include "sd_axis_source.svh"
  `include "sd_record_sink.svh"
  `include "sd_axi_memory.svh"
  `include "sd_env.svh"

endpackage
