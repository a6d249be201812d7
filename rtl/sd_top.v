// Stord-CDC top level. Beats flow from the ingress queues through the issue
// front end and the eight-stage boundary loop into the staging rings; dispatch
// feeds the chunks to the SHA-256 bank, the index resolves each digest over
// AXI4 and the record unit sends the results in cut order. All units share one
// clock and the synchronized reset.
module sd_top (
    input  wire         clk,
    input  wire         rst_n,
    // data in
    input  wire [ 63:0] s_axis_tdata,
    input  wire [  7:0] s_axis_tkeep,
    input  wire [  3:0] s_axis_tid,
    input  wire         s_axis_tlast,
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    // records out
    output wire [ 63:0] m_axis_tdata,
    output wire [  3:0] m_axis_tid,
    output wire         m_axis_tlast,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    // index memory
    output wire [ 47:0] m_axi_araddr,
    output wire [  3:0] m_axi_arid,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [127:0] m_axi_rdata,
    input  wire [  3:0] m_axi_rid,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  3:0] m_axi_awid,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    // registers
    input  wire [ 11:0] paddr,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 31:0] pwdata,
    input  wire [  3:0] pstrb,
    input  wire [  2:0] pprot,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    output wire         irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                            rst_core_n;

  // configuration and control
  wire                            reg_enable;
  wire [            SD_LEN_W-1:0] reg_min_size;
  wire [            SD_LEN_W-1:0] reg_avg_size;
  wire [            SD_LEN_W-1:0] reg_max_size;
  wire [           SD_HASH_W-1:0] reg_mask_strict;
  wire [           SD_HASH_W-1:0] reg_mask_loose;
  wire                            reg_gear_we;
  wire [          SD_GEAR_AW-1:0] reg_gear_addr;
  wire [           SD_HASH_W-1:0] reg_gear_wdata;
  wire [       SD_AXI_ADDR_W-1:0] reg_index_base;
  wire [    SD_BUCKET_BITS_W-1:0] reg_bucket_bits;
  wire [    SD_CHAIN_LIMIT_W-1:0] reg_chain_limit;
  wire                            reg_locator_we;
  wire [        SD_LOCATOR_W-1:0] reg_locator_wdata;
  wire                            reg_free_push;
  wire [       SD_AXI_ADDR_W-1:0] reg_free_addr;
  wire                            reg_abort_valid;
  wire [      SD_NUM_STREAMS-1:0] reg_abort_mask;
  wire                            reg_release_valid;
  wire [      SD_NUM_STREAMS-1:0] reg_release_mask;

  // ingress to issue
  wire [      SD_NUM_STREAMS-1:0] ing_queue_ready;
  wire [      SD_NUM_STREAMS-1:0] ing_head_final;
  wire [SD_NUM_STREAMS*SD_NBYTES_W-1:0] ing_head_nbytes;
  wire [           SD_BEAT_W-1:0] ing_queue_rdata;
  wire                            ing_idle;
  wire [      SD_NUM_STREAMS-1:0] ing_open;
  wire [      SD_NUM_STREAMS-1:0] ing_drop;
  wire [SD_NUM_STREAMS*SD_INST_W-1:0] ing_inst_pending;
  wire [         SD_NBYTES_W-1:0] ing_cnt_bytes;

  // issue front end
  wire                            iss_rsv_valid;
  wire [         SD_STREAM_W-1:0] iss_rsv_stream;
  wire                            iss_rsv_final;
  wire                            iss_rsv_empty;
  wire                            iss_la_valid;
  wire [           SD_BEAT_W-1:0] iss_la_data;
  wire [         SD_STREAM_W-1:0] iss_stream_f3;
  wire                            iss_final_f3;
  wire                            iss_valid_f4;
  wire [         SD_STREAM_W-1:0] iss_stream_f4;
  wire                            iss_valid;
  wire [         SD_STREAM_W-1:0] iss_stream;
  wire [           SD_BEAT_W-1:0] iss_data;
  wire [         SD_NBYTES_W-1:0] iss_nbytes;
  wire                            iss_final;
  wire [           SD_HASH_W-1:0] iss_hash;
  wire [            SD_LEN_W-1:0] iss_count;
  wire [         SD_OFFSET_W-1:0] iss_offset;
  wire [           SD_BEAT_W-1:0] iss_outgoing;
  wire                            front_idle;

  // loop output
  wire                            lp_out_valid;
  wire [         SD_STREAM_W-1:0] lp_out_stream;
  wire [           SD_BEAT_W-1:0] lp_out_data;
  wire [         SD_NBYTES_W-1:0] lp_out_nbytes;
  wire                            lp_out_final;
  wire [         SD_OFFSET_W-1:0] lp_out_base;
  wire [           SD_HASH_W-1:0] lp_out_hash;
  wire [            SD_LEN_W-1:0] lp_out_count;
  wire [         SD_OFFSET_W-1:0] lp_out_offset;
  wire                            lp_out_open;
  wire [                     2:0] lp_out_open_pos;
  wire                            lp_out_cut;
  wire [                     2:0] lp_out_cut_pos;
  wire [                     1:0] lp_out_cut_reason;
  wire [            SD_LEN_W-1:0] lp_out_cut_len;
  wire                            lp_out_end;
  wire [            SD_LEN_W-1:0] lp_out_end_len;
  wire                            lp_idle;
  // The per-stream busy vector only feeds the loop's bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) wire [SD_NUM_STREAMS-1:0] lp_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // staging and dispatch
  wire [      SD_NUM_STREAMS-1:0] stg_room;
  wire                            dsp_tag_room;
  wire [      SD_NUM_STREAMS-1:0] dsp_hold;
  wire                            dsp_blk_valid;
  wire [           SD_SLOT_W-1:0] dsp_blk_slot;
  wire [          SD_BLOCK_W-1:0] dsp_blk_data;
  wire                            dsp_blk_first;
  wire                            dsp_blk_last;
  wire [            SD_TAG_W-1:0] dsp_blk_tag;
  wire [        SD_NUM_SLOTS-1:0] dsp_slot_kill;
  wire                            dsp_app0_valid;
  wire [            SD_TAG_W-1:0] dsp_app0_tag;
  wire [         SD_STREAM_W-1:0] dsp_app0_stream;
  wire [                     1:0] dsp_app0_kind;
  wire [         SD_OFFSET_W-1:0] dsp_app0_offset;
  wire [                     7:0] dsp_app0_count;
  wire                            dsp_app1_valid;
  wire [            SD_TAG_W-1:0] dsp_app1_tag;
  wire [         SD_STREAM_W-1:0] dsp_app1_stream;
  wire [                     1:0] dsp_app1_kind;
  wire [         SD_OFFSET_W-1:0] dsp_app1_offset;
  wire [                     7:0] dsp_app1_count;
  wire                            dsp_close0_valid;
  wire [            SD_TAG_W-1:0] dsp_close0_tag;
  wire [            SD_LEN_W-1:0] dsp_close0_len;
  wire [                     1:0] dsp_close0_reason;
  wire                            dsp_close1_valid;
  wire [            SD_TAG_W-1:0] dsp_close1_tag;
  wire [            SD_LEN_W-1:0] dsp_close1_len;
  wire [                     1:0] dsp_close1_reason;
  wire                            dsp_drop_valid;
  wire [            SD_TAG_W-1:0] dsp_drop_tag;
  wire                            stg_idle;
  wire                            dsp_idle;

  // SHA-256 bank
  wire [        SD_NUM_SLOTS-1:0] sha_buf_empty;
  wire [        SD_NUM_SLOTS-1:0] sha_blk_start;
  wire [        SD_NUM_SLOTS-1:0] sha_slot_done;
  wire                            sha_dig_valid;
  wire [            SD_TAG_W-1:0] sha_dig_tag;
  wire [         SD_DIGEST_W-1:0] sha_dig_data;
  wire                            sha_idle;

  // index
  wire                            idx_dig_ready;
  wire                            idx_res_valid;
  wire [            SD_TAG_W-1:0] idx_res_tag;
  wire [                     2:0] idx_res_result;
  wire [        SD_LOCATOR_W-1:0] idx_res_locator;
  wire [        SD_LOCATOR_W-1:0] idx_locator_next;
  wire                            idx_free_full;
  wire [     SD_FREE_LEVEL_W-1:0] idx_free_level;
  wire                            idx_evt_probe;
  wire                            idx_evt_merged;
  wire                            idx_evt_read;
  wire                            idx_evt_chain_read;
  wire                            idx_evt_spill;
  wire                            idx_evt_free_empty;
  wire                            idx_evt_index_error;
  wire                            idx_evt_chain_error;
  wire                            idx_idle;

  // records
  wire                            rec_free_valid;
  wire [            SD_TAG_W-1:0] rec_free_tag;
  wire                            rec_idle;
  wire                            rec_evt_chunk;
  wire                            rec_evt_new;
  wire                            rec_evt_duplicate;
  wire                            rec_evt_error;
  wire                            rec_evt_abort;
  wire [         SD_STREAM_W-1:0] rec_evt_abort_stream;

  wire                            blk_idle;

  // reset release
  sd_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_core_n)
  );

  assign blk_idle = ing_idle & front_idle & lp_idle & stg_idle & dsp_idle & sha_idle & idx_idle
      & rec_idle;

  // registers
  sd_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .reg_enable         (reg_enable),
      .reg_min_size       (reg_min_size),
      .reg_avg_size       (reg_avg_size),
      .reg_max_size       (reg_max_size),
      .reg_mask_strict    (reg_mask_strict),
      .reg_mask_loose     (reg_mask_loose),
      .reg_gear_we        (reg_gear_we),
      .reg_gear_addr      (reg_gear_addr),
      .reg_gear_wdata     (reg_gear_wdata),
      .reg_index_base     (reg_index_base),
      .reg_bucket_bits    (reg_bucket_bits),
      .reg_chain_limit    (reg_chain_limit),
      .reg_locator_we     (reg_locator_we),
      .reg_locator_wdata  (reg_locator_wdata),
      .reg_free_push      (reg_free_push),
      .reg_free_addr      (reg_free_addr),
      .reg_abort_valid    (reg_abort_valid),
      .reg_abort_mask     (reg_abort_mask),
      .reg_release_valid  (reg_release_valid),
      .reg_release_mask   (reg_release_mask),
      .idx_locator_next   (idx_locator_next),
      .idx_free_full      (idx_free_full),
      .idx_free_level     (idx_free_level),
      .blk_idle           (blk_idle),
      .ing_open           (ing_open),
      .ing_drop           (ing_drop),
      .ing_cnt_bytes      (ing_cnt_bytes),
      .rec_evt_chunk      (rec_evt_chunk),
      .rec_evt_new        (rec_evt_new),
      .rec_evt_duplicate  (rec_evt_duplicate),
      .rec_evt_error      (rec_evt_error),
      .rec_evt_abort      (rec_evt_abort),
      .rec_evt_abort_stream(rec_evt_abort_stream),
      .idx_evt_probe      (idx_evt_probe),
      .idx_evt_merged     (idx_evt_merged),
      .idx_evt_read       (idx_evt_read),
      .idx_evt_chain_read (idx_evt_chain_read),
      .idx_evt_spill      (idx_evt_spill),
      .idx_evt_free_empty (idx_evt_free_empty),
      .idx_evt_index_error(idx_evt_index_error),
      .idx_evt_chain_error(idx_evt_chain_error)
  );

  // ingress queues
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

  // issue scheduler and front end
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

  // per-stream rolling state and history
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

  // boundary loop
  sd_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .iss_la_valid     (iss_la_valid),
      .iss_la_data      (iss_la_data),
      .iss_valid        (iss_valid),
      .iss_stream       (iss_stream),
      .iss_data         (iss_data),
      .iss_nbytes       (iss_nbytes),
      .iss_final        (iss_final),
      .iss_hash         (iss_hash),
      .iss_count        (iss_count),
      .iss_offset       (iss_offset),
      .iss_outgoing     (iss_outgoing),
      .reg_min_size     (reg_min_size),
      .reg_avg_size     (reg_avg_size),
      .reg_max_size     (reg_max_size),
      .reg_mask_strict  (reg_mask_strict),
      .reg_mask_loose   (reg_mask_loose),
      .reg_gear_we      (reg_gear_we),
      .reg_gear_addr    (reg_gear_addr),
      .reg_gear_wdata   (reg_gear_wdata),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .lp_out_valid     (lp_out_valid),
      .lp_out_stream    (lp_out_stream),
      .lp_out_data      (lp_out_data),
      .lp_out_nbytes    (lp_out_nbytes),
      .lp_out_final     (lp_out_final),
      .lp_out_base      (lp_out_base),
      .lp_out_hash      (lp_out_hash),
      .lp_out_count     (lp_out_count),
      .lp_out_offset    (lp_out_offset),
      .lp_out_open      (lp_out_open),
      .lp_out_open_pos  (lp_out_open_pos),
      .lp_out_cut       (lp_out_cut),
      .lp_out_cut_pos   (lp_out_cut_pos),
      .lp_out_cut_reason(lp_out_cut_reason),
      .lp_out_cut_len   (lp_out_cut_len),
      .lp_out_end       (lp_out_end),
      .lp_out_end_len   (lp_out_end_len),
      .lp_idle          (lp_idle),
      .lp_busy          (lp_busy)
  );

  // staging rings, tags, grants and block builder
  sd_staging u_staging (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .lp_out_valid     (lp_out_valid),
      .lp_out_stream    (lp_out_stream),
      .lp_out_data      (lp_out_data),
      .lp_out_nbytes    (lp_out_nbytes),
      .lp_out_final     (lp_out_final),
      .lp_out_base      (lp_out_base),
      .lp_out_open      (lp_out_open),
      .lp_out_open_pos  (lp_out_open_pos),
      .lp_out_cut       (lp_out_cut),
      .lp_out_cut_pos   (lp_out_cut_pos),
      .lp_out_cut_reason(lp_out_cut_reason),
      .lp_out_cut_len   (lp_out_cut_len),
      .lp_out_end       (lp_out_end),
      .lp_out_end_len   (lp_out_end_len),
      .iss_rsv_valid    (iss_rsv_valid),
      .iss_rsv_stream   (iss_rsv_stream),
      .iss_rsv_final    (iss_rsv_final),
      .iss_rsv_empty    (iss_rsv_empty),
      .stg_room         (stg_room),
      .dsp_tag_room     (dsp_tag_room),
      .dsp_hold         (dsp_hold),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .ing_inst_pending (ing_inst_pending),
      .dsp_blk_valid    (dsp_blk_valid),
      .dsp_blk_slot     (dsp_blk_slot),
      .dsp_blk_data     (dsp_blk_data),
      .dsp_blk_first    (dsp_blk_first),
      .dsp_blk_last     (dsp_blk_last),
      .dsp_blk_tag      (dsp_blk_tag),
      .dsp_slot_kill    (dsp_slot_kill),
      .sha_buf_empty    (sha_buf_empty),
      .sha_blk_start    (sha_blk_start),
      .sha_slot_done    (sha_slot_done),
      .dsp_app0_valid   (dsp_app0_valid),
      .dsp_app0_tag     (dsp_app0_tag),
      .dsp_app0_stream  (dsp_app0_stream),
      .dsp_app0_kind    (dsp_app0_kind),
      .dsp_app0_offset  (dsp_app0_offset),
      .dsp_app0_count   (dsp_app0_count),
      .dsp_app1_valid   (dsp_app1_valid),
      .dsp_app1_tag     (dsp_app1_tag),
      .dsp_app1_stream  (dsp_app1_stream),
      .dsp_app1_kind    (dsp_app1_kind),
      .dsp_app1_offset  (dsp_app1_offset),
      .dsp_app1_count   (dsp_app1_count),
      .dsp_close0_valid (dsp_close0_valid),
      .dsp_close0_tag   (dsp_close0_tag),
      .dsp_close0_len   (dsp_close0_len),
      .dsp_close0_reason(dsp_close0_reason),
      .dsp_close1_valid (dsp_close1_valid),
      .dsp_close1_tag   (dsp_close1_tag),
      .dsp_close1_len   (dsp_close1_len),
      .dsp_close1_reason(dsp_close1_reason),
      .dsp_drop_valid   (dsp_drop_valid),
      .dsp_drop_tag     (dsp_drop_tag),
      .rec_free_valid   (rec_free_valid),
      .rec_free_tag     (rec_free_tag),
      .stg_idle         (stg_idle),
      .dsp_idle         (dsp_idle)
  );

  // SHA-256 engines
  sd_sha_bank u_sha_bank (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .dsp_blk_valid(dsp_blk_valid),
      .dsp_blk_slot (dsp_blk_slot),
      .dsp_blk_data (dsp_blk_data),
      .dsp_blk_first(dsp_blk_first),
      .dsp_blk_last (dsp_blk_last),
      .dsp_blk_tag  (dsp_blk_tag),
      .sha_buf_empty(sha_buf_empty),
      .sha_blk_start(sha_blk_start),
      .sha_slot_done(sha_slot_done),
      .dsp_slot_kill(dsp_slot_kill),
      .sha_dig_valid(sha_dig_valid),
      .sha_dig_tag  (sha_dig_tag),
      .sha_dig_data (sha_dig_data),
      .idx_dig_ready(idx_dig_ready),
      .sha_idle     (sha_idle)
  );

  // dedup index
  sd_index u_index (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .sha_dig_valid      (sha_dig_valid),
      .sha_dig_tag        (sha_dig_tag),
      .sha_dig_data       (sha_dig_data),
      .idx_dig_ready      (idx_dig_ready),
      .idx_res_valid      (idx_res_valid),
      .idx_res_tag        (idx_res_tag),
      .idx_res_result     (idx_res_result),
      .idx_res_locator    (idx_res_locator),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arid         (m_axi_arid),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .reg_index_base     (reg_index_base),
      .reg_bucket_bits    (reg_bucket_bits),
      .reg_chain_limit    (reg_chain_limit),
      .reg_locator_we     (reg_locator_we),
      .reg_locator_wdata  (reg_locator_wdata),
      .idx_locator_next   (idx_locator_next),
      .reg_free_push      (reg_free_push),
      .reg_free_addr      (reg_free_addr),
      .idx_free_full      (idx_free_full),
      .idx_free_level     (idx_free_level),
      .idx_evt_probe      (idx_evt_probe),
      .idx_evt_merged     (idx_evt_merged),
      .idx_evt_read       (idx_evt_read),
      .idx_evt_chain_read (idx_evt_chain_read),
      .idx_evt_spill      (idx_evt_spill),
      .idx_evt_free_empty (idx_evt_free_empty),
      .idx_evt_index_error(idx_evt_index_error),
      .idx_evt_chain_error(idx_evt_chain_error),
      .idx_idle           (idx_idle)
  );

  // records
  sd_record u_record (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .dsp_app0_valid   (dsp_app0_valid),
      .dsp_app0_tag     (dsp_app0_tag),
      .dsp_app0_stream  (dsp_app0_stream),
      .dsp_app0_kind    (dsp_app0_kind),
      .dsp_app0_offset  (dsp_app0_offset),
      .dsp_app0_count   (dsp_app0_count),
      .dsp_app1_valid   (dsp_app1_valid),
      .dsp_app1_tag     (dsp_app1_tag),
      .dsp_app1_stream  (dsp_app1_stream),
      .dsp_app1_kind    (dsp_app1_kind),
      .dsp_app1_offset  (dsp_app1_offset),
      .dsp_app1_count   (dsp_app1_count),
      .dsp_close0_valid (dsp_close0_valid),
      .dsp_close0_tag   (dsp_close0_tag),
      .dsp_close0_len   (dsp_close0_len),
      .dsp_close0_reason(dsp_close0_reason),
      .dsp_close1_valid (dsp_close1_valid),
      .dsp_close1_tag   (dsp_close1_tag),
      .dsp_close1_len   (dsp_close1_len),
      .dsp_close1_reason(dsp_close1_reason),
      .dsp_drop_valid   (dsp_drop_valid),
      .dsp_drop_tag     (dsp_drop_tag),
      .rec_free_valid   (rec_free_valid),
      .rec_free_tag     (rec_free_tag),
      .sha_dig_valid    (sha_dig_valid),
      .sha_dig_tag      (sha_dig_tag),
      .sha_dig_data     (sha_dig_data),
      .idx_dig_ready    (idx_dig_ready),
      .idx_res_valid    (idx_res_valid),
      .idx_res_tag      (idx_res_tag),
      .idx_res_result   (idx_res_result),
      .idx_res_locator  (idx_res_locator),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tid       (m_axis_tid),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .rec_idle         (rec_idle),
      .rec_evt_chunk    (rec_evt_chunk),
      .rec_evt_new      (rec_evt_new),
      .rec_evt_duplicate(rec_evt_duplicate),
      .rec_evt_error    (rec_evt_error),
      .rec_evt_abort    (rec_evt_abort),
      .rec_evt_abort_stream(rec_evt_abort_stream)
  );

endmodule
