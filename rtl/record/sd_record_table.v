// Chunk table and per-stream order lists of the record unit. Every tag holds
// its node's fields and a link to the next node of its stream, and every stream
// keeps the head and tail of its list. Appends, closes, drops and results write
// the table by tag, a pop removes a stream's head, and the ready bit of every
// stream's head is registered for the pick.
module sd_record_table (
    input wire clk,
    input wire rst_n,

    input wire        app0_valid,
    input wire [ 5:0] app0_tag,
    input wire [ 3:0] app0_stream,
    input wire [ 1:0] app0_kind,
    input wire [47:0] app0_offset,
    input wire [ 7:0] app0_count,
    input wire        app1_valid,
    input wire [ 5:0] app1_tag,
    input wire [ 3:0] app1_stream,
    input wire [ 1:0] app1_kind,
    input wire [47:0] app1_offset,
    input wire [ 7:0] app1_count,

    input wire        close0_valid,
    input wire [ 5:0] close0_tag,
    input wire [16:0] close0_len,
    input wire [ 1:0] close0_reason,
    input wire        close1_valid,
    input wire [ 5:0] close1_tag,
    input wire [16:0] close1_len,
    input wire [ 1:0] close1_reason,

    input wire       drop_valid,
    input wire [5:0] drop_tag,

    input wire       result_valid,
    input wire [5:0] result_tag,
    input wire [2:0] result_code,

    input wire       pop_valid,
    input wire [3:0] pop_stream,
    input wire [5:0] pop_tag,

    output reg  [15:0] stream_ready,
    input  wire [ 3:0] head_stream,
    output wire [ 5:0] head_tag,
    output wire        lists_empty,

    input  wire [ 5:0] read_tag,
    output wire [ 1:0] read_kind,
    output wire [47:0] read_offset,
    output wire [16:0] read_size,
    output wire [ 1:0] read_reason,
    output wire [ 2:0] read_result,
    output wire        read_dropped
);

  `include "sd_params.vh"

  // per-tag fields
  wire [1:0] kind_array[0:SD_NUM_TAGS-1];
  wire [SD_OFFSET_W-1:0] offset_array[0:SD_NUM_TAGS-1];
  wire [SD_LEN_W-1:0] size_array[0:SD_NUM_TAGS-1];
  wire [1:0] reason_array[0:SD_NUM_TAGS-1];
  wire [2:0] result_array[0:SD_NUM_TAGS-1];
  wire [SD_TAG_W-1:0] next_array[0:SD_NUM_TAGS-1];
  wire [SD_NUM_TAGS-1:0] dropped_vec;
  wire [SD_NUM_TAGS-1:0] tag_ready;

  // per-stream lists
  wire [SD_TAG_W-1:0] head_array[0:SD_NUM_STREAMS-1];
  wire [SD_TAG_W-1:0] tail_array[0:SD_NUM_STREAMS-1];
  wire [SD_NUM_STREAMS-1:0] nonempty_vec;
  wire [SD_NUM_STREAMS-1:0] keep_vec;
  wire [SD_NUM_STREAMS-1:0] ready_now;

  // link writes
  // Port 0 hangs app0 behind its stream's tail. Port 1 hangs app1 behind app0
  // when both go to one stream, otherwise behind app1's own tail.
  wire same_stream = app0_valid && app1_valid && app0_stream == app1_stream;
  wire link0_valid = app0_valid && keep_vec[app0_stream];
  wire [SD_TAG_W-1:0] link0_tag = tail_array[app0_stream];
  wire link1_valid = app1_valid && (same_stream || keep_vec[app1_stream]);
  wire [SD_TAG_W-1:0] link1_tag = same_stream ? app0_tag : tail_array[app1_stream];

  // The popped head's link is read as it stands. When the pop empties the list
  // and an append arrives in the same cycle, the list restarts from the append.
  wire [SD_TAG_W-1:0] pop_next = next_array[pop_tag];

  genvar t;
  generate
    for (t = 0; t < SD_NUM_TAGS; t = t + 1) begin : g_tag
      localparam [SD_TAG_W-1:0] TAG = t;

      reg [1:0] kind_q;
      reg [SD_OFFSET_W-1:0] offset_q;
      reg [SD_LEN_W-1:0] size_q;
      reg [1:0] reason_q;
      reg [2:0] result_q;
      reg [SD_TAG_W-1:0] next_q;
      reg closed_q;
      reg result_valid_q;
      reg dropped_q;

      wire hit_app0 = app0_valid && app0_tag == TAG;
      wire hit_app1 = app1_valid && app1_tag == TAG;
      wire hit_close0 = close0_valid && close0_tag == TAG;
      wire hit_close1 = close1_valid && close1_tag == TAG;
      wire hit_drop = drop_valid && drop_tag == TAG;
      wire hit_result = result_valid && result_tag == TAG;
      wire hit_append = hit_app0 || hit_app1;

      // A close may land in the cycle of its own append (a short END chunk),
      // so every flag set wins over the clear that comes with the append.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kind_q         <= SD_KIND_CHUNK;
          next_q         <= {SD_TAG_W{1'b0}};
          closed_q       <= 1'b0;
          result_valid_q <= 1'b0;
          dropped_q      <= 1'b0;
        end else begin
          if (hit_app0) begin
            kind_q <= app0_kind;
          end else if (hit_app1) begin
            kind_q <= app1_kind;
          end

          if (link0_valid && link0_tag == TAG) begin
            next_q <= app0_tag;
          end else if (link1_valid && link1_tag == TAG) begin
            next_q <= app1_tag;
          end

          if (hit_close0 || hit_close1) begin
            closed_q <= 1'b1;
          end else if (hit_append) begin
            closed_q <= 1'b0;
          end

          if (hit_result) begin
            result_valid_q <= 1'b1;
          end else if (hit_append) begin
            result_valid_q <= 1'b0;
          end

          if (hit_drop) begin
            dropped_q <= 1'b1;
          end else if (hit_append) begin
            dropped_q <= 1'b0;
          end
        end
      end

      // Markers keep their count in the size field, because they have no length.
      always @(posedge clk) begin
        if (hit_app0) begin
          offset_q <= app0_offset;
        end else if (hit_app1) begin
          offset_q <= app1_offset;
        end

        if (hit_close0) begin
          size_q   <= close0_len;
          reason_q <= close0_reason;
        end else if (hit_close1) begin
          size_q   <= close1_len;
          reason_q <= close1_reason;
        end else if (hit_app0) begin
          size_q <= {{(SD_LEN_W - 8) {1'b0}}, app0_count};
        end else if (hit_app1) begin
          size_q <= {{(SD_LEN_W - 8) {1'b0}}, app1_count};
        end

        if (hit_result) begin
          result_q <= result_code;
        end
      end

      assign kind_array[t] = kind_q;
      assign offset_array[t] = offset_q;
      assign size_array[t] = size_q;
      assign reason_array[t] = reason_q;
      assign result_array[t] = result_q;
      assign next_array[t] = next_q;
      assign dropped_vec[t] = dropped_q;
      assign tag_ready[t] = kind_q != SD_KIND_CHUNK || dropped_q || (closed_q && result_valid_q);
    end
  endgenerate

  genvar s;
  generate
    for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin : g_stream
      localparam [SD_STREAM_W-1:0] STREAM = s;

      reg [SD_TAG_W-1:0] head_q;
      reg [SD_TAG_W-1:0] tail_q;
      reg nonempty_q;

      wire take_app0 = app0_valid && app0_stream == STREAM;
      wire take_app1 = app1_valid && app1_stream == STREAM;
      wire take_pop = pop_valid && pop_stream == STREAM;
      wire keep = nonempty_q && !(take_pop && head_q == tail_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q     <= {SD_TAG_W{1'b0}};
          tail_q     <= {SD_TAG_W{1'b0}};
          nonempty_q <= 1'b0;
        end else begin
          if (!keep) begin
            if (take_app0) begin
              head_q <= app0_tag;
            end else if (take_app1) begin
              head_q <= app1_tag;
            end
          end else if (take_pop) begin
            head_q <= pop_next;
          end

          if (take_app1) begin
            tail_q <= app1_tag;
          end else if (take_app0) begin
            tail_q <= app0_tag;
          end

          nonempty_q <= keep || take_app0 || take_app1;
        end
      end

      assign head_array[s] = head_q;
      assign tail_array[s] = tail_q;
      assign nonempty_vec[s] = nonempty_q;
      assign keep_vec[s] = keep;
      assign ready_now[s] = nonempty_q && tag_ready[head_q];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_ready <= {SD_NUM_STREAMS{1'b0}};
    end else begin
      stream_ready <= ready_now;
    end
  end

  assign head_tag = head_array[head_stream];
  assign lists_empty = nonempty_vec == {SD_NUM_STREAMS{1'b0}};

  // read port
  assign read_kind = kind_array[read_tag];
  assign read_offset = offset_array[read_tag];
  assign read_size = size_array[read_tag];
  assign read_reason = reason_array[read_tag];
  assign read_result = result_array[read_tag];
  assign read_dropped = dropped_vec[read_tag];

endmodule
