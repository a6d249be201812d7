// Issue scheduler and front end of the boundary loop. Each cycle we pick one
// stream round-robin among those with a queued beat, ring room, tag room, no
// hold and no beat issued in the last 8 cycles. The picked beat is read from
// its queue and reaches stage 0 five cycles after the pick, so a stream's next
// beat enters stage 0 at the earliest in the cycle after its previous beat left
// stage 7. An abort squashes the stream in every front-end stage.
module sd_issue (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_abort_valid,
    input  wire [15:0] reg_abort_mask,
    input  wire [15:0] ing_queue_ready,
    input  wire [15:0] ing_head_final,
    input  wire [63:0] ing_head_nbytes,
    input  wire [63:0] ing_queue_rdata,
    input  wire        ing_idle,
    input  wire [15:0] stg_room,
    input  wire        dsp_tag_room,
    input  wire [15:0] dsp_hold,
    output reg         iss_rsv_valid,
    output reg  [ 3:0] iss_rsv_stream,
    output reg         iss_rsv_final,
    output reg         iss_rsv_empty,
    output reg         iss_la_valid,
    output reg  [63:0] iss_la_data,
    output reg  [ 3:0] iss_stream_f3,
    output reg         iss_final_f3,
    output reg         iss_valid_f4,
    output reg  [ 3:0] iss_stream_f4,
    output reg         iss_valid,
    output reg  [ 3:0] iss_stream,
    output reg  [63:0] iss_data,
    output reg  [ 3:0] iss_nbytes,
    output reg         iss_final,
    output wire        front_idle
);

  `include "sd_params.vh"

  localparam integer GAP_W = 3;
  localparam integer GAP_START = SD_LOOP_STAGES - 1;
  localparam [GAP_W-1:0] GAP_PICKED = GAP_START[GAP_W-1:0];
  localparam [SD_NUM_STREAMS-1:0] STREAM_ONE = {{(SD_NUM_STREAMS - 1) {1'b0}}, 1'b1};

  wire [SD_NUM_STREAMS-1:0] abort_hit = reg_abort_valid ? reg_abort_mask : {SD_NUM_STREAMS{1'b0}};

  // cycles until a stream may be picked again
  reg [GAP_W-1:0] gap_q[0:SD_NUM_STREAMS-1];
  reg [SD_NUM_STREAMS-1:0] gap_clear;
  always @* begin : b_gap_clear
    integer s;
    for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
      gap_clear[s] = gap_q[s] == {GAP_W{1'b0}};
    end
  end

  // round-robin pick
  reg [SD_NUM_STREAMS-1:0] priority_mask_q;
  wire [SD_NUM_STREAMS-1:0] eligible = ing_queue_ready & stg_room & ~dsp_hold & gap_clear & ~abort_hit &
      {SD_NUM_STREAMS{dsp_tag_room}};
  wire [SD_NUM_STREAMS-1:0] eligible_after = eligible & priority_mask_q;
  wire [SD_NUM_STREAMS-1:0] request = (|eligible_after) ? eligible_after : eligible;
  wire [SD_NUM_STREAMS-1:0] grant = request & (~request + STREAM_ONE);
  wire pick = |eligible;

  reg [SD_STREAM_W-1:0] pick_stream;
  reg pick_final;
  reg [SD_NBYTES_W-1:0] pick_nbytes;
  always @* begin : b_pick
    integer s;
    pick_stream = {SD_STREAM_W{1'b0}};
    pick_final  = 1'b0;
    pick_nbytes = {SD_NBYTES_W{1'b0}};
    for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
      if (grant[s]) begin
        pick_stream = pick_stream | s[SD_STREAM_W-1:0];
        pick_final  = pick_final | ing_head_final[s];
        pick_nbytes = pick_nbytes | ing_head_nbytes[SD_NBYTES_W*s+:SD_NBYTES_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_pick_state
    integer s;
    if (!rst_n) begin
      priority_mask_q <= {SD_NUM_STREAMS{1'b0}};
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        gap_q[s] <= {GAP_W{1'b0}};
      end
    end else begin
      if (pick) begin
        priority_mask_q <= ~((grant << 1) - STREAM_ONE);
      end
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        if (grant[s]) begin
          gap_q[s] <= GAP_PICKED;
        end else if (!gap_clear[s]) begin
          gap_q[s] <= gap_q[s] - 1'b1;
        end
      end
    end
  end

  // front-end stages
  reg valid_f2;
  reg [SD_STREAM_W-1:0] stream_f2;
  reg final_f2;
  reg [SD_NBYTES_W-1:0] nbytes_f1;
  reg [SD_NBYTES_W-1:0] nbytes_f2;
  reg [SD_NBYTES_W-1:0] nbytes_f3;
  reg [SD_NBYTES_W-1:0] nbytes_f4;
  reg final_f4;
  reg [SD_BEAT_W-1:0] data_f4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_rsv_valid <= 1'b0;
      iss_rsv_stream <= {SD_STREAM_W{1'b0}};
      iss_rsv_final <= 1'b0;
      iss_rsv_empty <= 1'b0;
      nbytes_f1 <= {SD_NBYTES_W{1'b0}};
      valid_f2 <= 1'b0;
      stream_f2 <= {SD_STREAM_W{1'b0}};
      final_f2 <= 1'b0;
      nbytes_f2 <= {SD_NBYTES_W{1'b0}};
      iss_la_valid <= 1'b0;
      iss_stream_f3 <= {SD_STREAM_W{1'b0}};
      iss_final_f3 <= 1'b0;
      nbytes_f3 <= {SD_NBYTES_W{1'b0}};
      iss_valid_f4 <= 1'b0;
      iss_stream_f4 <= {SD_STREAM_W{1'b0}};
      final_f4 <= 1'b0;
      nbytes_f4 <= {SD_NBYTES_W{1'b0}};
      iss_valid <= 1'b0;
      iss_stream <= {SD_STREAM_W{1'b0}};
      iss_final <= 1'b0;
      iss_nbytes <= {SD_NBYTES_W{1'b0}};
    end else begin
      iss_rsv_valid <= pick;
      iss_rsv_stream <= pick_stream;
      iss_rsv_final <= pick_final;
      iss_rsv_empty <= pick_final && pick_nbytes == {SD_NBYTES_W{1'b0}};
      nbytes_f1 <= pick_nbytes;

      valid_f2 <= iss_rsv_valid && !abort_hit[iss_rsv_stream];
      stream_f2 <= iss_rsv_stream;
      final_f2 <= iss_rsv_final;
      nbytes_f2 <= nbytes_f1;

      iss_la_valid <= valid_f2 && !abort_hit[stream_f2];
      iss_stream_f3 <= stream_f2;
      iss_final_f3 <= final_f2;
      nbytes_f3 <= nbytes_f2;

      iss_valid_f4 <= iss_la_valid && !abort_hit[iss_stream_f3];
      iss_stream_f4 <= iss_stream_f3;
      final_f4 <= iss_final_f3;
      nbytes_f4 <= nbytes_f3;

      iss_valid <= iss_valid_f4 && !abort_hit[iss_stream_f4];
      iss_stream <= iss_stream_f4;
      iss_final <= final_f4;
      iss_nbytes <= nbytes_f4;
    end
  end

  // beat data, the queue RAM answers in the second front-end cycle
  always @(posedge clk) begin
    iss_la_data <= ing_queue_rdata;
    data_f4 <= iss_la_data;
    iss_data <= data_f4;
  end

  assign front_idle = ing_idle && !iss_rsv_valid && !valid_f2 && !iss_la_valid && !iss_valid_f4 && !iss_valid;

endmodule
