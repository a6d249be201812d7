// AXI4-Stream slave of the delta engine. Accepted beats wait in a two-entry
// buffer, have their kept bytes compacted, and are merged with the part's
// residue of 0 to 7 bytes into packed beats of 8 bytes at 8-aligned part
// positions. The merge stage also frames parts and jobs and sends the job's
// record fields to the result unit at the end of every target part.
module sd_delta_ingress (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_enable,
    input  wire        tbl_clear_done,
    input  wire        res_credit_return,
    input  wire [63:0] s_axis_tdata,
    input  wire [ 7:0] s_axis_tkeep,
    input  wire        s_axis_tuser,
    input  wire [ 7:0] s_axis_tid,
    input  wire        s_axis_tlast,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    output reg         ing_valid,
    input  wire        ing_ready,
    output reg  [63:0] ing_data,
    output reg  [ 3:0] ing_count,
    output reg  [16:0] ing_pos,
    output reg         ing_first,
    output reg         ing_last,
    output reg         ing_base,
    output reg         ing_delta,
    output reg  [ 7:0] ing_tag,
    output reg         ing_job_valid,
    output reg  [ 7:0] ing_job_tag,
    output reg  [15:0] ing_job_status,
    output reg  [31:0] ing_job_base_len,
    output reg  [31:0] ing_job_target_len,
    output wire        ing_idle
);

  `include "sd_delta_params.vh"
  `include "sd_delta_record.vh"

  localparam integer BYTE_W = 8;
  localparam integer RESIDUE_BYTES = SD_DELTA_BEAT_BYTES - 1;
  localparam integer RESIDUE_W = RESIDUE_BYTES * BYTE_W;
  localparam integer RESIDUE_LEN_W = 3;
  localparam integer MERGED_W = SD_DELTA_BEAT_W + RESIDUE_W;
  localparam integer LEN_W = SD_DELTA_LEN32_W;
  localparam integer BASES_W = 2;
  localparam [SD_DELTA_CREDIT_W-1:0] CREDITS_FULL = SD_DELTA_CREDITS[SD_DELTA_CREDIT_W-1:0];
  localparam [SD_DELTA_CREDIT_W-1:0] CREDIT_ONE = {{(SD_DELTA_CREDIT_W - 1) {1'b0}}, 1'b1};
  localparam [SD_DELTA_COUNT_W-1:0] COUNT_FULL = SD_DELTA_BEAT_BYTES[SD_DELTA_COUNT_W-1:0];
  localparam [SD_DELTA_POS_W-1:0] POS_STEP = SD_DELTA_BEAT_BYTES[SD_DELTA_POS_W-1:0];
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [BASES_W-1:0] BASES_TWO = 2'd2;

  // port state
  reg part_start_q;
  reg part_base_q;
  reg [SD_DELTA_TAG_W-1:0] part_tag_q;
  reg [SD_DELTA_CREDIT_W-1:0] credits_q;
  reg tready_q;

  // input buffer, entry 0 is the head
  reg [1:0] buf_valid_q;
  reg [1:0] buf_last_q;
  reg [1:0] buf_base_q;
  reg [SD_DELTA_BEAT_W-1:0] buf_data_q[0:1];
  reg [SD_DELTA_KEEP_W-1:0] buf_keep_q[0:1];
  reg [SD_DELTA_TAG_W-1:0] buf_tag_q[0:1];

  // compacted beat
  reg cmp_valid_q;
  reg cmp_last_q;
  reg cmp_base_q;
  reg [SD_DELTA_TAG_W-1:0] cmp_tag_q;
  reg [SD_DELTA_COUNT_W-1:0] cmp_count_q;
  reg [SD_DELTA_BEAT_W-1:0] cmp_data_q;

  // merge state of the open part
  reg [RESIDUE_W-1:0] res_data_q;
  reg [RESIDUE_LEN_W-1:0] res_len_q;
  reg [SD_DELTA_POS_W-1:0] pos_q;
  reg [LEN_W-1:0] len_q;

  // job state, from the base parts seen since the last target
  reg [BASES_W-1:0] job_bases_q;
  reg job_has_base_q;
  reg job_base_too_long_q;
  reg [LEN_W-1:0] job_base_len_q;

  // port acceptance and credits
  wire credit_none = credits_q == {SD_DELTA_CREDIT_W{1'b0}};
  wire credit_hold = part_start_q && !s_axis_tuser && credit_none;
  wire accept = s_axis_tvalid && s_axis_tready;
  wire credit_take = accept && part_start_q && !s_axis_tuser;

  // TUSER is only looked at on a part's first beat with no credit left, to
  // let a base part in while a target would have to wait.
  assign s_axis_tready = tready_q && cfg_enable && tbl_clear_done && !credit_hold;

  wire accept_base = part_start_q ? s_axis_tuser : part_base_q;
  wire [SD_DELTA_TAG_W-1:0] accept_tag = part_start_q ? s_axis_tid : part_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_start_q <= 1'b1;
      part_base_q <= 1'b0;
      part_tag_q <= {SD_DELTA_TAG_W{1'b0}};
      credits_q <= CREDITS_FULL;
    end else begin
      if (accept) begin
        part_start_q <= s_axis_tlast;
        part_base_q  <= accept_base;
        part_tag_q   <= accept_tag;
      end
      if (credit_take && !res_credit_return) begin
        credits_q <= credits_q - CREDIT_ONE;
      end else if (res_credit_return && !credit_take) begin
        credits_q <= credits_q + CREDIT_ONE;
      end
    end
  end

  // input buffer
  wire cmp_take;
  wire buf_pop = buf_valid_q[0] && cmp_take;
  wire buf_shift = buf_pop && buf_valid_q[1];
  wire buf_fill0 = accept && (!buf_valid_q[0] || (buf_pop && !buf_valid_q[1]));
  wire buf_fill1 = accept && !buf_fill0;
  wire [1:0] buf_valid_next = {
    buf_fill1 || (buf_valid_q[1] && !buf_pop),
    buf_fill0 || buf_shift || (buf_valid_q[0] && !buf_pop)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q <= 2'b00;
      tready_q <= 1'b0;
    end else begin
      buf_valid_q <= buf_valid_next;
      tready_q <= !buf_valid_next[1];
    end
  end

  always @(posedge clk) begin
    if (buf_fill0) begin
      buf_data_q[0] <= s_axis_tdata;
      buf_keep_q[0] <= s_axis_tkeep;
      buf_last_q[0] <= s_axis_tlast;
      buf_base_q[0] <= accept_base;
      buf_tag_q[0]  <= accept_tag;
    end else if (buf_shift) begin
      buf_data_q[0] <= buf_data_q[1];
      buf_keep_q[0] <= buf_keep_q[1];
      buf_last_q[0] <= buf_last_q[1];
      buf_base_q[0] <= buf_base_q[1];
      buf_tag_q[0]  <= buf_tag_q[1];
    end
    if (buf_fill1) begin
      buf_data_q[1] <= s_axis_tdata;
      buf_keep_q[1] <= s_axis_tkeep;
      buf_last_q[1] <= s_axis_tlast;
      buf_base_q[1] <= accept_base;
      buf_tag_q[1]  <= accept_tag;
    end
  end

  // keep compaction of the head beat
  reg [ SD_DELTA_BEAT_W-1:0] compact_data;
  reg [SD_DELTA_COUNT_W-1:0] compact_count;
  always @* begin : b_compact
    integer i;
    integer j;
    reg [SD_DELTA_COUNT_W-1:0] rank[0:SD_DELTA_BEAT_BYTES-1];
    compact_count = {SD_DELTA_COUNT_W{1'b0}};
    for (i = 0; i < SD_DELTA_BEAT_BYTES; i = i + 1) begin
      rank[i] = compact_count;
      compact_count = compact_count + {{(SD_DELTA_COUNT_W - 1) {1'b0}}, buf_keep_q[0][i]};
    end
    compact_data = {SD_DELTA_BEAT_W{1'b0}};
    for (j = 0; j < SD_DELTA_BEAT_BYTES; j = j + 1) begin
      for (i = j; i < SD_DELTA_BEAT_BYTES; i = i + 1) begin
        if (buf_keep_q[0][i] && rank[i] == j[SD_DELTA_COUNT_W-1:0]) begin
          compact_data[BYTE_W*j+:BYTE_W] = compact_data[BYTE_W*j+:BYTE_W] |
              buf_data_q[0][BYTE_W*i+:BYTE_W];
        end
      end
    end
  end

  // residue merge
  reg [MERGED_W-1:0] merged;
  always @* begin : b_merge
    integer j;
    merged = {{RESIDUE_W{1'b0}}, cmp_data_q} << {res_len_q, 3'b000};
    for (j = 0; j < RESIDUE_BYTES; j = j + 1) begin
      if (j[RESIDUE_LEN_W-1:0] < res_len_q) begin
        merged[BYTE_W*j+:BYTE_W] = res_data_q[BYTE_W*j+:BYTE_W];
      end
    end
  end

  wire [SD_DELTA_COUNT_W-1:0] total = {1'b0, res_len_q} + cmp_count_q;
  wire total_full = total[SD_DELTA_COUNT_W-1];
  wire total_over = total_full && (total[RESIDUE_LEN_W-1:0] != {RESIDUE_LEN_W{1'b0}});
  wire emit = total_full || cmp_last_q;

  // A TLAST beat with more than 8 bytes merged sends a full beat first and
  // stays in the compaction register, emptied, to send the rest as the last.
  wire split = cmp_last_q && total_over;
  wire beat_last = cmp_last_q && !total_over;
  wire pos_in_range = !pos_q[SD_DELTA_POS_W-1];
  wire need_out = emit && (pos_in_range || beat_last);
  wire out_free = !ing_valid || ing_ready;
  wire mrg_go = cmp_valid_q && (out_free || !need_out);
  wire load_out = mrg_go && need_out;
  wire part_end = mrg_go && beat_last;
  assign cmp_take = !cmp_valid_q || (mrg_go && !split);

  // part length, every byte counted and saturating
  wire [LEN_W:0] len_sum = {1'b0, len_q} + {{(LEN_W + 1 - SD_DELTA_COUNT_W) {1'b0}}, cmp_count_q};
  wire [LEN_W-1:0] len_next = len_sum[LEN_W] ? LEN_MAX : len_sum[LEN_W-1:0];
  wire len_too_long = |len_sum[LEN_W:SD_DELTA_POS_W] ||
      (len_sum[SD_DELTA_POS_W-1] && |len_sum[SD_DELTA_POS_W-2:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
      cmp_last_q  <= 1'b0;
      cmp_count_q <= {SD_DELTA_COUNT_W{1'b0}};
    end else if (cmp_take) begin
      cmp_valid_q <= buf_valid_q[0];
      cmp_last_q  <= buf_last_q[0];
      cmp_count_q <= compact_count;
    end else if (mrg_go) begin
      cmp_count_q <= {SD_DELTA_COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (cmp_take) begin
      cmp_data_q <= compact_data;
      cmp_base_q <= buf_base_q[0];
      cmp_tag_q  <= buf_tag_q[0];
    end else if (mrg_go) begin
      cmp_data_q <= {SD_DELTA_BEAT_W{1'b0}};
    end
  end

  // part position and length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_len_q <= {RESIDUE_LEN_W{1'b0}};
      pos_q <= {SD_DELTA_POS_W{1'b0}};
      len_q <= {LEN_W{1'b0}};
    end else if (mrg_go) begin
      if (beat_last) begin
        res_len_q <= {RESIDUE_LEN_W{1'b0}};
        pos_q <= {SD_DELTA_POS_W{1'b0}};
        len_q <= {LEN_W{1'b0}};
      end else begin
        res_len_q <= total[RESIDUE_LEN_W-1:0];
        len_q <= len_next;
        if (emit && pos_in_range) begin
          pos_q <= pos_q + POS_STEP;
        end
      end
    end
  end

  // Residue bytes at and above the length are never read, so they need no reset.
  always @(posedge clk) begin
    if (mrg_go) begin
      res_data_q <= total_full ? merged[MERGED_W-1:SD_DELTA_BEAT_W] : merged[RESIDUE_W-1:0];
    end
  end

  // job framing
  wire job_end = part_end && !cmp_base_q;
  wire base_end = part_end && cmp_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_bases_q <= {BASES_W{1'b0}};
      job_has_base_q <= 1'b0;
      job_base_too_long_q <= 1'b0;
      job_base_len_q <= {LEN_W{1'b0}};
    end else if (job_end) begin
      job_bases_q <= {BASES_W{1'b0}};
      job_has_base_q <= 1'b0;
      job_base_too_long_q <= 1'b0;
      job_base_len_q <= {LEN_W{1'b0}};
    end else if (base_end) begin
      if (job_bases_q != BASES_TWO) begin
        job_bases_q <= job_bases_q + 1'b1;
      end
      job_has_base_q <= len_next != {LEN_W{1'b0}} && !len_too_long;
      job_base_too_long_q <= len_too_long;
      job_base_len_q <= len_next;
    end
  end

  reg [SD_DELTA_STATUS_W-1:0] job_status;
  always @* begin
    job_status = {SD_DELTA_STATUS_W{1'b0}};
    job_status[SD_DELTA_ST_HAS_BASE] = job_has_base_q;
    job_status[SD_DELTA_ST_BASE_REPLACED] = job_bases_q == BASES_TWO;
    job_status[SD_DELTA_ST_BASE_TOO_LONG] = job_base_too_long_q;
    job_status[SD_DELTA_ST_TARGET_TOO_LONG] = len_too_long;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_job_valid <= 1'b0;
    end else begin
      ing_job_valid <= job_end;
    end
  end

  always @(posedge clk) begin
    if (job_end) begin
      ing_job_tag <= cmp_tag_q;
      ing_job_status <= job_status;
      ing_job_base_len <= job_base_len_q;
      ing_job_target_len <= len_next;
    end
  end

  // packed beat out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid <= 1'b0;
    end else if (out_free) begin
      ing_valid <= load_out;
    end
  end

  // Beats from position 65,536 on are dropped, and the last one goes out
  // empty so that the part still ends downstream.
  always @(posedge clk) begin
    if (load_out) begin
      ing_data  <= pos_in_range ? merged[SD_DELTA_BEAT_W-1:0] : {SD_DELTA_BEAT_W{1'b0}};
      ing_count <= !pos_in_range ? {SD_DELTA_COUNT_W{1'b0}} : total_full ? COUNT_FULL : total;
      ing_pos   <= pos_q;
      ing_first <= pos_q == {SD_DELTA_POS_W{1'b0}};
      ing_last  <= beat_last;
      ing_base  <= cmp_base_q;
      ing_delta <= !cmp_base_q && job_has_base_q;
      ing_tag   <= cmp_tag_q;
    end
  end

  assign ing_idle = buf_valid_q == 2'b00 && !cmp_valid_q && !ing_valid && !ing_job_valid &&
      part_start_q && credits_q == CREDITS_FULL && job_bases_q == {BASES_W{1'b0}};

endmodule
