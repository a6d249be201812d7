// Result records in job order. The ingress, sketch and emit reports of a job
// arrive at different times, so each waits in its own queue of four, the credit
// limit. Once the head job has all its parts (the emit report only for a job
// with a base) its eight beats are loaded one per cycle into the output register.
module sd_delta_result (
    input  wire        clk,
    input  wire        rst_n,
    // ingress report
    input  wire        ing_job_valid,
    input  wire [ 7:0] ing_job_tag,
    input  wire [15:0] ing_job_status,
    input  wire [31:0] ing_job_base_len,
    input  wire [31:0] ing_job_target_len,
    // sketch report
    input  wire        sk_valid,
    input  wire [31:0] sk_anchors,
    input  wire [63:0] sk_sf0,
    input  wire [63:0] sk_sf1,
    input  wire [63:0] sk_sf2,
    // emit report
    input  wire        em_job_valid,
    input  wire [16:0] em_delta_len,
    input  wire [16:0] em_copies,
    input  wire [16:0] em_inserts,
    input  wire [16:0] em_copy_bytes,
    input  wire [16:0] em_insert_bytes,
    input  wire        em_over_limit,
    // records out
    output wire [63:0] m_axis_result_tdata,
    output wire [ 7:0] m_axis_result_tid,
    output wire        m_axis_result_tlast,
    output wire        m_axis_result_tvalid,
    input  wire        m_axis_result_tready,
    // record done
    output wire        res_credit_return,
    output wire        res_done,
    output wire [15:0] res_status,
    output wire [31:0] res_base_len,
    output wire [31:0] res_target_len,
    output wire [16:0] res_delta_len,
    output wire [16:0] res_copies,
    output wire [16:0] res_inserts,
    output wire [16:0] res_copy_bytes,
    output wire        res_idle
);

  `include "sd_delta_params.vh"
  `include "sd_delta_record.vh"

  localparam integer LEN_W = SD_DELTA_LEN32_W;
  localparam integer CNT_W = SD_DELTA_LIMIT_W;
  localparam integer BEAT_W = SD_DELTA_BEAT_W;
  localparam integer TAG_W = SD_DELTA_TAG_W;
  localparam integer STATUS_W = SD_DELTA_STATUS_W;
  localparam integer ING_W = TAG_W + STATUS_W + 2 * LEN_W;
  localparam integer SK_W = SD_DELTA_COUNT32_W + 3 * SD_DELTA_SF_W;
  localparam integer EM_W = 5 * CNT_W + 1;
  localparam integer FIFO_AW = 2;
  localparam integer BEAT_NUM_W = 3;
  localparam integer LAST_BEAT_INT = SD_DELTA_RECORD_BEATS - 1;
  localparam [BEAT_NUM_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_NUM_W-1:0];

  // report queues
  wire [ING_W-1:0] ing_head;
  wire [ SK_W-1:0] sk_head;
  wire [ EM_W-1:0] em_head;
  wire             ing_empty;
  wire             sk_empty;
  wire             em_empty;
  wire             record_pop;

  sd_delta_result_fifo #(
      .WIDTH(ING_W),
      .DEPTH(SD_DELTA_CREDITS),
      .AW   (FIFO_AW)
  ) u_ing_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (ing_job_valid),
      .fifo_push_data({ing_job_tag, ing_job_status, ing_job_base_len, ing_job_target_len}),
      .fifo_pop      (record_pop),
      .fifo_head     (ing_head),
      .fifo_empty    (ing_empty)
  );

  sd_delta_result_fifo #(
      .WIDTH(SK_W),
      .DEPTH(SD_DELTA_CREDITS),
      .AW   (FIFO_AW)
  ) u_sk_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (sk_valid),
      .fifo_push_data({sk_anchors, sk_sf0, sk_sf1, sk_sf2}),
      .fifo_pop      (record_pop),
      .fifo_head     (sk_head),
      .fifo_empty    (sk_empty)
  );

  wire head_has_base = ing_head[ING_W-TAG_W-STATUS_W+SD_DELTA_ST_HAS_BASE];

  sd_delta_result_fifo #(
      .WIDTH(EM_W),
      .DEPTH(SD_DELTA_CREDITS),
      .AW   (FIFO_AW)
  ) u_em_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(em_job_valid),
      .fifo_push_data({
        em_over_limit, em_delta_len, em_copies, em_inserts, em_copy_bytes, em_insert_bytes
      }),
      .fifo_pop(record_pop && head_has_base),
      .fifo_head(em_head),
      .fifo_empty(em_empty)
  );

  // head job fields
  wire [   TAG_W-1:0] head_tag = ing_head[ING_W-1-:TAG_W];
  wire [STATUS_W-1:0] head_ing_status = ing_head[2*LEN_W+:STATUS_W];
  wire [   LEN_W-1:0] head_base_len = ing_head[LEN_W+:LEN_W];
  wire [   LEN_W-1:0] head_target_len = ing_head[0+:LEN_W];

  wire [SD_DELTA_COUNT32_W-1:0] head_anchors = sk_head[3*SD_DELTA_SF_W+:SD_DELTA_COUNT32_W];
  wire [SD_DELTA_SF_W-1:0] head_sf0 = sk_head[2*SD_DELTA_SF_W+:SD_DELTA_SF_W];
  wire [SD_DELTA_SF_W-1:0] head_sf1 = sk_head[SD_DELTA_SF_W+:SD_DELTA_SF_W];
  wire [SD_DELTA_SF_W-1:0] head_sf2 = sk_head[0+:SD_DELTA_SF_W];

  // A sketch job has no emit report, so its delta fields read as zero.
  wire [EM_W-1:0] head_em = head_has_base ? em_head : {EM_W{1'b0}};
  wire head_over_limit = head_em[5*CNT_W];
  wire [CNT_W-1:0] head_delta_len = head_em[4*CNT_W+:CNT_W];
  wire [CNT_W-1:0] head_copies = head_em[3*CNT_W+:CNT_W];
  wire [CNT_W-1:0] head_inserts = head_em[2*CNT_W+:CNT_W];
  wire [CNT_W-1:0] head_copy_bytes = head_em[CNT_W+:CNT_W];
  wire [CNT_W-1:0] head_insert_bytes = head_em[0+:CNT_W];

  reg [STATUS_W-1:0] head_status;

  always @* begin
    head_status = head_ing_status;
    head_status[SD_DELTA_ST_NO_ANCHOR] = head_anchors == {SD_DELTA_COUNT32_W{1'b0}};
    head_status[SD_DELTA_ST_OVER_LIMIT] = head_over_limit;
  end

  wire                  head_complete = !ing_empty && !sk_empty && (!head_has_base || !em_empty);

  // beat select
  reg  [BEAT_NUM_W-1:0] beat_q;
  reg  [    BEAT_W-1:0] beat_data;

  always @* begin
    case (beat_q)
      SD_DELTA_REC_STATUS[BEAT_NUM_W-1:0]:
      beat_data = {{(32 - CNT_W) {1'b0}}, head_delta_len, {(32 - STATUS_W) {1'b0}}, head_status};
      SD_DELTA_REC_LENGTHS[BEAT_NUM_W-1:0]: beat_data = {head_target_len, head_base_len};
      SD_DELTA_REC_COUNTS[BEAT_NUM_W-1:0]:
      beat_data = {{(32 - CNT_W) {1'b0}}, head_inserts, {(32 - CNT_W) {1'b0}}, head_copies};
      SD_DELTA_REC_BYTES[BEAT_NUM_W-1:0]:
      beat_data = {
        {(32 - CNT_W) {1'b0}}, head_insert_bytes, {(32 - CNT_W) {1'b0}}, head_copy_bytes
      };
      SD_DELTA_REC_ANCHORS[BEAT_NUM_W-1:0]: beat_data = {32'd0, head_anchors};
      SD_DELTA_REC_SF0[BEAT_NUM_W-1:0]: beat_data = head_sf0;
      SD_DELTA_REC_SF1[BEAT_NUM_W-1:0]: beat_data = head_sf1;
      default: beat_data = head_sf2;
    endcase
  end

  // output register
  reg                 out_valid_q;
  reg                 out_last_q;
  reg  [  BEAT_W-1:0] out_data_q;
  reg  [   TAG_W-1:0] out_tag_q;
  reg  [STATUS_W-1:0] done_status_q;
  reg  [   LEN_W-1:0] done_base_len_q;
  reg  [   LEN_W-1:0] done_target_len_q;
  reg  [   CNT_W-1:0] done_delta_len_q;
  reg  [   CNT_W-1:0] done_copies_q;
  reg  [   CNT_W-1:0] done_inserts_q;
  reg  [   CNT_W-1:0] done_copy_bytes_q;

  wire                out_transfer = out_valid_q && m_axis_result_tready;
  wire                load = head_complete && (!out_valid_q || m_axis_result_tready);
  wire                load_last = load && beat_q == LAST_BEAT;

  // The heads leave as the last beat is loaded, and the fields the registers
  // need at its transfer are kept aside until then.
  assign record_pop = load_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= {BEAT_NUM_W{1'b0}};
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_tag_q   <= {TAG_W{1'b0}};
      out_data_q  <= {BEAT_W{1'b0}};
    end else begin
      if (load) begin
        beat_q      <= beat_q + 1'b1;
        out_valid_q <= 1'b1;
        out_last_q  <= load_last;
        out_tag_q   <= head_tag;
        out_data_q  <= beat_data;
      end else if (out_transfer) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_status_q     <= {STATUS_W{1'b0}};
      done_base_len_q   <= {LEN_W{1'b0}};
      done_target_len_q <= {LEN_W{1'b0}};
      done_delta_len_q  <= {CNT_W{1'b0}};
      done_copies_q     <= {CNT_W{1'b0}};
      done_inserts_q    <= {CNT_W{1'b0}};
      done_copy_bytes_q <= {CNT_W{1'b0}};
    end else if (load_last) begin
      done_status_q     <= head_status;
      done_base_len_q   <= head_base_len;
      done_target_len_q <= head_target_len;
      done_delta_len_q  <= head_delta_len;
      done_copies_q     <= head_copies;
      done_inserts_q    <= head_inserts;
      done_copy_bytes_q <= head_copy_bytes;
    end
  end

  assign m_axis_result_tvalid = out_valid_q;
  assign m_axis_result_tdata = out_data_q;
  assign m_axis_result_tid = out_tag_q;
  assign m_axis_result_tlast = out_last_q;

  assign res_done = out_transfer && out_last_q;
  assign res_credit_return = res_done;
  assign res_status = done_status_q;
  assign res_base_len = done_base_len_q;
  assign res_target_len = done_target_len_q;
  assign res_delta_len = done_delta_len_q;
  assign res_copies = done_copies_q;
  assign res_inserts = done_inserts_q;
  assign res_copy_bytes = done_copy_bytes_q;

  assign res_idle = ing_empty && sk_empty && em_empty && !out_valid_q;

endmodule
