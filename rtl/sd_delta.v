// Stord-CDC delta engine top level. Packed beats flow from ingress through the
// anchor unit to the sketch, the anchor table and the store. The match unit
// takes the table's candidates, reads both parts from the store and sends
// instructions to the emit unit, and the result unit sends one record per job
// in job order. All units share one clock and the synchronized reset.
module sd_delta (
    input  wire        clk,
    input  wire        rst_n,
    // data in
    input  wire [63:0] s_axis_tdata,
    input  wire [ 7:0] s_axis_tkeep,
    input  wire        s_axis_tuser,
    input  wire [ 7:0] s_axis_tid,
    input  wire        s_axis_tlast,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    // delta out
    output wire [63:0] m_axis_delta_tdata,
    output wire [ 7:0] m_axis_delta_tkeep,
    output wire [ 7:0] m_axis_delta_tid,
    output wire        m_axis_delta_tlast,
    output wire        m_axis_delta_tvalid,
    input  wire        m_axis_delta_tready,
    // records out
    output wire [63:0] m_axis_result_tdata,
    output wire [ 7:0] m_axis_result_tid,
    output wire        m_axis_result_tlast,
    output wire        m_axis_result_tvalid,
    input  wire        m_axis_result_tready,
    // registers
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_delta_params.vh"
  `include "sd_delta_record.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                          rst_core_n;

  // configuration
  wire                          cfg_enable;
  wire [   SD_DELTA_MASK_W-1:0] cfg_anchor_mask;
  wire [  SD_DELTA_LIMIT_W-1:0] cfg_delta_limit;
  wire                          blk_idle;

  // ingress
  wire                          ing_valid;
  wire                          ing_ready;
  wire [   SD_DELTA_BEAT_W-1:0] ing_data;
  wire [  SD_DELTA_COUNT_W-1:0] ing_count;
  wire [    SD_DELTA_POS_W-1:0] ing_pos;
  wire                          ing_first;
  wire                          ing_last;
  wire                          ing_base;
  wire                          ing_delta;
  wire [    SD_DELTA_TAG_W-1:0] ing_tag;
  wire                          ing_job_valid;
  wire [    SD_DELTA_TAG_W-1:0] ing_job_tag;
  wire [ SD_DELTA_STATUS_W-1:0] ing_job_status;
  wire [  SD_DELTA_LEN32_W-1:0] ing_job_base_len;
  wire [  SD_DELTA_LEN32_W-1:0] ing_job_target_len;
  wire                          ing_idle;

  // anchor
  wire                          anc_valid;
  wire                          anc_ready;
  wire [   SD_DELTA_BEAT_W-1:0] anc_data;
  wire [  SD_DELTA_COUNT_W-1:0] anc_count;
  wire [    SD_DELTA_POS_W-1:0] anc_pos;
  wire                          anc_first;
  wire                          anc_last;
  wire                          anc_base;
  wire                          anc_delta;
  wire [    SD_DELTA_TAG_W-1:0] anc_tag;
  wire                          anc_hit;
  wire [   SD_DELTA_BPOS_W-1:0] anc_hit_pos;
  wire [   SD_DELTA_HASH_W-1:0] anc_hit_hash;
  wire [ SD_DELTA_WINDOW_W-1:0] anc_hit_window;
  wire                          anc_idle;

  // sketch
  wire                          sk_ready;
  wire                          sk_valid;
  wire [SD_DELTA_COUNT32_W-1:0] sk_anchors;
  wire [     SD_DELTA_SF_W-1:0] sk_sf0;
  wire [     SD_DELTA_SF_W-1:0] sk_sf1;
  wire [     SD_DELTA_SF_W-1:0] sk_sf2;
  wire                          sk_idle;

  // anchor table
  wire                          tbl_ready;
  wire                          tbl_cand_valid;
  wire                          tbl_cand_ready;
  wire                          tbl_cand_end;
  wire [    SD_DELTA_POS_W-1:0] tbl_cand_tpos;
  wire [   SD_DELTA_BPOS_W-1:0] tbl_cand_bpos;
  wire [ SD_DELTA_WINDOW_W-1:0] tbl_cand_window;
  wire [    SD_DELTA_TAG_W-1:0] tbl_cand_tag;
  wire [    SD_DELTA_POS_W-1:0] tbl_front_pos;
  wire                          tbl_clear_done;
  wire                          tbl_clearing;
  wire                          tbl_idle;
  wire                          tbl_end_taken;

  // store
  wire                          st_ready;
  wire [   SD_DELTA_BEAT_W-1:0] st_base_rd_data;
  wire [   SD_DELTA_BEAT_W-1:0] st_twin_rd_data;
  wire [    SD_DELTA_POS_W-1:0] st_twin_wpos;
  wire                          st_twin_done;
  wire [    SD_DELTA_POS_W-1:0] st_base_len;
  wire                          st_idle;

  // match
  wire                          mt_base_rd_valid;
  wire [   SD_DELTA_BPOS_W-1:0] mt_base_rd_addr;
  wire                          mt_twin_rd_valid;
  wire [    SD_DELTA_POS_W-1:0] mt_twin_rd_addr;
  wire [    SD_DELTA_POS_W-1:0] mt_free_pos;
  wire                          mt_base_free;
  wire                          mt_idle;
  wire                          mt_ins_valid;
  wire                          mt_ins_ready;
  wire [    SD_DELTA_INS_W-1:0] mt_ins_kind;
  wire [   SD_DELTA_BPOS_W-1:0] mt_ins_offset;
  wire [    SD_DELTA_POS_W-1:0] mt_ins_length;
  wire [   SD_DELTA_BEAT_W-1:0] mt_ins_data;
  wire [    SD_DELTA_TAG_W-1:0] mt_ins_tag;

  // emit
  wire                          em_job_valid;
  wire [  SD_DELTA_LIMIT_W-1:0] em_delta_len;
  wire [  SD_DELTA_LIMIT_W-1:0] em_copies;
  wire [  SD_DELTA_LIMIT_W-1:0] em_inserts;
  wire [  SD_DELTA_LIMIT_W-1:0] em_copy_bytes;
  wire [  SD_DELTA_LIMIT_W-1:0] em_insert_bytes;
  wire                          em_over_limit;
  wire                          em_idle;

  // result
  wire                          res_credit_return;
  wire                          res_done;
  wire [ SD_DELTA_STATUS_W-1:0] res_status;
  wire [  SD_DELTA_LEN32_W-1:0] res_base_len;
  wire [  SD_DELTA_LEN32_W-1:0] res_target_len;
  wire [  SD_DELTA_LIMIT_W-1:0] res_delta_len;
  wire [  SD_DELTA_LIMIT_W-1:0] res_copies;
  wire [  SD_DELTA_LIMIT_W-1:0] res_inserts;
  wire [  SD_DELTA_LIMIT_W-1:0] res_copy_bytes;
  wire                          res_idle;

  // reset release
  sd_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_core_n)
  );

  assign anc_ready = sk_ready & tbl_ready & st_ready;
  assign tbl_end_taken = tbl_cand_valid & tbl_cand_ready & tbl_cand_end;
  assign blk_idle  = ing_idle & anc_idle & sk_idle & tbl_idle & st_idle & mt_idle & em_idle & res_idle;

  // registers
  sd_delta_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .cfg_enable     (cfg_enable),
      .cfg_anchor_mask(cfg_anchor_mask),
      .cfg_delta_limit(cfg_delta_limit),
      .blk_idle       (blk_idle),
      .tbl_clearing   (tbl_clearing),
      .res_done       (res_done),
      .res_status     (res_status),
      .res_base_len   (res_base_len),
      .res_target_len (res_target_len),
      .res_delta_len  (res_delta_len),
      .res_copies     (res_copies),
      .res_inserts    (res_inserts),
      .res_copy_bytes (res_copy_bytes)
  );

  // packing and framing
  sd_delta_ingress u_ingress (
      .clk               (clk),
      .rst_n             (rst_core_n),
      .cfg_enable        (cfg_enable),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tid        (s_axis_tid),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .tbl_clear_done    (tbl_clear_done),
      .res_credit_return (res_credit_return),
      .ing_valid         (ing_valid),
      .ing_ready         (ing_ready),
      .ing_data          (ing_data),
      .ing_count         (ing_count),
      .ing_pos           (ing_pos),
      .ing_first         (ing_first),
      .ing_last          (ing_last),
      .ing_base          (ing_base),
      .ing_delta         (ing_delta),
      .ing_tag           (ing_tag),
      .ing_job_valid     (ing_job_valid),
      .ing_job_tag       (ing_job_tag),
      .ing_job_status    (ing_job_status),
      .ing_job_base_len  (ing_job_base_len),
      .ing_job_target_len(ing_job_target_len),
      .ing_idle          (ing_idle)
  );

  // window hashes and anchor pick
  sd_delta_anchor u_anchor (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .cfg_anchor_mask(cfg_anchor_mask),
      .ing_valid      (ing_valid),
      .ing_ready      (ing_ready),
      .ing_data       (ing_data),
      .ing_count      (ing_count),
      .ing_pos        (ing_pos),
      .ing_first      (ing_first),
      .ing_last       (ing_last),
      .ing_base       (ing_base),
      .ing_delta      (ing_delta),
      .ing_tag        (ing_tag),
      .anc_valid      (anc_valid),
      .anc_ready      (anc_ready),
      .anc_data       (anc_data),
      .anc_count      (anc_count),
      .anc_pos        (anc_pos),
      .anc_first      (anc_first),
      .anc_last       (anc_last),
      .anc_base       (anc_base),
      .anc_delta      (anc_delta),
      .anc_tag        (anc_tag),
      .anc_hit        (anc_hit),
      .anc_hit_pos    (anc_hit_pos),
      .anc_hit_hash   (anc_hit_hash),
      .anc_hit_window (anc_hit_window),
      .anc_idle       (anc_idle)
  );

  // super-features
  sd_delta_sketch u_sketch (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .anc_valid   (anc_valid),
      .anc_ready   (anc_ready),
      .anc_last    (anc_last),
      .anc_base    (anc_base),
      .anc_hit     (anc_hit),
      .anc_hit_hash(anc_hit_hash),
      .sk_ready    (sk_ready),
      .sk_valid    (sk_valid),
      .sk_anchors  (sk_anchors),
      .sk_sf0      (sk_sf0),
      .sk_sf1      (sk_sf1),
      .sk_sf2      (sk_sf2),
      .sk_idle     (sk_idle)
  );

  // anchor table and candidate queue
  sd_delta_table u_table (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .anc_valid      (anc_valid),
      .anc_ready      (anc_ready),
      .anc_count      (anc_count),
      .anc_pos        (anc_pos),
      .anc_first      (anc_first),
      .anc_last       (anc_last),
      .anc_base       (anc_base),
      .anc_delta      (anc_delta),
      .anc_tag        (anc_tag),
      .anc_hit        (anc_hit),
      .anc_hit_pos    (anc_hit_pos),
      .anc_hit_hash   (anc_hit_hash),
      .anc_hit_window (anc_hit_window),
      .tbl_ready      (tbl_ready),
      .tbl_cand_valid (tbl_cand_valid),
      .tbl_cand_ready (tbl_cand_ready),
      .tbl_cand_end   (tbl_cand_end),
      .tbl_cand_tpos  (tbl_cand_tpos),
      .tbl_cand_bpos  (tbl_cand_bpos),
      .tbl_cand_window(tbl_cand_window),
      .tbl_cand_tag   (tbl_cand_tag),
      .tbl_front_pos  (tbl_front_pos),
      .tbl_clear_done (tbl_clear_done),
      .tbl_clearing   (tbl_clearing),
      .tbl_idle       (tbl_idle)
  );

  // base buffer and target window
  sd_delta_store u_store (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .anc_valid       (anc_valid),
      .anc_ready       (anc_ready),
      .anc_data        (anc_data),
      .anc_count       (anc_count),
      .anc_pos         (anc_pos),
      .anc_first       (anc_first),
      .anc_last        (anc_last),
      .anc_base        (anc_base),
      .anc_delta       (anc_delta),
      .st_ready        (st_ready),
      .mt_base_rd_valid(mt_base_rd_valid),
      .mt_base_rd_addr (mt_base_rd_addr),
      .st_base_rd_data (st_base_rd_data),
      .mt_twin_rd_valid(mt_twin_rd_valid),
      .mt_twin_rd_addr (mt_twin_rd_addr),
      .st_twin_rd_data (st_twin_rd_data),
      .st_twin_wpos    (st_twin_wpos),
      .st_twin_done    (st_twin_done),
      .st_base_len     (st_base_len),
      .mt_free_pos     (mt_free_pos),
      .mt_base_free    (mt_base_free),
      .mt_idle         (mt_idle),
      .tbl_end_taken   (tbl_end_taken),
      .st_idle         (st_idle)
  );

  // cursor, compares and instruction decisions
  sd_delta_match u_match (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .tbl_cand_valid  (tbl_cand_valid),
      .tbl_cand_ready  (tbl_cand_ready),
      .tbl_cand_end    (tbl_cand_end),
      .tbl_cand_tpos   (tbl_cand_tpos),
      .tbl_cand_bpos   (tbl_cand_bpos),
      .tbl_cand_window (tbl_cand_window),
      .tbl_cand_tag    (tbl_cand_tag),
      .tbl_front_pos   (tbl_front_pos),
      .mt_base_rd_valid(mt_base_rd_valid),
      .mt_base_rd_addr (mt_base_rd_addr),
      .st_base_rd_data (st_base_rd_data),
      .mt_twin_rd_valid(mt_twin_rd_valid),
      .mt_twin_rd_addr (mt_twin_rd_addr),
      .st_twin_rd_data (st_twin_rd_data),
      .st_twin_wpos    (st_twin_wpos),
      .st_twin_done    (st_twin_done),
      .st_base_len     (st_base_len),
      .mt_free_pos     (mt_free_pos),
      .mt_base_free    (mt_base_free),
      .mt_idle         (mt_idle),
      .mt_ins_valid    (mt_ins_valid),
      .mt_ins_ready    (mt_ins_ready),
      .mt_ins_kind     (mt_ins_kind),
      .mt_ins_offset   (mt_ins_offset),
      .mt_ins_length   (mt_ins_length),
      .mt_ins_data     (mt_ins_data),
      .mt_ins_tag      (mt_ins_tag)
  );

  // delta packing and limit
  sd_delta_emit u_emit (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .cfg_delta_limit    (cfg_delta_limit),
      .mt_ins_valid       (mt_ins_valid),
      .mt_ins_ready       (mt_ins_ready),
      .mt_ins_kind        (mt_ins_kind),
      .mt_ins_offset      (mt_ins_offset),
      .mt_ins_length      (mt_ins_length),
      .mt_ins_data        (mt_ins_data),
      .mt_ins_tag         (mt_ins_tag),
      .m_axis_delta_tdata (m_axis_delta_tdata),
      .m_axis_delta_tkeep (m_axis_delta_tkeep),
      .m_axis_delta_tid   (m_axis_delta_tid),
      .m_axis_delta_tlast (m_axis_delta_tlast),
      .m_axis_delta_tvalid(m_axis_delta_tvalid),
      .m_axis_delta_tready(m_axis_delta_tready),
      .em_job_valid       (em_job_valid),
      .em_delta_len       (em_delta_len),
      .em_copies          (em_copies),
      .em_inserts         (em_inserts),
      .em_copy_bytes      (em_copy_bytes),
      .em_insert_bytes    (em_insert_bytes),
      .em_over_limit      (em_over_limit),
      .em_idle            (em_idle)
  );

  // records in job order
  sd_delta_result u_result (
      .clk                 (clk),
      .rst_n               (rst_core_n),
      .ing_job_valid       (ing_job_valid),
      .ing_job_tag         (ing_job_tag),
      .ing_job_status      (ing_job_status),
      .ing_job_base_len    (ing_job_base_len),
      .ing_job_target_len  (ing_job_target_len),
      .sk_valid            (sk_valid),
      .sk_anchors          (sk_anchors),
      .sk_sf0              (sk_sf0),
      .sk_sf1              (sk_sf1),
      .sk_sf2              (sk_sf2),
      .em_job_valid        (em_job_valid),
      .em_delta_len        (em_delta_len),
      .em_copies           (em_copies),
      .em_inserts          (em_inserts),
      .em_copy_bytes       (em_copy_bytes),
      .em_insert_bytes     (em_insert_bytes),
      .em_over_limit       (em_over_limit),
      .m_axis_result_tdata (m_axis_result_tdata),
      .m_axis_result_tid   (m_axis_result_tid),
      .m_axis_result_tlast (m_axis_result_tlast),
      .m_axis_result_tvalid(m_axis_result_tvalid),
      .m_axis_result_tready(m_axis_result_tready),
      .res_credit_return   (res_credit_return),
      .res_done            (res_done),
      .res_status          (res_status),
      .res_base_len        (res_base_len),
      .res_target_len      (res_target_len),
      .res_delta_len       (res_delta_len),
      .res_copies          (res_copies),
      .res_inserts         (res_inserts),
      .res_copy_bytes      (res_copy_bytes),
      .res_idle            (res_idle)
  );

endmodule
