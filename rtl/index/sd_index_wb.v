// One write-back entry of the in-flight table
//
// A write-back entry takes over a probe that missed at the end of its chain.
// It writes the digest into the last bucket, or for a spill takes a free
// bucket, writes it whole and then links it into the old bucket. It keeps the
// bucket locked and takes merges until its last write response.
module sd_index_wb (
    input  wire         clk,
    input  wire         rst_n,
    // hand-off from a probe
    input  wire         wb_load,
    input  wire [255:0] wb_load_digest,
    input  wire [  5:0] wb_load_tag,
    input  wire [ 40:0] wb_load_bucket,
    input  wire         wb_load_spill,
    input  wire [  1:0] wb_load_slot,
    input  wire [ 63:0] wb_load_locator,
    input  wire         wb_load_waiters,
    input  wire [  5:0] wb_load_head,
    input  wire [  5:0] wb_load_tail,
    input  wire         wb_load_follower,
    input  wire [  4:0] wb_load_follower_probe,
    // merge and bucket order
    input  wire         wb_append,
    input  wire [  5:0] wb_append_tag,
    input  wire         wb_follow,
    input  wire [  4:0] wb_follow_probe,
    // free bucket
    input  wire         wb_pop,
    input  wire [ 40:0] wb_pop_bucket,
    input  wire         wb_empty_seen,
    // writes
    input  wire         wb_issue,
    input  wire         wb_response,
    input  wire         wb_response_error,
    input  wire         wb_posted,
    // state
    output wire         wb_free,
    output wire         wb_live,
    output wire         wb_retire,
    output wire         wb_pop_request,
    output wire         wb_empty_request,
    output wire         wb_write_request,
    output wire [  1:0] wb_step,
    output wire [255:0] wb_digest,
    output wire [  5:0] wb_tag,
    output wire [ 40:0] wb_bucket,
    output wire [ 40:0] wb_new_bucket,
    output wire [  1:0] wb_slot,
    output wire [  2:0] wb_result,
    output wire [ 63:0] wb_locator,
    output wire         wb_waiters,
    output wire [  5:0] wb_head,
    output wire [  5:0] wb_tail,
    output wire         wb_follower,
    output wire [  4:0] wb_follower_probe
);

  `include "sd_params.vh"

  localparam [1:0] STEP_INSERT = 2'd0;
  localparam [1:0] STEP_BUCKET = 2'd1;
  localparam [1:0] STEP_LINK = 2'd2;

  localparam [2:0] WB_FREE = 3'd0;
  localparam [2:0] WB_POP = 3'd1;
  localparam [2:0] WB_ISSUE = 3'd2;
  localparam [2:0] WB_WRITE = 3'd3;
  localparam [2:0] WB_POST = 3'd4;

  reg  [  2:0] state_q;
  reg  [  1:0] step_q;
  reg          empty_seen_q;
  reg  [  2:0] result_q;
  reg  [255:0] digest_q;
  reg  [  5:0] tag_q;
  reg  [ 40:0] bucket_q;
  reg  [ 40:0] new_bucket_q;
  reg  [  1:0] slot_q;
  reg  [ 63:0] locator_q;
  reg          waiters_q;
  reg  [  5:0] head_q;
  reg  [  5:0] tail_q;
  reg          follower_q;
  reg  [  4:0] follower_probe_q;

  wire         response;
  wire         last_response;

  assign response      = state_q == WB_WRITE && wb_response;
  assign last_response = response && (wb_response_error || step_q != STEP_BUCKET);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WB_FREE;
      step_q  <= STEP_INSERT;
    end else begin
      case (state_q)
        WB_FREE: begin
          if (wb_load) begin
            state_q <= wb_load_spill ? WB_POP : WB_ISSUE;
            step_q  <= wb_load_spill ? STEP_BUCKET : STEP_INSERT;
          end
        end
        WB_POP: begin
          if (wb_pop) begin
            state_q <= WB_ISSUE;
          end
        end
        WB_ISSUE: begin
          if (wb_issue) begin
            state_q <= WB_WRITE;
          end
        end
        WB_WRITE: begin
          if (last_response) begin
            state_q <= WB_POST;
          end else if (response) begin
            state_q <= WB_ISSUE;
            step_q  <= STEP_LINK;
          end
        end
        WB_POST: begin
          if (wb_posted) begin
            state_q <= WB_FREE;
          end
        end
        default: begin
          state_q <= WB_FREE;
        end
      endcase
    end
  end

  // outcome and free-list report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q     <= SD_RESULT_NEW;
      empty_seen_q <= 1'b0;
      waiters_q    <= 1'b0;
      follower_q   <= 1'b0;
    end else if (wb_load) begin
      result_q     <= SD_RESULT_NEW;
      empty_seen_q <= 1'b0;
      waiters_q    <= wb_load_waiters;
      follower_q   <= wb_load_follower;
    end else begin
      if (response && wb_response_error) begin
        result_q <= SD_RESULT_WRITE_ERROR;
      end
      if (wb_empty_seen) begin
        empty_seen_q <= 1'b1;
      end
      if (wb_append) begin
        waiters_q <= 1'b1;
      end
      if (wb_follow) begin
        follower_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_load) begin
      digest_q         <= wb_load_digest;
      tag_q            <= wb_load_tag;
      bucket_q         <= wb_load_bucket;
      slot_q           <= wb_load_slot;
      locator_q        <= wb_load_locator;
      head_q           <= wb_load_head;
      tail_q           <= wb_load_tail;
      follower_probe_q <= wb_load_follower_probe;
    end else begin
      if (wb_append) begin
        if (!waiters_q) begin
          head_q <= wb_append_tag;
        end
        tail_q <= wb_append_tag;
      end
      if (wb_follow) begin
        follower_probe_q <= wb_follow_probe;
      end
    end
    if (wb_pop) begin
      new_bucket_q <= wb_pop_bucket;
    end
  end

  assign wb_free           = state_q == WB_FREE;
  assign wb_live           = state_q == WB_POP || state_q == WB_ISSUE || state_q == WB_WRITE;
  assign wb_retire         = last_response;
  assign wb_pop_request    = state_q == WB_POP;
  assign wb_empty_request  = state_q == WB_POP && !empty_seen_q;
  assign wb_write_request  = state_q == WB_ISSUE;
  assign wb_step           = step_q;
  assign wb_digest         = digest_q;
  assign wb_tag            = tag_q;
  assign wb_bucket         = bucket_q;
  assign wb_new_bucket     = new_bucket_q;
  assign wb_slot           = slot_q;
  assign wb_result         = result_q;
  assign wb_locator        = locator_q;
  assign wb_waiters        = waiters_q;
  assign wb_head           = head_q;
  assign wb_tail           = tail_q;
  assign wb_follower       = follower_q;
  assign wb_follower_probe = follower_probe_q;

endmodule
