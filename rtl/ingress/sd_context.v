// Per-stream loop state and, in the Rabin build, the history of the last eight
// beats. The state is written back from the loop output register and read in
// the last front-end cycle, with the write-back of that cycle forwarded. The
// history holds beat k of an instance at {stream, k mod 8}, so the entry read
// for a beat is the one written eight beats earlier, and it is overwritten
// once the beat reaches stage 0.
module sd_context (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_abort_valid,
    input  wire [15:0] reg_abort_mask,
    input  wire        lp_out_valid,
    input  wire [ 3:0] lp_out_stream,
    input  wire [63:0] lp_out_hash,
    input  wire [16:0] lp_out_count,
    input  wire [47:0] lp_out_offset,
    input  wire        iss_la_valid,
    input  wire [ 3:0] iss_stream_f3,
    input  wire        iss_final_f3,
    input  wire        iss_valid_f4,
    input  wire [ 3:0] iss_stream_f4,
    input  wire        iss_valid,
    input  wire [ 3:0] iss_stream,
    input  wire [63:0] iss_data,
    output reg  [63:0] iss_hash,
    output reg  [16:0] iss_count,
    output reg  [47:0] iss_offset,
    output wire [63:0] iss_outgoing
);

  `include "sd_params.vh"

  localparam [SD_NUM_STREAMS-1:0] STREAM_ONE = {{(SD_NUM_STREAMS - 1) {1'b0}}, 1'b1};
  localparam [SD_NUM_STREAMS-1:0] STREAM_NONE = {SD_NUM_STREAMS{1'b0}};

  wire [SD_NUM_STREAMS-1:0] abort_hit = reg_abort_valid ? reg_abort_mask : STREAM_NONE;
  wire [SD_NUM_STREAMS-1:0] writeback_hit = lp_out_valid ? STREAM_ONE << lp_out_stream : STREAM_NONE;

  // context table
  reg [SD_HASH_W-1:0] hash_q[0:SD_NUM_STREAMS-1];
  reg [SD_LEN_W-1:0] count_q[0:SD_NUM_STREAMS-1];
  reg [SD_OFFSET_W-1:0] offset_q[0:SD_NUM_STREAMS-1];

  always @(posedge clk or negedge rst_n) begin : b_table
    integer s;
    if (!rst_n) begin
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        hash_q[s]   <= {SD_HASH_W{1'b0}};
        count_q[s]  <= {SD_LEN_W{1'b0}};
        offset_q[s] <= {SD_OFFSET_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        if (abort_hit[s]) begin
          hash_q[s]   <= {SD_HASH_W{1'b0}};
          count_q[s]  <= {SD_LEN_W{1'b0}};
          offset_q[s] <= {SD_OFFSET_W{1'b0}};
        end else if (writeback_hit[s]) begin
          hash_q[s]   <= lp_out_hash;
          count_q[s]  <= lp_out_count;
          offset_q[s] <= lp_out_offset;
        end
      end
    end
  end

  // Read for stage 0. The stream is decoded a cycle early because its select
  // fans out to every context flop.
  reg [SD_NUM_STREAMS-1:0] select_f4;
  reg [SD_HASH_W-1:0] read_hash;
  reg [SD_LEN_W-1:0] read_count;
  reg [SD_OFFSET_W-1:0] read_offset;
  wire forward_f4 = lp_out_valid && lp_out_stream == iss_stream_f4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_f4 <= STREAM_NONE;
    end else begin
      select_f4 <= STREAM_ONE << iss_stream_f3;
    end
  end

  always @* begin : b_read
    integer s;
    read_hash   = {SD_HASH_W{1'b0}};
    read_count  = {SD_LEN_W{1'b0}};
    read_offset = {SD_OFFSET_W{1'b0}};
    for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
      read_hash   = read_hash | (hash_q[s] & {SD_HASH_W{select_f4[s]}});
      read_count  = read_count | (count_q[s] & {SD_LEN_W{select_f4[s]}});
      read_offset = read_offset | (offset_q[s] & {SD_OFFSET_W{select_f4[s]}});
    end
  end

  always @(posedge clk) begin
    if (iss_valid_f4) begin
      iss_hash   <= forward_f4 ? lp_out_hash : read_hash;
      iss_count  <= forward_f4 ? lp_out_count : read_count;
      iss_offset <= forward_f4 ? lp_out_offset : read_offset;
    end
  end

`ifdef SD_BUILD_RABIN
  // history pointer per stream, full once eight beats were issued
  reg [SD_QUEUE_PTR_W-1:0] history_ptr_q[0:SD_NUM_STREAMS-1];
  reg [SD_NUM_STREAMS-1:0] history_full_q;
  reg [SD_QUEUE_PTR_W-1:0] history_ptr_f4;
  reg [SD_QUEUE_PTR_W-1:0] history_ptr_s0;
  reg history_full_f4;
  reg [SD_BEAT_W-1:0] outgoing_q;
  wire [SD_BEAT_W-1:0] history_rdata;
  wire [SD_QUEUE_PTR_W-1:0] history_ptr_f3 = history_ptr_q[iss_stream_f3];
  wire [SD_NUM_STREAMS-1:0] history_hit = iss_la_valid ? STREAM_ONE << iss_stream_f3 : STREAM_NONE;

  always @(posedge clk or negedge rst_n) begin : b_history
    integer s;
    if (!rst_n) begin
      history_full_q  <= {SD_NUM_STREAMS{1'b0}};
      history_full_f4 <= 1'b0;
      history_ptr_f4  <= {SD_QUEUE_PTR_W{1'b0}};
      history_ptr_s0  <= {SD_QUEUE_PTR_W{1'b0}};
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        history_ptr_q[s] <= {SD_QUEUE_PTR_W{1'b0}};
      end
    end else begin
      history_full_f4 <= history_full_q[iss_stream_f3];
      history_ptr_f4  <= history_ptr_f3;
      history_ptr_s0  <= history_ptr_f4;
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        if (abort_hit[s]) begin
          history_ptr_q[s]  <= {SD_QUEUE_PTR_W{1'b0}};
          history_full_q[s] <= 1'b0;
        end else if (history_hit[s]) begin
          if (iss_final_f3) begin
            history_ptr_q[s]  <= {SD_QUEUE_PTR_W{1'b0}};
            history_full_q[s] <= 1'b0;
          end else begin
            history_ptr_q[s] <= history_ptr_q[s] + 1'b1;
            if (&history_ptr_q[s]) begin
              history_full_q[s] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // The entry is read at F3 and rewritten at stage 0, never in the same cycle,
  // because a read and a write of one address return undefined data.
  sd_ram_1r1w #(
      .WIDTH (SD_BEAT_W),
      .DEPTH (SD_NUM_STREAMS * SD_HIST_BEATS),
      .ADDR_W(SD_HIST_AW)
  ) u_history (
      .clk      (clk),
      .ram_ren  (iss_la_valid),
      .ram_raddr({iss_stream_f3, history_ptr_f3}),
      .ram_rdata(history_rdata),
      .ram_wen  (iss_valid),
      .ram_waddr({iss_stream, history_ptr_s0}),
      .ram_wdata(iss_data)
  );

  always @(posedge clk) begin
    outgoing_q <= history_full_f4 ? history_rdata : {SD_BEAT_W{1'b0}};
  end

  assign iss_outgoing = outgoing_q;
`else
  // Gear needs no outgoing bytes. The history inputs are kept so that both
  // builds share one port list.
  (* unused *)
  wire unused_history = &{1'b0, iss_la_valid, iss_final_f3, iss_valid, iss_stream, iss_data};
  assign iss_outgoing = {SD_BEAT_W{1'b0}};
`endif

endmodule
