// One probe entry of the in-flight table
//
// A probe holds one digest from its arrival until its last bucket read has
// returned. It either waits for its predecessor on the same bucket, or reads
// the home bucket and then follows overflow pointers. A hit, a read error or
// the chain limit retires it here; a miss at the chain end moves it to a
// write-back entry.
module sd_index_probe (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] cfg_chain_limit,
    // allocation
    input  wire         probe_alloc,
    input  wire         probe_alloc_wait,
    input  wire [255:0] probe_alloc_digest,
    input  wire [  5:0] probe_alloc_tag,
    input  wire [ 40:0] probe_alloc_bucket,
    // merge and bucket order
    input  wire         probe_append,
    input  wire [  5:0] probe_append_tag,
    input  wire         probe_follow,
    input  wire [  4:0] probe_follow_probe,
    input  wire         probe_release,
    // bucket reads
    input  wire         probe_issue,
    input  wire         probe_beat,
    input  wire [  2:0] probe_beat_index,
    input  wire         probe_beat_equal,
    input  wire         probe_beat_error,
    input  wire         probe_beat_next_zero,
    input  wire [127:0] probe_beat_data,
    // leaving
    input  wire         probe_handoff,
    input  wire         probe_posted,
    // state
    output wire         probe_free,
    output wire         probe_live,
    output wire         probe_retire,
    output wire         probe_read_request,
    output wire         probe_handoff_request,
    output wire [255:0] probe_digest,
    output wire [  5:0] probe_tag,
    output wire [ 40:0] probe_bucket,
    output wire         probe_chain,
    output wire         probe_spill,
    output wire [  1:0] probe_slot,
    output wire [  2:0] probe_result,
    output wire [ 63:0] probe_locator,
    output wire         probe_waiters,
    output wire [  5:0] probe_head,
    output wire [  5:0] probe_tail,
    output wire         probe_follower,
    output wire [  4:0] probe_follower_probe
);

  `include "sd_params.vh"
  `include "sd_bucket.vh"

  localparam [2:0] PROBE_FREE = 3'd0;
  localparam [2:0] PROBE_WAIT = 3'd1;
  localparam [2:0] PROBE_ISSUE = 3'd2;
  localparam [2:0] PROBE_READ = 3'd3;
  localparam [2:0] PROBE_HANDOFF = 3'd4;
  localparam [2:0] PROBE_POST = 3'd5;

  localparam [2:0] BEAT_LOCATORS = 3'd6;
  localparam [2:0] BEAT_CONTROL = 3'd7;
  localparam integer CONTROL_LSB = 64;
  localparam [1:0] BUCKET_FULL = 2'd3;

  reg  [                 2:0] state_q;
  reg  [               255:0] digest_q;
  reg  [                 5:0] tag_q;
  reg  [                40:0] bucket_q;
  reg  [                 7:0] chain_length_q;
  reg                         at_limit_q;
  reg                         chain_q;
  reg                         half_equal_q;
  reg  [                 2:0] match_q;
  reg                         error_q;
  reg                         spill_q;
  reg  [                 1:0] slot_q;
  reg  [                 2:0] result_q;
  reg  [                63:0] locator_q;
  reg                         waiters_q;
  reg  [                 5:0] head_q;
  reg  [                 5:0] tail_q;
  reg                         follower_q;
  reg  [                 4:0] follower_probe_q;

  // bucket decision on the control beat
  wire [                 1:0] count;
  wire                        last_beat;
  wire                        hit;
  wire                        hit_late;
  wire                        read_error;
  wire                        miss;
  wire                        end_chain;
  wire                        end_limit;
  wire                        end_retire;
  wire [SD_CHAIN_LIMIT_W-1:0] next_length;

  assign count = probe_beat_data[CONTROL_LSB+SD_BKT_COUNT_LSB+:SD_BKT_COUNT_W];
  assign last_beat = probe_beat && probe_beat_index == BEAT_CONTROL;
  assign read_error = error_q || probe_beat_error;
  assign hit_late = match_q[2] && count == BUCKET_FULL;
  assign hit = (match_q[0] && count != 2'd0) || (match_q[1] && count[1]) || hit_late;
  assign miss = !read_error && !hit;
  assign end_chain = miss && !probe_beat_next_zero && !at_limit_q;
  assign end_limit = miss && at_limit_q && (!probe_beat_next_zero || count == BUCKET_FULL);
  assign end_retire = read_error || hit || end_limit;
  assign next_length = chain_length_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PROBE_FREE;
    end else begin
      case (state_q)
        PROBE_FREE: begin
          if (probe_alloc) begin
            state_q <= probe_alloc_wait ? PROBE_WAIT : PROBE_ISSUE;
          end
        end
        PROBE_WAIT: begin
          if (probe_release) begin
            state_q <= PROBE_ISSUE;
          end
        end
        PROBE_ISSUE: begin
          if (probe_issue) begin
            state_q <= PROBE_READ;
          end
        end
        PROBE_READ: begin
          if (last_beat) begin
            if (end_retire) begin
              state_q <= PROBE_POST;
            end else if (end_chain) begin
              state_q <= PROBE_ISSUE;
            end else begin
              state_q <= PROBE_HANDOFF;
            end
          end
        end
        PROBE_HANDOFF: begin
          if (probe_handoff) begin
            state_q <= PROBE_FREE;
          end
        end
        PROBE_POST: begin
          if (probe_posted) begin
            state_q <= PROBE_FREE;
          end
        end
        default: begin
          state_q <= PROBE_FREE;
        end
      endcase
    end
  end

  // read progress and outcome
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_length_q <= {SD_CHAIN_LIMIT_W{1'b0}};
      at_limit_q     <= 1'b0;
      chain_q        <= 1'b0;
      half_equal_q   <= 1'b0;
      match_q        <= 3'b000;
      error_q        <= 1'b0;
      spill_q        <= 1'b0;
      slot_q         <= 2'd0;
      result_q       <= SD_RESULT_NEW;
    end else if (probe_alloc) begin
      chain_length_q <= 8'd1;
      at_limit_q     <= cfg_chain_limit <= 8'd1;
      chain_q        <= 1'b0;
    end else if (probe_issue) begin
      match_q <= 3'b000;
      error_q <= 1'b0;
    end else if (probe_beat) begin
      if (probe_beat_error) begin
        error_q <= 1'b1;
      end
      if (probe_beat_index < BEAT_LOCATORS) begin
        if (!probe_beat_index[0]) begin
          half_equal_q <= probe_beat_equal;
        end else begin
          match_q[probe_beat_index[2:1]] <= half_equal_q && probe_beat_equal;
        end
      end
      if (last_beat) begin
        if (read_error) begin
          result_q <= SD_RESULT_READ_ERROR;
        end else if (hit) begin
          result_q <= SD_RESULT_DUPLICATE;
        end else if (end_limit) begin
          result_q <= SD_RESULT_CHAIN_ERROR;
        end else if (end_chain) begin
          chain_length_q <= next_length;
          at_limit_q     <= next_length >= cfg_chain_limit;
          chain_q        <= 1'b1;
        end else begin
          result_q <= SD_RESULT_NEW;
          spill_q  <= count == BUCKET_FULL;
          slot_q   <= count;
        end
      end
    end
  end

  // digest, bucket and found locator
  always @(posedge clk) begin
    if (probe_alloc) begin
      digest_q <= probe_alloc_digest;
      tag_q    <= probe_alloc_tag;
      bucket_q <= probe_alloc_bucket;
    end
    if (probe_beat && probe_beat_index == BEAT_LOCATORS) begin
      locator_q <= match_q[0] ? probe_beat_data[63:0] : probe_beat_data[127:64];
    end
    if (last_beat) begin
      if (miss || read_error) begin
        locator_q <= 64'd0;
      end else if (hit_late && !(match_q[0] || (match_q[1] && count[1]))) begin
        locator_q <= probe_beat_data[63:0];
      end
      if (end_chain) begin
        bucket_q <= probe_beat_data[CONTROL_LSB+SD_BKT_NEXT_LSB+:41];
      end
    end
  end

  // waiters and follower
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiters_q  <= 1'b0;
      follower_q <= 1'b0;
    end else if (probe_alloc) begin
      waiters_q  <= 1'b0;
      follower_q <= 1'b0;
    end else begin
      if (probe_append) begin
        waiters_q <= 1'b1;
      end
      if (probe_follow) begin
        follower_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (probe_append) begin
      if (!waiters_q) begin
        head_q <= probe_append_tag;
      end
      tail_q <= probe_append_tag;
    end
    if (probe_follow) begin
      follower_probe_q <= probe_follow_probe;
    end
  end

  assign probe_free = state_q == PROBE_FREE;
  assign probe_live            = state_q == PROBE_WAIT || state_q == PROBE_ISSUE ||
                                 state_q == PROBE_READ || state_q == PROBE_HANDOFF;
  assign probe_retire = state_q == PROBE_READ && last_beat && end_retire;
  assign probe_read_request = state_q == PROBE_ISSUE;
  assign probe_handoff_request = state_q == PROBE_HANDOFF;
  assign probe_digest = digest_q;
  assign probe_tag = tag_q;
  assign probe_bucket = bucket_q;
  assign probe_chain = chain_q;
  assign probe_spill = spill_q;
  assign probe_slot = slot_q;
  assign probe_result = result_q;
  assign probe_locator = locator_q;
  assign probe_waiters = waiters_q;
  assign probe_head = head_q;
  assign probe_tail = tail_q;
  assign probe_follower = follower_q;
  assign probe_follower_probe = follower_probe_q;

endmodule
