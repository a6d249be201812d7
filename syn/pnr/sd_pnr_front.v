// Layout harness: reset synchronizer, ingress, issue and context wired as in sd_top
module sd_pnr_front (
    input  wire        clk,
    input  wire        rst_async_n,
    input  wire [63:0] s_axis_tdata,
    input  wire [ 7:0] s_axis_tkeep,
    input  wire [ 3:0] s_axis_tid,
    input  wire        s_axis_tlast,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire        reg_enable,
    input  wire        reg_abort_valid,
    input  wire [15:0] reg_abort_mask,
    input  wire        reg_release_valid,
    input  wire [15:0] reg_release_mask,
    input  wire        lp_out_valid,
    input  wire [ 3:0] lp_out_stream,
    input  wire        lp_out_final,
    input  wire [63:0] lp_out_hash,
    input  wire [16:0] lp_out_count,
    input  wire [47:0] lp_out_offset,
    input  wire [15:0] stg_room,
    input  wire        dsp_tag_room,
    input  wire [15:0] dsp_hold,
    output wire        ing_idle,
    output wire [15:0] ing_open,
    output wire [15:0] ing_drop,
    output wire [79:0] ing_inst_pending,
    output wire [ 3:0] ing_cnt_bytes,
    output wire        iss_rsv_valid,
    output wire [ 3:0] iss_rsv_stream,
    output wire        iss_rsv_final,
    output wire        iss_rsv_empty,
    output wire        iss_la_valid,
    output wire [63:0] iss_la_data,
    output wire        iss_valid,
    output wire [ 3:0] iss_stream,
    output wire [63:0] iss_data,
    output wire [ 3:0] iss_nbytes,
    output wire        iss_final,
    output wire [63:0] iss_hash,
    output wire [16:0] iss_count,
    output wire [47:0] iss_offset,
    output wire [63:0] iss_outgoing,
    output wire        front_idle
);

  wire        rst_core_n;
  wire [15:0] ing_queue_ready;
  wire [15:0] ing_head_final;
  wire [63:0] ing_head_nbytes;
  wire [63:0] ing_queue_rdata;
  wire [ 3:0] iss_stream_f3;
  wire        iss_final_f3;
  wire        iss_valid_f4;
  wire [ 3:0] iss_stream_f4;

  sd_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_core_n)
  );

  sd_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tid       (s_axis_tid),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .reg_enable       (reg_enable),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .reg_release_valid(reg_release_valid),
      .reg_release_mask (reg_release_mask),
      .lp_out_valid     (lp_out_valid),
      .lp_out_stream    (lp_out_stream),
      .lp_out_final     (lp_out_final),
      .iss_rsv_valid    (iss_rsv_valid),
      .iss_rsv_stream   (iss_rsv_stream),
      .ing_queue_ready  (ing_queue_ready),
      .ing_head_final   (ing_head_final),
      .ing_head_nbytes  (ing_head_nbytes),
      .ing_queue_rdata  (ing_queue_rdata),
      .ing_idle         (ing_idle),
      .ing_open         (ing_open),
      .ing_drop         (ing_drop),
      .ing_inst_pending (ing_inst_pending),
      .ing_cnt_bytes    (ing_cnt_bytes)
  );

  sd_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .reg_abort_valid(reg_abort_valid),
      .reg_abort_mask (reg_abort_mask),
      .ing_queue_ready(ing_queue_ready),
      .ing_head_final (ing_head_final),
      .ing_head_nbytes(ing_head_nbytes),
      .ing_queue_rdata(ing_queue_rdata),
      .ing_idle       (ing_idle),
      .stg_room       (stg_room),
      .dsp_tag_room   (dsp_tag_room),
      .dsp_hold       (dsp_hold),
      .iss_rsv_valid  (iss_rsv_valid),
      .iss_rsv_stream (iss_rsv_stream),
      .iss_rsv_final  (iss_rsv_final),
      .iss_rsv_empty  (iss_rsv_empty),
      .iss_la_valid   (iss_la_valid),
      .iss_la_data    (iss_la_data),
      .iss_stream_f3  (iss_stream_f3),
      .iss_final_f3   (iss_final_f3),
      .iss_valid_f4   (iss_valid_f4),
      .iss_stream_f4  (iss_stream_f4),
      .iss_valid      (iss_valid),
      .iss_stream     (iss_stream),
      .iss_data       (iss_data),
      .iss_nbytes     (iss_nbytes),
      .iss_final      (iss_final),
      .front_idle     (front_idle)
  );

  sd_context u_context (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .reg_abort_valid(reg_abort_valid),
      .reg_abort_mask (reg_abort_mask),
      .lp_out_valid   (lp_out_valid),
      .lp_out_stream  (lp_out_stream),
      .lp_out_hash    (lp_out_hash),
      .lp_out_count   (lp_out_count),
      .lp_out_offset  (lp_out_offset),
      .iss_la_valid   (iss_la_valid),
      .iss_stream_f3  (iss_stream_f3),
      .iss_final_f3   (iss_final_f3),
      .iss_valid_f4   (iss_valid_f4),
      .iss_stream_f4  (iss_stream_f4),
      .iss_valid      (iss_valid),
      .iss_stream     (iss_stream),
      .iss_data       (iss_data),
      .iss_hash       (iss_hash),
      .iss_count      (iss_count),
      .iss_offset     (iss_offset),
      .iss_outgoing   (iss_outgoing)
  );

endmodule
