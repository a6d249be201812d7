// Record unit. Dispatch appends every chunk, END and ABORT node to its stream's
// order list, and the SHA bank and the index fill in the digest and the result
// by tag. We pick round-robin among streams whose head is ready, read the
// table and then the digest RAM, and park the formatted record in a prep buffer
// while the previous one is still being sent, so records leave back to back as
// 8 beats each. A tag is freed after its record's last beat, or at once when
// it reaches the head dropped.
module sd_record (
    input wire clk,
    input wire rst_n,

    input  wire        dsp_app0_valid,
    input  wire [ 5:0] dsp_app0_tag,
    input  wire [ 3:0] dsp_app0_stream,
    input  wire [ 1:0] dsp_app0_kind,
    input  wire [47:0] dsp_app0_offset,
    input  wire [ 7:0] dsp_app0_count,
    input  wire        dsp_app1_valid,
    input  wire [ 5:0] dsp_app1_tag,
    input  wire [ 3:0] dsp_app1_stream,
    input  wire [ 1:0] dsp_app1_kind,
    input  wire [47:0] dsp_app1_offset,
    input  wire [ 7:0] dsp_app1_count,
    input  wire        dsp_close0_valid,
    input  wire [ 5:0] dsp_close0_tag,
    input  wire [16:0] dsp_close0_len,
    input  wire [ 1:0] dsp_close0_reason,
    input  wire        dsp_close1_valid,
    input  wire [ 5:0] dsp_close1_tag,
    input  wire [16:0] dsp_close1_len,
    input  wire [ 1:0] dsp_close1_reason,
    input  wire        dsp_drop_valid,
    input  wire [ 5:0] dsp_drop_tag,
    output reg         rec_free_valid,
    output reg  [ 5:0] rec_free_tag,

    input wire         sha_dig_valid,
    input wire [  5:0] sha_dig_tag,
    input wire [255:0] sha_dig_data,
    input wire         idx_dig_ready,

    input wire        idx_res_valid,
    input wire [ 5:0] idx_res_tag,
    input wire [ 2:0] idx_res_result,
    input wire [63:0] idx_res_locator,

    output wire [63:0] m_axis_tdata,
    output wire [ 3:0] m_axis_tid,
    output wire        m_axis_tlast,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,

    output wire rec_idle,
    output reg rec_evt_chunk,
    output reg rec_evt_new,
    output reg rec_evt_duplicate,
    output reg rec_evt_error,
    output reg rec_evt_abort,
    output reg [3:0] rec_evt_abort_stream
);

  `include "sd_params.vh"
  `include "sd_record.vh"

  localparam integer BEAT_W = SD_BEAT_W;
  localparam integer PREP_BEATS = SD_RECORD_BEATS - 1;
  localparam integer PREP_W = PREP_BEATS * BEAT_W;
  localparam integer LAST_BEAT_INT = SD_RECORD_BEATS - 1;
  localparam [2:0] LAST_BEAT = LAST_BEAT_INT[2:0];

  // input stage
  reg app0_valid_q;
  reg [SD_TAG_W-1:0] app0_tag_q;
  reg [SD_STREAM_W-1:0] app0_stream_q;
  reg [1:0] app0_kind_q;
  reg [SD_OFFSET_W-1:0] app0_offset_q;
  reg [7:0] app0_count_q;
  reg app1_valid_q;
  reg [SD_TAG_W-1:0] app1_tag_q;
  reg [SD_STREAM_W-1:0] app1_stream_q;
  reg [1:0] app1_kind_q;
  reg [SD_OFFSET_W-1:0] app1_offset_q;
  reg [7:0] app1_count_q;
  reg close0_valid_q;
  reg [SD_TAG_W-1:0] close0_tag_q;
  reg [SD_LEN_W-1:0] close0_len_q;
  reg [1:0] close0_reason_q;
  reg close1_valid_q;
  reg [SD_TAG_W-1:0] close1_tag_q;
  reg [SD_LEN_W-1:0] close1_len_q;
  reg [1:0] close1_reason_q;
  reg drop_valid_q;
  reg [SD_TAG_W-1:0] drop_tag_q;
  reg result_valid_q;
  reg [SD_TAG_W-1:0] result_tag_q;
  reg [2:0] result_code_q;
  reg [SD_LOCATOR_W-1:0] result_locator_q;
  reg digest_valid_q;
  reg [SD_TAG_W-1:0] digest_tag_q;
  reg [SD_DIGEST_W-1:0] digest_data_q;

  wire digest_take = sha_dig_valid && idx_dig_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app0_valid_q   <= 1'b0;
      app1_valid_q   <= 1'b0;
      close0_valid_q <= 1'b0;
      close1_valid_q <= 1'b0;
      drop_valid_q   <= 1'b0;
      result_valid_q <= 1'b0;
      digest_valid_q <= 1'b0;
    end else begin
      app0_valid_q   <= dsp_app0_valid;
      app1_valid_q   <= dsp_app1_valid;
      close0_valid_q <= dsp_close0_valid;
      close1_valid_q <= dsp_close1_valid;
      drop_valid_q   <= dsp_drop_valid;
      result_valid_q <= idx_res_valid;
      digest_valid_q <= digest_take;
    end
  end

  always @(posedge clk) begin
    app0_tag_q       <= dsp_app0_tag;
    app0_stream_q    <= dsp_app0_stream;
    app0_kind_q      <= dsp_app0_kind;
    app0_offset_q    <= dsp_app0_offset;
    app0_count_q     <= dsp_app0_count;
    app1_tag_q       <= dsp_app1_tag;
    app1_stream_q    <= dsp_app1_stream;
    app1_kind_q      <= dsp_app1_kind;
    app1_offset_q    <= dsp_app1_offset;
    app1_count_q     <= dsp_app1_count;
    close0_tag_q     <= dsp_close0_tag;
    close0_len_q     <= dsp_close0_len;
    close0_reason_q  <= dsp_close0_reason;
    close1_tag_q     <= dsp_close1_tag;
    close1_len_q     <= dsp_close1_len;
    close1_reason_q  <= dsp_close1_reason;
    drop_tag_q       <= dsp_drop_tag;
    result_tag_q     <= idx_res_tag;
    result_code_q    <= idx_res_result;
    result_locator_q <= idx_res_locator;
    if (digest_take) begin
      digest_tag_q  <= sha_dig_tag;
      digest_data_q <= sha_dig_data;
    end
  end

  // chunk table
  reg pick_valid_q;
  reg [SD_STREAM_W-1:0] pick_stream_q;
  reg [SD_TAG_W-1:0] pick_tag_q;
  reg grant_valid;
  reg [SD_STREAM_W-1:0] grant_stream;

  wire [SD_NUM_STREAMS-1:0] stream_ready;
  wire [SD_TAG_W-1:0] head_tag;
  wire lists_empty;
  wire [1:0] read_kind;
  wire [SD_OFFSET_W-1:0] read_offset;
  wire [SD_LEN_W-1:0] read_size;
  wire [1:0] read_reason;
  wire [2:0] read_result;
  wire read_dropped;

  sd_record_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .app0_valid   (app0_valid_q),
      .app0_tag     (app0_tag_q),
      .app0_stream  (app0_stream_q),
      .app0_kind    (app0_kind_q),
      .app0_offset  (app0_offset_q),
      .app0_count   (app0_count_q),
      .app1_valid   (app1_valid_q),
      .app1_tag     (app1_tag_q),
      .app1_stream  (app1_stream_q),
      .app1_kind    (app1_kind_q),
      .app1_offset  (app1_offset_q),
      .app1_count   (app1_count_q),
      .close0_valid (close0_valid_q),
      .close0_tag   (close0_tag_q),
      .close0_len   (close0_len_q),
      .close0_reason(close0_reason_q),
      .close1_valid (close1_valid_q),
      .close1_tag   (close1_tag_q),
      .close1_len   (close1_len_q),
      .close1_reason(close1_reason_q),
      .drop_valid   (drop_valid_q),
      .drop_tag     (drop_tag_q),
      .result_valid (result_valid_q),
      .result_tag   (result_tag_q),
      .result_code  (result_code_q),
      .pop_valid    (pick_valid_q),
      .pop_stream   (pick_stream_q),
      .pop_tag      (pick_tag_q),
      .stream_ready (stream_ready),
      .head_stream  (grant_stream),
      .head_tag     (head_tag),
      .lists_empty  (lists_empty),
      .read_tag     (pick_tag_q),
      .read_kind    (read_kind),
      .read_offset  (read_offset),
      .read_size    (read_size),
      .read_reason  (read_reason),
      .read_result  (read_result),
      .read_dropped (read_dropped)
  );

  // pick
  // The stream popped last cycle still shows its old ready bit for one more
  // cycle, so we mask it out.
  reg [SD_NUM_STREAMS-1:0] wait_mask_q;
  reg [SD_NUM_STREAMS-1:0] rr_above_q;
  reg fmt_valid_q;
  reg prep_valid_q;

  wire [SD_NUM_STREAMS-1:0] candidates = stream_ready & ~wait_mask_q;
  wire [SD_NUM_STREAMS-1:0] upper = candidates & rr_above_q;
  wire [SD_NUM_STREAMS-1:0] pool = upper != {SD_NUM_STREAMS{1'b0}} ? upper : candidates;
  wire pick_open = !pick_valid_q && !fmt_valid_q && !prep_valid_q;

  // round robin, lowest pool bit by a parallel prefix OR
  reg [SD_NUM_STREAMS-1:0] pool_prefix;
  reg [SD_NUM_STREAMS-1:0] grant_onehot;
  integer level;
  integer bit_index;

  always @* begin
    pool_prefix = pool;
    for (level = 1; level < SD_NUM_STREAMS; level = level * 2) begin
      for (bit_index = SD_NUM_STREAMS - 1; bit_index >= level; bit_index = bit_index - 1) begin
        pool_prefix[bit_index] = pool_prefix[bit_index] | pool_prefix[bit_index-level];
      end
    end
    grant_onehot = pool & ~(pool_prefix << 1);
    grant_valid  = candidates != {SD_NUM_STREAMS{1'b0}};
    grant_stream = {SD_STREAM_W{1'b0}};
    for (bit_index = 0; bit_index < SD_NUM_STREAMS; bit_index = bit_index + 1) begin
      if (grant_onehot[bit_index]) begin
        grant_stream = grant_stream | bit_index[SD_STREAM_W-1:0];
      end
    end
  end

  wire pick = pick_open && grant_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_stream_q <= {SD_STREAM_W{1'b0}};
      pick_tag_q    <= {SD_TAG_W{1'b0}};
      wait_mask_q   <= {SD_NUM_STREAMS{1'b0}};
      rr_above_q    <= {SD_NUM_STREAMS{1'b1}};
    end else begin
      pick_valid_q <= pick;
      wait_mask_q  <= pick_valid_q ? {{(SD_NUM_STREAMS - 1) {1'b0}}, 1'b1} << pick_stream_q : {SD_NUM_STREAMS{1'b0}};
      if (pick) begin
        pick_stream_q <= grant_stream;
        pick_tag_q    <= head_tag;
        rr_above_q    <= pool_prefix << 1;
      end
    end
  end

  // table read
  wire skip = pick_valid_q && read_dropped;

  reg [1:0] fmt_kind_q;
  reg [SD_STREAM_W-1:0] fmt_stream_q;
  reg [SD_TAG_W-1:0] fmt_tag_q;
  reg [SD_OFFSET_W-1:0] fmt_offset_q;
  reg [SD_LEN_W-1:0] fmt_size_q;
  reg [1:0] fmt_reason_q;
  reg [2:0] fmt_result_q;
  reg [SD_LOCATOR_W-1:0] fmt_locator_q;
  reg digest_pending_q;

  // digest read, writes first
  wire fmt_chunk = fmt_kind_q == SD_KIND_CHUNK;
  wire digest_read = fmt_valid_q && fmt_chunk && !digest_pending_q && !digest_valid_q;
  wire fmt_done = fmt_valid_q && (!fmt_chunk || digest_pending_q);
  wire [SD_DIGEST_W-1:0] digest_rdata;

  sd_ram_1p #(
      .WIDTH (SD_DIGEST_W),
      .DEPTH (SD_NUM_TAGS),
      .ADDR_W(SD_TAG_W)
  ) u_digest_ram (
      .clk      (clk),
      .ram_en   (digest_valid_q || digest_read),
      .ram_we   (digest_valid_q),
      .ram_addr (digest_valid_q ? digest_tag_q : fmt_tag_q),
      .ram_wdata(digest_data_q),
      .ram_rdata(digest_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_valid_q      <= 1'b0;
      fmt_kind_q       <= SD_KIND_CHUNK;
      fmt_stream_q     <= {SD_STREAM_W{1'b0}};
      fmt_tag_q        <= {SD_TAG_W{1'b0}};
      digest_pending_q <= 1'b0;
    end else begin
      if (pick_valid_q && !read_dropped) begin
        fmt_valid_q  <= 1'b1;
        fmt_kind_q   <= read_kind;
        fmt_stream_q <= pick_stream_q;
        fmt_tag_q    <= pick_tag_q;
      end else if (fmt_done) begin
        fmt_valid_q <= 1'b0;
      end
      digest_pending_q <= digest_read;
    end
  end

  // locators by tag
  // The read follows the table read by a cycle. A chunk waits at least that
  // long for its digest, so the locator is in place before the record forms.
  reg locator_load_q;
  wire [SD_LOCATOR_W-1:0] locator_rdata;

  sd_ram_1r1w #(
      .WIDTH (SD_LOCATOR_W),
      .DEPTH (SD_NUM_TAGS),
      .ADDR_W(SD_TAG_W)
  ) u_locator_ram (
      .clk      (clk),
      .ram_ren  (pick_valid_q),
      .ram_raddr(pick_tag_q),
      .ram_rdata(locator_rdata),
      .ram_wen  (result_valid_q),
      .ram_waddr(result_tag_q),
      .ram_wdata(result_locator_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locator_load_q <= 1'b0;
    end else begin
      locator_load_q <= pick_valid_q;
    end
  end

  always @(posedge clk) begin
    if (pick_valid_q) begin
      fmt_offset_q <= read_offset;
      fmt_size_q   <= read_size;
      fmt_reason_q <= read_reason;
      fmt_result_q <= read_result;
    end
    if (locator_load_q) begin
      fmt_locator_q <= locator_rdata;
    end
  end

  // format
  wire fmt_abort = fmt_kind_q == SD_KIND_ABORT;
  wire fmt_has_locator = fmt_result_q == SD_RESULT_NEW || fmt_result_q == SD_RESULT_DUPLICATE || fmt_result_q == SD_RESULT_WRITE_ERROR;

  reg [BEAT_W-1:0] fmt_header;

  always @* begin
    fmt_header = {BEAT_W{1'b0}};
    fmt_header[SD_REC_KIND_LSB+:2] = fmt_kind_q;
    fmt_header[SD_REC_STREAM_LSB+:SD_STREAM_W] = fmt_stream_q;
    if (fmt_chunk) begin
      fmt_header[SD_REC_REASON_LSB+:2] = fmt_reason_q;
      fmt_header[SD_REC_RESULT_LSB+:3] = fmt_result_q;
      fmt_header[SD_REC_LENGTH_LSB+:SD_LEN_W] = fmt_size_q;
    end
    if (fmt_abort) begin
      fmt_header[SD_REC_COUNT_LSB+:SD_REC_COUNT_W] = fmt_size_q[SD_REC_COUNT_W-1:0];
    end
  end

  wire [BEAT_W-1:0] fmt_offset_beat = {{(BEAT_W - SD_OFFSET_W) {1'b0}}, fmt_offset_q};
  wire [BEAT_W-1:0] fmt_locator_beat = fmt_chunk && fmt_has_locator ? fmt_locator_q : {BEAT_W{1'b0}};
  wire [SD_DIGEST_W-1:0] fmt_digest = fmt_chunk ? digest_rdata : {SD_DIGEST_W{1'b0}};

  // prep buffer
  reg [PREP_W-1:0] prep_beats_q;
  reg [SD_STREAM_W-1:0] prep_stream_q;
  reg [SD_TAG_W-1:0] prep_tag_q;
  reg [1:0] prep_kind_q;
  reg [2:0] prep_result_q;

  // output
  reg out_valid_q;
  reg [2:0] out_beat_q;
  reg [PREP_W-1:0] out_beats_q;
  reg [SD_STREAM_W-1:0] out_stream_q;
  reg [SD_TAG_W-1:0] out_tag_q;
  reg [1:0] out_kind_q;
  reg [2:0] out_result_q;

  wire out_take = out_valid_q && m_axis_tready;
  wire out_done = out_take && out_beat_q == LAST_BEAT;
  wire out_load = prep_valid_q && (!out_valid_q || out_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q  <= 1'b0;
      prep_stream_q <= {SD_STREAM_W{1'b0}};
      prep_tag_q    <= {SD_TAG_W{1'b0}};
      prep_kind_q   <= SD_KIND_CHUNK;
      prep_result_q <= SD_RESULT_NEW;
    end else begin
      if (fmt_done) begin
        prep_valid_q  <= 1'b1;
        prep_stream_q <= fmt_stream_q;
        prep_tag_q    <= fmt_tag_q;
        prep_kind_q   <= fmt_kind_q;
        prep_result_q <= fmt_result_q;
      end else if (out_load) begin
        prep_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fmt_done) begin
      prep_beats_q <= {fmt_digest, fmt_locator_beat, fmt_offset_beat, fmt_header};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_beat_q   <= 3'd0;
      out_beats_q  <= {PREP_W{1'b0}};
      out_stream_q <= {SD_STREAM_W{1'b0}};
      out_tag_q    <= {SD_TAG_W{1'b0}};
      out_kind_q   <= SD_KIND_CHUNK;
      out_result_q <= SD_RESULT_NEW;
    end else begin
      if (out_load) begin
        out_valid_q  <= 1'b1;
        out_beat_q   <= 3'd0;
        out_beats_q  <= prep_beats_q;
        out_stream_q <= prep_stream_q;
        out_tag_q    <= prep_tag_q;
        out_kind_q   <= prep_kind_q;
        out_result_q <= prep_result_q;
      end else if (out_done) begin
        out_valid_q <= 1'b0;
      end else if (out_take) begin
        out_beat_q  <= out_beat_q + 1'b1;
        out_beats_q <= {{BEAT_W{1'b0}}, out_beats_q[PREP_W-1:BEAT_W]};
      end
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata  = out_beats_q[BEAT_W-1:0];
  assign m_axis_tid    = out_stream_q;
  assign m_axis_tlast  = out_beat_q == LAST_BEAT;

  // tag free and events
  // A skipped tag that meets a record's last beat waits one cycle, which is
  // always free because records are eight cycles apart.
  reg skip_pending_q;
  reg [SD_TAG_W-1:0] skip_tag_q;

  wire out_chunk = out_kind_q == SD_KIND_CHUNK;
  wire out_error = out_result_q == SD_RESULT_READ_ERROR || out_result_q == SD_RESULT_WRITE_ERROR || out_result_q == SD_RESULT_CHAIN_ERROR;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_free_valid       <= 1'b0;
      rec_free_tag         <= {SD_TAG_W{1'b0}};
      skip_pending_q       <= 1'b0;
      skip_tag_q           <= {SD_TAG_W{1'b0}};
      rec_evt_chunk        <= 1'b0;
      rec_evt_new          <= 1'b0;
      rec_evt_duplicate    <= 1'b0;
      rec_evt_error        <= 1'b0;
      rec_evt_abort        <= 1'b0;
      rec_evt_abort_stream <= {SD_STREAM_W{1'b0}};
    end else begin
      rec_free_valid <= out_done || skip || skip_pending_q;
      if (out_done) begin
        rec_free_tag <= out_tag_q;
      end else if (skip_pending_q) begin
        rec_free_tag <= skip_tag_q;
      end else if (skip) begin
        rec_free_tag <= pick_tag_q;
      end
      skip_pending_q <= out_done && skip;
      if (out_done && skip) begin
        skip_tag_q <= pick_tag_q;
      end

      rec_evt_chunk        <= out_done && out_chunk;
      rec_evt_new          <= out_done && out_chunk && out_result_q == SD_RESULT_NEW;
      rec_evt_duplicate    <= out_done && out_chunk && out_result_q == SD_RESULT_DUPLICATE;
      rec_evt_error        <= out_done && out_chunk && out_error;
      rec_evt_abort        <= out_done && out_kind_q == SD_KIND_ABORT;
      rec_evt_abort_stream <= out_stream_q;
    end
  end

  // idle
  wire inputs_quiet = !(app0_valid_q || app1_valid_q || close0_valid_q || close1_valid_q || drop_valid_q || result_valid_q || digest_valid_q);
  wire pipe_quiet = !(pick_valid_q || fmt_valid_q || prep_valid_q || out_valid_q || skip_pending_q || rec_free_valid);

  assign rec_idle = lists_empty && inputs_quiet && pipe_quiet;

endmodule
