// Delta packer. The first stage decides each instruction against the room left
// under DELTA_LIMIT and forms its bytes, the second appends them to a residue
// of up to seven bytes and pushes every full 8-byte beat into a small output
// queue. END flushes the residue as the TLAST beat and reports the job's counts.
module sd_delta_emit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [16:0] cfg_delta_limit,
    // instructions
    input  wire        mt_ins_valid,
    output wire        mt_ins_ready,
    input  wire [ 1:0] mt_ins_kind,
    input  wire [15:0] mt_ins_offset,
    input  wire [16:0] mt_ins_length,
    input  wire [63:0] mt_ins_data,
    input  wire [ 7:0] mt_ins_tag,
    // delta out
    output wire [63:0] m_axis_delta_tdata,
    output wire [ 7:0] m_axis_delta_tkeep,
    output wire [ 7:0] m_axis_delta_tid,
    output wire        m_axis_delta_tlast,
    output wire        m_axis_delta_tvalid,
    input  wire        m_axis_delta_tready,
    // job counts
    output wire        em_job_valid,
    output wire [16:0] em_delta_len,
    output wire [16:0] em_copies,
    output wire [16:0] em_inserts,
    output wire [16:0] em_copy_bytes,
    output wire [16:0] em_insert_bytes,
    output wire        em_over_limit,
    output wire        em_idle
);

  `include "sd_delta_params.vh"

  localparam integer LEN_W = SD_DELTA_LIMIT_W;
  localparam integer BEAT_W = SD_DELTA_BEAT_W;
  localparam integer KEEP_W = SD_DELTA_KEEP_W;
  localparam integer TAG_W = SD_DELTA_TAG_W;
  localparam integer COUNT_W = SD_DELTA_COUNT_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_AW = 2;
  localparam integer OUT_CNT_W = 3;
  localparam integer OUT_W = BEAT_W + KEEP_W + TAG_W + 1;
  localparam [LEN_W-1:0] COPY_SIZE = SD_DELTA_COPY_HDR[LEN_W-1:0];
  localparam [LEN_W-1:0] INSERT_HDR = SD_DELTA_INSERT_HDR[LEN_W-1:0];
  localparam [COUNT_W-1:0] COPY_BYTES = SD_DELTA_COPY_HDR[COUNT_W-1:0];
  localparam [COUNT_W-1:0] INSERT_BYTES = SD_DELTA_INSERT_HDR[COUNT_W-1:0];
  localparam [COUNT_W-1:0] BEAT_BYTES = SD_DELTA_BEAT_BYTES[COUNT_W-1:0];
  localparam [LEN_W-1:0] LEN_ONE = 1;
  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH[OUT_CNT_W-1:0];

  // decision stage state
  reg open_q;
  reg drop_q;
  reg [LEN_W-1:0] room_q;
  reg [LEN_W-1:0] copies_q;
  reg [LEN_W-1:0] inserts_q;
  reg [LEN_W-1:0] copy_bytes_q;
  reg [LEN_W-1:0] insert_bytes_q;

  // packing stage state
  reg pack_valid_q;
  reg [BEAT_W-1:0] pack_data_q;
  reg [COUNT_W-1:0] pack_count_q;
  reg pack_end_q;
  reg [TAG_W-1:0] pack_tag_q;
  reg [BEAT_W-1:0] residue_q;
  reg [2:0] residue_count_q;

  // output queue
  reg [OUT_W-1:0] out_mem_q[0:OUT_DEPTH-1];
  reg [OUT_AW-1:0] out_wr_q;
  reg [OUT_AW-1:0] out_rd_q;
  reg [OUT_CNT_W-1:0] out_count_q;

  // Every accepted instruction makes at most one beat, so counting the one in
  // the packing stage against the free entries keeps the queue from filling.
  wire [OUT_CNT_W-1:0] out_claimed = out_count_q + {{(OUT_CNT_W - 1) {1'b0}}, pack_valid_q};
  assign mt_ins_ready = out_claimed < OUT_FULL;

  wire accept = mt_ins_valid && mt_ins_ready;
  wire is_copy = mt_ins_kind == SD_DELTA_INS_COPY;
  wire is_insert = mt_ins_kind == SD_DELTA_INS_INSERT;
  wire is_literal = mt_ins_kind == SD_DELTA_INS_LITERAL;
  wire is_end = mt_ins_kind == SD_DELTA_INS_END;
  wire is_header = is_copy || is_insert;

  // limit check
  // The room left after each kind is one subtraction straight from the flops,
  // and its borrow says whether the instruction fits.
  wire [LEN_W-1:0] room_now = open_q ? room_q : cfg_delta_limit;
  wire [LEN_W:0] copy_left = {1'b0, room_now} - {1'b0, COPY_SIZE};
  wire [LEN_W:0] insert_left = {1'b0, room_now} - {1'b0, mt_ins_length} - {1'b0, INSERT_HDR};
  wire [LEN_W:0] room_left = is_copy ? copy_left : insert_left;
  wire fits = !drop_q && !room_left[LEN_W];
  wire header_sent = accept && is_header && fits;
  wire header_dropped = accept && is_header && !fits;
  wire literal_sent = accept && is_literal && !drop_q;

  // instruction bytes
  wire [15:0] length_m1 = mt_ins_length[15:0] - 16'd1;
  wire [BEAT_W-1:0] copy_word = {
    24'd0,
    length_m1[15:8],
    length_m1[7:0],
    mt_ins_offset[15:8],
    mt_ins_offset[7:0],
    SD_DELTA_OP_COPY,
    6'd0
  };
  wire [BEAT_W-1:0] insert_word = {
    48'd0, length_m1[7:0], SD_DELTA_OP_INSERT, 2'd0, length_m1[11:8]
  };

  wire [KEEP_W-1:0] literal_keep = ~({KEEP_W{1'b1}} << mt_ins_length[COUNT_W-1:0]);
  reg [BEAT_W-1:0] literal_word;
  integer lane;

  always @* begin
    for (lane = 0; lane < SD_DELTA_BEAT_BYTES; lane = lane + 1) begin
      literal_word[lane*8+:8] = literal_keep[lane] ? mt_ins_data[lane*8+:8] : 8'd0;
    end
  end

  reg [ BEAT_W-1:0] ins_word;
  reg [COUNT_W-1:0] ins_count;

  always @* begin
    case (mt_ins_kind)
      SD_DELTA_INS_COPY: begin
        ins_word  = copy_word;
        ins_count = COPY_BYTES;
      end
      SD_DELTA_INS_INSERT: begin
        ins_word  = insert_word;
        ins_count = INSERT_BYTES;
      end
      SD_DELTA_INS_LITERAL: begin
        ins_word  = literal_word;
        ins_count = mt_ins_length[COUNT_W-1:0];
      end
      default: begin
        ins_word  = {BEAT_W{1'b0}};
        ins_count = {COUNT_W{1'b0}};
      end
    endcase
  end

  // job counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      drop_q         <= 1'b0;
      room_q         <= {LEN_W{1'b0}};
      copies_q       <= {LEN_W{1'b0}};
      inserts_q      <= {LEN_W{1'b0}};
      copy_bytes_q   <= {LEN_W{1'b0}};
      insert_bytes_q <= {LEN_W{1'b0}};
    end else if (accept) begin
      if (is_end) begin
        open_q         <= 1'b0;
        drop_q         <= 1'b0;
        copies_q       <= {LEN_W{1'b0}};
        inserts_q      <= {LEN_W{1'b0}};
        copy_bytes_q   <= {LEN_W{1'b0}};
        insert_bytes_q <= {LEN_W{1'b0}};
      end else begin
        open_q <= 1'b1;
        room_q <= room_now;
        if (header_dropped) begin
          drop_q <= 1'b1;
        end
        if (header_sent) begin
          room_q <= room_left[LEN_W-1:0];
        end
        if (header_sent && is_copy) begin
          copies_q     <= copies_q + LEN_ONE;
          copy_bytes_q <= copy_bytes_q + mt_ins_length;
        end
        if (header_sent && is_insert) begin
          inserts_q      <= inserts_q + LEN_ONE;
          insert_bytes_q <= insert_bytes_q + mt_ins_length;
        end
      end
    end
  end

  assign em_job_valid    = accept && is_end;
  assign em_delta_len    = cfg_delta_limit - room_now;
  assign em_copies       = copies_q;
  assign em_inserts      = inserts_q;
  assign em_copy_bytes   = copy_bytes_q;
  assign em_insert_bytes = insert_bytes_q;
  assign em_over_limit   = drop_q;

  // into the packing stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid_q <= 1'b0;
      pack_data_q  <= {BEAT_W{1'b0}};
      pack_count_q <= {COUNT_W{1'b0}};
      pack_end_q   <= 1'b0;
      pack_tag_q   <= {TAG_W{1'b0}};
    end else begin
      pack_valid_q <= header_sent || literal_sent || (accept && is_end);
      if (accept) begin
        pack_data_q  <= ins_word;
        pack_count_q <= ins_count;
        pack_end_q   <= is_end;
        pack_tag_q   <= mt_ins_tag;
      end
    end
  end

  // byte packing
  wire [2*BEAT_W-1:0] joined = {{BEAT_W{1'b0}}, residue_q} |
      ({{BEAT_W{1'b0}}, pack_data_q} << {residue_count_q, 3'd0});
  wire [COUNT_W:0] joined_count = {2'd0, residue_count_q} + {1'b0, pack_count_q};
  wire full_beat = !pack_end_q && joined_count >= {1'b0, BEAT_BYTES};

  wire [KEEP_W-1:0] residue_keep = ~({KEEP_W{1'b1}} << residue_count_q);

  wire out_push = pack_valid_q && (pack_end_q || full_beat);
  wire [OUT_W-1:0] out_entry = pack_end_q ? {pack_tag_q, 1'b1, residue_keep, residue_q} :
      {pack_tag_q, 1'b0, {KEEP_W{1'b1}}, joined[BEAT_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_q       <= {BEAT_W{1'b0}};
      residue_count_q <= 3'd0;
    end else if (pack_valid_q) begin
      if (pack_end_q) begin
        residue_q       <= {BEAT_W{1'b0}};
        residue_count_q <= 3'd0;
      end else if (full_beat) begin
        residue_q       <= joined[2*BEAT_W-1:BEAT_W];
        residue_count_q <= joined_count[2:0];
      end else begin
        residue_q       <= joined[BEAT_W-1:0];
        residue_count_q <= joined_count[2:0];
      end
    end
  end

  // output queue
  wire out_pop = m_axis_delta_tvalid && m_axis_delta_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q    <= {OUT_AW{1'b0}};
      out_rd_q    <= {OUT_AW{1'b0}};
      out_count_q <= {OUT_CNT_W{1'b0}};
    end else begin
      if (out_push) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + {{(OUT_CNT_W - 1) {1'b0}}, out_push} -
          {{(OUT_CNT_W - 1) {1'b0}}, out_pop};
    end
  end

  // Queue entries are data only, so they are written without reset.
  always @(posedge clk) begin
    if (out_push) begin
      out_mem_q[out_wr_q] <= out_entry;
    end
  end

  wire [OUT_W-1:0] out_head = out_mem_q[out_rd_q];

  assign m_axis_delta_tvalid = out_count_q != {OUT_CNT_W{1'b0}};
  assign m_axis_delta_tdata  = out_head[BEAT_W-1:0];
  assign m_axis_delta_tkeep  = out_head[BEAT_W+:KEEP_W];
  assign m_axis_delta_tlast  = out_head[BEAT_W+KEEP_W];
  assign m_axis_delta_tid    = out_head[BEAT_W+KEEP_W+1+:TAG_W];

  assign em_idle = !open_q && !pack_valid_q && out_count_q == {OUT_CNT_W{1'b0}};

endmodule
