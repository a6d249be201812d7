// Tag, grant, slot and ring-safety checks for sd_dispatch and its block builder
module sd_dispatch_checker (
    input logic clk,
    input logic rst_n,
    input logic beat,
    input logic [3:0] bs,
    input logic stg_s1_final,
    input logic [3:0] stg_s1_nbytes,
    input logic [12:0] stg_s1_ring,
    input logic chunk_new,
    input logic [5:0] tag_a,
    input logic [15:0] tok_hit,
    input logic grant_go,
    input logic grant_skip,
    input logic [5:0] grant_tag,
    input logic [3:0] grant_slot,
    input logic [15:0] bld_slot_free,
    input logic [1:0] pool_take,
    input logic [6:0] pool_count,
    input logic [2:0] held_tags_q[16],
    input logic [2:0] mark_cnt_q[16],
    input logic [15:0] open_valid_q,
    input logic [5:0] open_tag_q[16],
    input logic [15:0] drop_pend_q,
    input logic [63:0] tag_queued_q,
    input logic [63:0] tag_dropped_q,
    input logic [63:0] tag_free_pend_q,
    input logic [3:0] tag_stream_q[64],
    input logic [12:0] tag_start_q[64],
    input logic [15:0] dsp_live,
    input logic dsp_app0_valid,
    input logic [5:0] dsp_app0_tag,
    input logic dsp_app1_valid,
    input logic [5:0] dsp_app1_tag,
    input logic [3:0] dsp_app1_stream,
    input logic [1:0] dsp_app1_kind,
    input logic dsp_drop_valid,
    input logic [5:0] dsp_drop_tag,
    input logic rec_free_valid,
    input logic [5:0] rec_free_tag,
    input logic dsp_blk_valid,
    input logic [3:0] dsp_blk_slot,
    input logic dsp_blk_first,
    input logic dsp_blk_last,
    input logic [5:0] dsp_blk_tag,
    input logic [15:0] sha_buf_empty,
    input logic [15:0] sha_blk_start,
    input logic [15:0] slot_valid,
    input logic [15:0] slot_done,
    input logic [15:0] slot_final,
    input logic [5:0] slot_tag[16],
    input logic [3:0] slot_stream[16],
    input logic [6:0] slot_seq[16],
    input logic [16:0] slot_len[16],
    input logic [12:0] slot_rd[16]
);
  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WORD_W = SD_RING_PTR_W - 4;
  localparam int MARK_DEPTH = 4;

  string test_name;
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sd_dispatch_checker";
  end

  task automatic fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s sd_dispatch_checker: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // a tag under a drop that is not sent yet belongs to no live chunk
  function automatic logic drop_pending(input logic [5:0] tag);
    logic [3:0] stream = tag_stream_q[tag];
    return drop_pend_q[stream] && open_tag_q[stream] == tag;
  endfunction

  // shadow of allocated tags, arrival order and final blocks in flight
  logic [SD_NUM_TAGS-1:0] live_q;
  logic [5:0] arrival_q[$];
  int final_out_q[SD_NUM_STREAMS];

  // finals started per stream, and blocks written per slot before the
  // previous chunk of the stream started its final block
  logic [6:0] finals_started_q[SD_NUM_STREAMS];
  int early_q[SD_NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      arrival_q.delete();
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        final_out_q[s] <= 0;
        finals_started_q[s] <= '0;
      end
      for (int q = 0; q < SD_NUM_SLOTS; q++) early_q[q] <= 0;
    end else begin
      // each tag allocated once and freed once
      if (dsp_app0_valid && live_q[dsp_app0_tag])
        fail($sformatf("tag %0d allocated twice", dsp_app0_tag));
      if (dsp_app1_valid && live_q[dsp_app1_tag])
        fail($sformatf("tag %0d allocated twice", dsp_app1_tag));
      if (dsp_app0_valid && dsp_app1_valid && dsp_app0_tag == dsp_app1_tag)
        fail("one tag on both append ports");
      if (rec_free_valid && !live_q[rec_free_tag])
        fail($sformatf("tag %0d freed while free", rec_free_tag));
      if (dsp_drop_valid && !live_q[dsp_drop_tag])
        fail($sformatf("drop of free tag %0d", dsp_drop_tag));
      if (dsp_app0_valid) live_q[dsp_app0_tag] <= 1'b1;
      if (dsp_app1_valid) live_q[dsp_app1_tag] <= 1'b1;
      if (rec_free_valid) live_q[rec_free_tag] <= 1'b0;

      // grants and skips take chunks strictly in arrival order
      if (grant_go || grant_skip) begin
        if (arrival_q.size() == 0) fail("grant from an empty queue");
        else if (arrival_q[0] != grant_tag)
          fail($sformatf("grant of tag %0d ahead of tag %0d", grant_tag, arrival_q[0]));
        else void'(arrival_q.pop_front());
      end
      if (chunk_new) arrival_q.push_back(tag_a);

      // at most one final block per stream written and not yet started
      for (int q = 0; q < SD_NUM_SLOTS; q++) begin
        if (sha_blk_start[q] && slot_final[q] && slot_valid[q]) begin
          final_out_q[slot_stream[q]] <= final_out_q[slot_stream[q]] - 1;
        end
      end
      if (dsp_blk_valid && dsp_blk_last) begin
        if (final_out_q[slot_stream[dsp_blk_slot]] != 0)
          fail($sformatf(
               "final block of tag %0d before the previous final block started", dsp_blk_tag));
        final_out_q[slot_stream[dsp_blk_slot]] <= 1;
      end

      // The early blocks of a chunk are a prefix, and they must end before
      // block (length - 1) / 64, which holds the last byte.
      begin
        logic [6:0] started[SD_NUM_STREAMS];
        for (int s = 0; s < SD_NUM_STREAMS; s++) started[s] = finals_started_q[s];
        for (int q = 0; q < SD_NUM_SLOTS; q++)
        if (sha_blk_start[q] && slot_final[q] && slot_valid[q])
          started[slot_stream[q]] = started[slot_stream[q]] + 7'd1;
        for (int s = 0; s < SD_NUM_STREAMS; s++) finals_started_q[s] <= started[s];
      end
      if (dsp_blk_valid) begin
        automatic int q = int'(dsp_blk_slot);
        automatic int early = dsp_blk_first ? 0 : early_q[q];
        if (finals_started_q[slot_stream[q]] != slot_seq[q]) early++;
        if (dsp_blk_last && early > (int'(slot_len[q]) - 1) / 64)
          fail($sformatf(
               "block %0d of tag %0d (length %0d) before the previous chunk started its final block",
               early - 1,
               dsp_blk_tag,
               slot_len[q]
               ));
        early_q[q] <= early;
      end
    end
  end

  // The ring write of a beat must stay within one lap of the oldest unread
  // word of every live chunk of its stream, whether hashing or queued.
  logic [WORD_W-1:0] write_word;
  logic [SD_NUM_SLOTS-1:0] slot_overrun;
  logic [SD_NUM_TAGS-1:0] queue_overrun;
  logic [SD_NUM_STREAMS-1:0] unread;
  always_comb begin
    write_word = stg_s1_ring[SD_RING_PTR_W-1:4];
    unread = '0;
    for (int q = 0; q < SD_NUM_SLOTS; q++) begin
      slot_overrun[q] = beat && stg_s1_nbytes != 0 && slot_valid[q] && !slot_done[q] &&
          slot_stream[q] == bs &&
          WORD_W'(write_word - slot_rd[q][SD_RING_PTR_W-1:4]) >= WORD_W'(SD_RING_WORDS);
      if (slot_valid[q] && !slot_done[q]) unread[slot_stream[q]] = 1'b1;
    end
    for (int t = 0; t < SD_NUM_TAGS; t++) begin
      queue_overrun[t] = beat && stg_s1_nbytes != 0 && tag_queued_q[t] && !tag_dropped_q[t] &&
          !drop_pending(6'(t)) && tag_stream_q[t] == bs &&
          WORD_W'(write_word - tag_start_q[t][SD_RING_PTR_W-1:4]) >= WORD_W'(SD_RING_WORDS);
      if (tag_queued_q[t] && !tag_dropped_q[t] && !drop_pending(6'(t)))
        unread[tag_stream_q[t]] = 1'b1;
    end
  end

  a_ring_overrun_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_overrun == '0)
  else fail("ring write over unread bytes of a hashing chunk");

  a_ring_overrun_queued :
  assert property (@(posedge clk) disable iff (!rst_n) queue_overrun == '0)
  else fail("ring write over unread bytes of a queued chunk");

  a_live_flag :
  assert property (@(posedge clk) disable iff (!rst_n) (unread & ~dsp_live & ~tok_hit) == '0)
  else fail("stream reported without a live chunk while one is unread");

  // slots
  a_grant_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_go |-> bld_slot_free[grant_slot])
  else fail("grant of a busy slot");

  logic [SD_NUM_SLOTS-1:0] tag_in_slot;
  always_comb begin
    for (int q = 0; q < SD_NUM_SLOTS; q++)
    tag_in_slot[q] = slot_valid[q] && slot_tag[q] == grant_tag;
  end

  a_grant_tag_once :
  assert property (@(posedge clk) disable iff (!rst_n) grant_go |-> tag_in_slot == '0)
  else fail("chunk granted a second slot");

  a_block_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_blk_valid |-> slot_valid[dsp_blk_slot] && slot_tag[dsp_blk_slot] == dsp_blk_tag &&
      sha_buf_empty[dsp_blk_slot])
  else fail("block for a slot that does not own its tag or buffer");

  // tags
  a_tags_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pool_count) + $countones(
      live_q
  ) + int'(dsp_app0_valid) + int'(dsp_app1_valid) + $countones(
      tag_free_pend_q
  ) == SD_NUM_TAGS)
  else fail("tags lost or duplicated");

  a_pool_enough :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(pool_take) <= pool_count)
  else fail("more tags taken than free");

  a_beat_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> held_tags_q[bs] >= (stg_s1_final ? 3'd2 : 3'd1))
  else fail("beat without its reserved tags");

  generate
    for (genvar s = 0; s < SD_NUM_STREAMS; s++) begin : g_stream
      a_marker_room :
      assert property (@(posedge clk) disable iff (!rst_n) tok_hit[s] |-> mark_cnt_q[s] < 3'(MARK_DEPTH))
      else fail($sformatf("fifth ABORT marker waiting on stream %0d, ABORT_FULL let it in", s));

      a_marker_after_drop :
      assert property (@(posedge clk) disable iff (!rst_n)
          dsp_app1_valid && dsp_app1_kind == SD_KIND_ABORT && dsp_app1_stream == 4'(s) |->
          !drop_pend_q[s] && !(tok_hit[s] && open_valid_q[s]))
      else fail($sformatf("ABORT marker of stream %0d ahead of its drop", s));
    end
  endgenerate

  initial begin
    a_slots_cover_streams :
    assert (SD_NUM_SLOTS >= SD_NUM_STREAMS)
    else fail("fewer hash slots than streams");
  end

endmodule

bind sd_dispatch sd_dispatch_checker u_sd_dispatch_checker (
    .*,
    .slot_valid (u_builder.slot_valid_q),
    .slot_done  (u_builder.slot_done_q),
    .slot_final (u_builder.slot_final_q),
    .slot_tag   (u_builder.slot_tag_q),
    .slot_stream(u_builder.slot_stream_q),
    .slot_seq   (u_builder.slot_seq_q),
    .slot_len   (u_builder.slot_len_q),
    .slot_rd    (u_builder.slot_rd_q)
);

// ===========================================================================
// Properties shared with the formal proofs in dv/formal. The proofs follow one
// tag or one chunk chosen by the solver, and these checks follow all of them.
// ===========================================================================

// Tag pool ownership
module sd_tag_pool_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] dsp_pool_take,
    input logic       dsp_pool_put0_valid,
    input logic [5:0] dsp_pool_put0_tag,
    input logic       dsp_pool_put1_valid,
    input logic [5:0] dsp_pool_put1_tag,
    input logic [5:0] dsp_pool_head0,
    input logic [5:0] dsp_pool_head1,
    input logic [6:0] dsp_pool_count
);

  localparam int NUM_TAGS = 64;

  logic [NUM_TAGS-1:0] held_q;
  wire take0 = dsp_pool_take != 2'd0;
  wire take1 = dsp_pool_take == 2'd2;
  wire [6:0] put_count = 7'(dsp_pool_put0_valid) + 7'(dsp_pool_put1_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (dsp_pool_put0_valid) held_q[dsp_pool_put0_tag] <= 1'b0;
      if (dsp_pool_put1_valid) held_q[dsp_pool_put1_tag] <= 1'b0;
      if (take0) held_q[dsp_pool_head0] <= 1'b1;
      if (take1) held_q[dsp_pool_head1] <= 1'b1;
    end
  end

  // user side, assumed in the proof
  a_pool_take_available :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_pool_take != 2'd3 && 7'(dsp_pool_take) <= dsp_pool_count)
  else $error("more tags taken than the pool holds");

  a_pool_put_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!dsp_pool_put0_valid || held_q[dsp_pool_put0_tag]) &&
      (!dsp_pool_put1_valid || held_q[dsp_pool_put1_tag]))
  else $error("tag returned to the pool twice");

  a_pool_put_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_pool_put0_valid && dsp_pool_put1_valid |-> dsp_pool_put0_tag != dsp_pool_put1_tag)
  else $error("one tag returned on both ports");

  a_pool_put_room :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_pool_count + put_count <= 7'(NUM_TAGS))
  else $error("more tags returned than are out");

  // pool side, proven
  a_pool_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!take0 || !held_q[dsp_pool_head0]) && (!take1 || !held_q[dsp_pool_head1]))
  else $error("tag handed out while it is held");

  a_pool_take_twice :
  assert property (@(posedge clk) disable iff (!rst_n) take1 |-> dsp_pool_head0 != dsp_pool_head1)
  else $error("one tag handed out twice in a cycle");

  a_pool_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(dsp_pool_count) + $countones(held_q) == NUM_TAGS)
  else $error("pool count %0d with %0d tags held", dsp_pool_count, $countones(held_q));

