// Test plan cover points of sd_top, bound in the coverage build only
module sd_cover_points (
    input logic        clk,
    input logic        rst_n,
    input logic        rst_core_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        s_axis_tlast,
    input logic [ 7:0] s_axis_tkeep,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        psel,
    input logic [15:0] ing_open,
    input logic        lp_out_valid,
    input logic        lp_out_cut,
    input logic [ 2:0] lp_out_cut_pos,
    input logic [ 1:0] lp_out_cut_reason,
    input logic [16:0] lp_out_cut_len,
    input logic [16:0] reg_max_size,
    input logic [15:0] lp_busy,
    input logic        reg_abort_valid,
    input logic [15:0] reg_abort_mask,
    input logic [15:0] open_valid,
    input logic [15:0] open_granted,
    input logic        idx_res_valid,
    input logic [ 2:0] idx_res_result,
    input logic        idx_evt_merged,
    input logic        idx_evt_chain_read,
    input logic        idx_evt_free_empty
);

  `include "sd_params.vh"

  // cuts at beat edges
  c_cut_last_byte :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      lp_out_valid && lp_out_cut && lp_out_cut_pos == 3'd7);

  c_cut_first_byte :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      lp_out_valid && lp_out_cut && lp_out_cut_pos == 3'd0);

  // segmentation and lanes
  c_tkeep_gap :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      s_axis_tvalid && s_axis_tready && (s_axis_tkeep & (s_axis_tkeep + 8'd1)) != 8'd0);

  c_tkeep_empty_last :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      s_axis_tvalid && s_axis_tready && s_axis_tlast && s_axis_tkeep == 8'd0);

  // forced cuts
  c_max_cut :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      lp_out_valid && lp_out_cut && lp_out_cut_reason == SD_REASON_MAX);

  c_match_at_max :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      lp_out_valid && lp_out_cut && lp_out_cut_reason == SD_REASON_MATCH
      && lp_out_cut_len == reg_max_size);

  // equal digests in flight
  c_merge :
  cover property (@(posedge clk) disable iff (!rst_core_n) idx_evt_merged);

  // abort of a stream with beats in the loop and its open chunk in a hash slot
  c_abort_loop_and_slot :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      reg_abort_valid && (lp_busy & open_valid & open_granted & reg_abort_mask) != '0);

  // index outcomes
  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      idx_res_valid && idx_res_result == SD_RESULT_READ_ERROR);

  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      idx_res_valid && idx_res_result == SD_RESULT_WRITE_ERROR);

  c_chain_error :
  cover property (@(posedge clk) disable iff (!rst_core_n)
      idx_res_valid && idx_res_result == SD_RESULT_CHAIN_ERROR);

  c_chain_read :
  cover property (@(posedge clk) disable iff (!rst_core_n) idx_evt_chain_read);

  c_free_empty :
  cover property (@(posedge clk) disable iff (!rst_core_n) idx_evt_free_empty);

  // back-pressure and reset
  c_record_stall :
  cover property (@(posedge clk) disable iff (!rst_core_n) m_axis_tvalid && !m_axis_tready);

  // Sampled on the raw reset, which is what a test drives, because the
  // synchronized reset clears ing_open before it can be seen.
  c_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(ing_open) != '0);

  c_access_after_reset :
  cover property (@(posedge clk) rst_core_n && !$past(rst_core_n) && (psel || s_axis_tvalid));

endmodule

bind sd_top sd_cover_points u_cover_points (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_core_n        (rst_core_n),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .s_axis_tlast      (s_axis_tlast),
    .s_axis_tkeep      (s_axis_tkeep),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .psel              (psel),
    .ing_open          (ing_open),
    .lp_out_valid      (lp_out_valid),
    .lp_out_cut        (lp_out_cut),
    .lp_out_cut_pos    (lp_out_cut_pos),
    .lp_out_cut_reason (lp_out_cut_reason),
    .lp_out_cut_len    (lp_out_cut_len),
    .reg_max_size      (reg_max_size),
    .lp_busy           (u_loop.lp_busy),
    .reg_abort_valid   (reg_abort_valid),
    .reg_abort_mask    (reg_abort_mask),
    .open_valid        (u_staging.u_dispatch.open_valid_q),
    .open_granted      (u_staging.u_dispatch.open_granted_q),
    .idx_res_valid     (idx_res_valid),
    .idx_res_result    (idx_res_result),
    .idx_evt_merged    (idx_evt_merged),
    .idx_evt_chain_read(idx_evt_chain_read),
    .idx_evt_free_empty(idx_evt_free_empty)
);