endmodule

bind sd_tag_pool sd_tag_pool_checker u_sd_tag_pool_checker (.*);

// Grant queue order
module sd_grant_order_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       chunk_new,
    input logic [5:0] tag_a,
    input logic       grant_go,
    input logic       grant_skip,
    input logic [5:0] grant_tag,
    input logic       dsp_app0_valid,
    input logic [5:0] dsp_app0_tag,
    input logic       dsp_app1_valid,
    input logic [5:0] dsp_app1_tag,
    input logic       rec_free_valid,
    input logic [5:0] rec_free_tag
);

  localparam int NUM_TAGS = 64;

  logic [5:0] waiting_q[$];
  logic [NUM_TAGS-1:0] appended_q;
  logic order_error_q;
  logic empty_error_q;
  int depth_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q.delete();
      appended_q <= '0;
      order_error_q <= 1'b0;
      empty_error_q <= 1'b0;
      depth_q <= 0;
    end else begin
      if (rec_free_valid) appended_q[rec_free_tag] <= 1'b0;
      if (dsp_app0_valid) appended_q[dsp_app0_tag] <= 1'b1;
      if (dsp_app1_valid) appended_q[dsp_app1_tag] <= 1'b1;

      order_error_q <= 1'b0;
      empty_error_q <= 1'b0;
      if (grant_go || grant_skip) begin
        if (waiting_q.size() == 0) begin
          empty_error_q <= 1'b1;
        end else begin
          if (waiting_q[0] != grant_tag) begin
            $display("grant queue: tag %0d left ahead of tag %0d", grant_tag, waiting_q[0]);
            order_error_q <= 1'b1;
          end
          void'(waiting_q.pop_front());
        end
      end
      if (chunk_new) waiting_q.push_back(tag_a);
      depth_q <= waiting_q.size();
    end
  end

  a_grant_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error_q)
  else $error("grant queue out of arrival order");

  a_grant_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !empty_error_q)
  else $error("grant or skip with no chunk waiting");

  // record side, assumed in the proof
  a_free_appended :
  assert property (@(posedge clk) disable iff (!rst_n) rec_free_valid |-> appended_q[rec_free_tag])
  else $error("tag %0d freed without an append", rec_free_tag);

  a_grant_depth :
  assert property (@(posedge clk) disable iff (!rst_n) depth_q <= NUM_TAGS)
  else $error("%0d chunks waiting for a grant", depth_q);

endmodule

bind sd_dispatch sd_grant_order_checker u_sd_grant_order_checker (.*);
