// Protocol and budget checks for sd_sha_bank
module sd_sha_checker (
    clk,
    rst_n,
    dsp_blk_valid,
    dsp_blk_slot,
    dsp_blk_data,
    dsp_blk_first,
    dsp_blk_last,
    dsp_blk_tag,
    sha_buf_empty,
    sha_blk_start,
    sha_slot_done,
    dsp_slot_kill,
    sha_dig_valid,
    sha_dig_tag,
    sha_dig_data,
    idx_dig_ready,
    sha_idle,
    sha_engine_dig_valid,
    sha_engine_dig_take
);

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;
  `include "sd_params.vh"

  // Block to block in one slot: 64 rounds at two cycles each plus one
  // feed-forward turn. A buffer filled at least three cycles earlier must
  // start the moment the previous block allows it.
  localparam int BLOCK_CYCLES = 130;
  localparam int START_LATENCY = 3;
  localparam int AGE_W = 8;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  input logic clk;
  input logic rst_n;
  input logic dsp_blk_valid;
  input logic [SD_SLOT_W-1:0] dsp_blk_slot;
  input logic [SD_BLOCK_W-1:0] dsp_blk_data;
  input logic dsp_blk_first;
  input logic dsp_blk_last;
  input logic [SD_TAG_W-1:0] dsp_blk_tag;
  input logic [SD_NUM_SLOTS-1:0] sha_buf_empty;
  input logic [SD_NUM_SLOTS-1:0] sha_blk_start;
  input logic [SD_NUM_SLOTS-1:0] sha_slot_done;
  input logic [SD_NUM_SLOTS-1:0] dsp_slot_kill;
  input logic sha_dig_valid;
  input logic [SD_TAG_W-1:0] sha_dig_tag;
  input logic [SD_DIGEST_W-1:0] sha_dig_data;
  input logic idx_dig_ready;
  input logic sha_idle;
  input logic [SD_NUM_ENGINES-1:0] sha_engine_dig_valid;
  input logic [SD_NUM_ENGINES-1:0] sha_engine_dig_take;

  // shadow of every slot and tag
  logic [SD_NUM_SLOTS-1:0] open_q;
  logic [SD_NUM_SLOTS-1:0] final_seen_q;
  logic [SD_NUM_SLOTS-1:0] full_q;
  logic [SD_NUM_SLOTS-1:0] full_final_q;
  logic [SD_NUM_SLOTS-1:0] final_started_q;
  logic [SD_TAG_W-1:0] slot_tag_q[SD_NUM_SLOTS];
  logic [AGE_W-1:0] full_age_q[SD_NUM_SLOTS];
  logic [AGE_W-1:0] since_start_q[SD_NUM_SLOTS];
  logic [SD_NUM_TAGS-1:0] pending_q;
  logic [SD_SLOT_W-1:0] tag_slot_q[SD_NUM_TAGS];
  logic [SD_NUM_SLOTS-1:0] expected_done_q;
  logic [SD_ENGINE_W:0] passed_over_q[SD_NUM_ENGINES];
  logic out_of_reset_q;

  string test_name;

  logic write;
  logic handshake;
  logic [SD_SLOT_W-1:0] handshake_slot;
  logic [SD_NUM_SLOTS-1:0] late;
  logic [SD_NUM_SLOTS-1:0] early;
  logic [SD_NUM_ENGINES-1:0] unfair;

  assign write = dsp_blk_valid && !dsp_slot_kill[dsp_blk_slot];
  assign handshake = sha_dig_valid && idx_dig_ready;
  assign handshake_slot = tag_slot_q[sha_dig_tag];

  always_comb begin
    for (int slot = 0; slot < SD_NUM_SLOTS; slot++) begin
      late[slot] = full_q[slot] && !sha_blk_start[slot] &&
          (since_start_q[slot] >= AGE_W'(BLOCK_CYCLES)) &&
          (full_age_q[slot] >= AGE_W'(START_LATENCY));
      early[slot] = sha_blk_start[slot] && (since_start_q[slot] < AGE_W'(BLOCK_CYCLES));
    end
    for (int engine = 0; engine < SD_NUM_ENGINES; engine++) begin
      unfair[engine] = passed_over_q[engine] >= (SD_ENGINE_W + 1)'(SD_NUM_ENGINES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      final_seen_q <= '0;
      full_q <= '0;
      full_final_q <= '0;
      final_started_q <= '0;
      pending_q <= '0;
      expected_done_q <= '0;
      out_of_reset_q <= 1'b0;
      for (int slot = 0; slot < SD_NUM_SLOTS; slot++) begin
        slot_tag_q[slot] <= '0;
        full_age_q[slot] <= '0;
        since_start_q[slot] <= AGE_MAX;
      end
      for (int tag = 0; tag < SD_NUM_TAGS; tag++) begin
        tag_slot_q[tag] <= '0;
      end
      for (int engine = 0; engine < SD_NUM_ENGINES; engine++) begin
        passed_over_q[engine] <= '0;
      end
    end else begin
      // digests taken from other engines while this one waits
      for (int engine = 0; engine < SD_NUM_ENGINES; engine++) begin
        if (!sha_engine_dig_valid[engine] || sha_engine_dig_take[engine]) begin
          passed_over_q[engine] <= '0;
        end else if (sha_engine_dig_take != '0) begin
          passed_over_q[engine] <= passed_over_q[engine] + 1'b1;
        end
      end

      out_of_reset_q  <= 1'b1;
      expected_done_q <= handshake ? (SD_NUM_SLOTS'(1) << handshake_slot) : '0;

      for (int slot = 0; slot < SD_NUM_SLOTS; slot++) begin
        if (full_age_q[slot] != AGE_MAX) full_age_q[slot] <= full_age_q[slot] + 1'b1;
        if (since_start_q[slot] != AGE_MAX) since_start_q[slot] <= since_start_q[slot] + 1'b1;

        if (dsp_slot_kill[slot]) begin
          open_q[slot] <= 1'b0;
          final_seen_q[slot] <= 1'b0;
          full_q[slot] <= 1'b0;
          final_started_q[slot] <= 1'b0;
          since_start_q[slot] <= AGE_MAX;
        end else begin
          if (write && (dsp_blk_slot == SD_SLOT_W'(slot))) begin
            full_q[slot] <= 1'b1;
            full_final_q[slot] <= dsp_blk_last;
            full_age_q[slot] <= '0;
            if (dsp_blk_first) begin
              open_q[slot] <= 1'b1;
              slot_tag_q[slot] <= dsp_blk_tag;
            end
            if (dsp_blk_last) final_seen_q[slot] <= 1'b1;
          end else if (sha_blk_start[slot]) begin
            full_q[slot] <= 1'b0;
          end

          if (sha_blk_start[slot]) begin
            since_start_q[slot] <= AGE_W'(1);
            if (full_final_q[slot]) final_started_q[slot] <= 1'b1;
          end

          if (handshake && (handshake_slot == SD_SLOT_W'(slot))) begin
            open_q[slot] <= 1'b0;
            final_seen_q[slot] <= 1'b0;
            final_started_q[slot] <= 1'b0;
          end
        end
      end

      if (write && dsp_blk_last) begin
        pending_q[dsp_blk_tag]  <= 1'b1;
        tag_slot_q[dsp_blk_tag] <= dsp_blk_slot;
      end
      if (handshake) pending_q[sha_dig_tag] <= 1'b0;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sd_sha_checker";
  end

  task automatic fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s sd_sha_checker: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // dispatch side
  a_write_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_blk_valid |-> sha_buf_empty[dsp_blk_slot])
  else fail("block written into a full buffer");

  a_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && dsp_blk_first |-> !open_q[dsp_blk_slot])
  else fail("first block for a slot that holds a chunk");

  a_next_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && !dsp_blk_first |-> open_q[dsp_blk_slot] && !final_seen_q[dsp_blk_slot])
  else fail("block for a slot without an open chunk");

  a_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && !dsp_blk_first |-> dsp_blk_tag == slot_tag_q[dsp_blk_slot])
  else fail("block tag differs from the chunk tag");

  a_final_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && dsp_blk_last |-> !pending_q[dsp_blk_tag])
  else fail("second final block for a tag");

  a_kill_open :
  assert property (@(posedge clk) disable iff (!rst_n) (dsp_slot_kill & final_seen_q) == '0)
  else fail("kill of a slot whose chunk is closed");

  // starts and budget
  a_start_full :
  assert property (@(posedge clk) disable iff (!rst_n) (sha_blk_start & ~full_q) == '0)
  else fail("block start without a full buffer");

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) early == '0)
  else fail("block start before the previous block is done");

  a_block_budget :
  assert property (@(posedge clk) disable iff (!rst_n) late == '0)
  else fail("buffered block not started within the budget");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> sha_buf_empty == ~(full_q & ~sha_blk_start))
  else fail("sha_buf_empty does not follow the buffer");

  // digests
  a_digest_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      sha_dig_valid |-> pending_q[sha_dig_tag] && final_started_q[handshake_slot] &&
      slot_tag_q[handshake_slot] == sha_dig_tag)
  else fail("digest without a started final block of its tag");

  a_digest_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sha_dig_valid && !idx_dig_ready |=> sha_dig_valid && $stable(
      sha_dig_tag
  ) && $stable(
      sha_dig_data
  ))
  else fail("digest changed while waiting");

  a_slot_done :
  assert property (@(posedge clk) disable iff (!rst_n) sha_slot_done == expected_done_q)
  else fail("sha_slot_done does not match the digest taken");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> sha_idle == (open_q == '0))
  else fail("sha_idle does not match the slots");

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      unfair == '0)
  else fail("engine digest passed over by a full round of other engines");

  // nothing valid in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !sha_dig_valid && sha_blk_start == '0 &&
      sha_slot_done == '0 && sha_buf_empty == '0)
  else fail("output active in reset");

  // every stream can hold a slot with its open chunk
  initial begin
    a_slots_cover_streams :
    assert (SD_NUM_SLOTS >= SD_NUM_STREAMS)
    else fail("fewer hash slots than streams");
  end

endmodule

bind sd_sha_bank sd_sha_checker u_sd_sha_checker (.*);

// ===========================================================================
// Properties shared with the formal proofs in dv/formal. The engine proof
// assumes the dispatch and bank rules checked here, and the bank proof assumes
// the engine rule that the engine proof shows.
// ===========================================================================

// Slot ownership in one engine
module sd_sha_engine_proof_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] sha_buf_we,
    input logic       dsp_blk_first,
    input logic       dsp_blk_last,
    input logic [5:0] dsp_blk_tag,
    input logic [1:0] dsp_slot_kill,
    input logic [1:0] sha_buf_empty,
    input logic [1:0] sha_blk_start,
    input logic       sha_engine_dig_valid,
    input logic       sha_engine_dig_slot,
    input logic [5:0] sha_engine_dig_tag,
    input logic       sha_engine_dig_take,
    input logic [1:0] sha_engine_dig_release
);

  logic [1:0] owned_q;
  logic [1:0] closed_q;
  logic [5:0] tag_q[2];
  logic [1:0] full_q;
  logic [1:0] full_last_q;
  logic [1:0] final_started_q;
  logic [1:0] sent_q;
  logic running_q;

  wire [1:0] write = sha_buf_we & ~dsp_slot_kill;
  wire [1:0] take = sha_engine_dig_take ? 2'b01 << sha_engine_dig_slot : 2'b00;
  wire offered = sha_engine_dig_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      closed_q <= '0;
      full_q <= '0;
      full_last_q <= '0;
      final_started_q <= '0;
      sent_q <= '0;
      running_q <= 1'b0;
      tag_q[0] <= '0;
      tag_q[1] <= '0;
    end else begin
      running_q <= 1'b1;
      for (int s = 0; s < 2; s++) begin
        if (dsp_slot_kill[s] || sha_engine_dig_release[s]) begin
          owned_q[s] <= 1'b0;
          closed_q[s] <= 1'b0;
          full_q[s] <= 1'b0;
          final_started_q[s] <= 1'b0;
          sent_q[s] <= 1'b0;
        end else begin
          if (write[s]) begin
            full_q[s] <= 1'b1;
            full_last_q[s] <= dsp_blk_last;
            if (dsp_blk_first) begin
              owned_q[s] <= 1'b1;
              tag_q[s] <= dsp_blk_tag;
            end
            if (dsp_blk_last) closed_q[s] <= 1'b1;
          end else if (sha_blk_start[s]) begin
            full_q[s] <= 1'b0;
          end
          if (sha_blk_start[s] && full_last_q[s]) final_started_q[s] <= 1'b1;
          if (take[s]) sent_q[s] <= 1'b1;
        end
      end
    end
  end

  // dispatch and bank side, assumed in the proof
  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_write_empty :
    assert property (@(posedge clk) disable iff (!rst_n) sha_buf_we[s] |-> sha_buf_empty[s])
    else $error("block written into a full buffer");

    a_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        write[s] |-> (dsp_blk_first ? !owned_q[s] : owned_q[s] && !closed_q[s] && tag_q[s] == dsp_blk_tag))
    else $error("block written against the slot rules");

    a_kill_not_closed :
    assert property (@(posedge clk) disable iff (!rst_n) dsp_slot_kill[s] |-> !closed_q[s])
    else $error("kill of a slot whose last block was written");

    a_release_sent :
    assert property (@(posedge clk) disable iff (!rst_n) sha_engine_dig_release[s] |-> sent_q[s])
    else $error("release of a slot whose digest was not taken");
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) sha_buf_we != 2'b11)
  else $error("two block writes in one engine");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) sha_engine_dig_take |-> sha_engine_dig_valid)
  else $error("digest taken without an offer");

  // engine side, proven
  a_start_from_full :
  assert property (@(posedge clk) disable iff (!rst_n) (sha_blk_start & ~full_q) == 2'b00)
  else $error("block start without a full buffer");

  a_empty_follows :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> sha_buf_empty == (~full_q | sha_blk_start))
  else $error("sha_buf_empty does not follow the buffer");

  a_offer_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sha_engine_dig_valid |-> owned_q[offered] && final_started_q[offered] && !sent_q[offered] &&
      sha_engine_dig_tag == tag_q[offered])
  else $error("digest offered by a slot without a started last block, or twice");

endmodule

bind sd_sha_engine sd_sha_engine_proof_checker u_sd_sha_engine_proof_checker (.*);

// Digest hand-over in the bank
module sd_sha_bank_proof_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] sha_engine_dig_valid,
    input logic [ 7:0] sha_engine_dig_slot,
    input logic [ 5:0] sha_engine_dig_tag  [8],
    input logic [ 7:0] sha_engine_dig_take,
    input logic [15:0] sha_release,
    input logic        sha_dig_valid,
    input logic [ 5:0] sha_dig_tag,
    input logic        idx_dig_ready,
    input logic [15:0] sha_slot_done
);

  logic [15:0] sent_q;
  logic [15:0] pending_q;
  logic [5:0] sent_tag_q[16];
  logic [15:0] done_expected_q;
  logic [5:0] pending_tag;
  logic [7:0] offered_sent;

  wire handshake = sha_dig_valid && idx_dig_ready;

  always_comb begin
    pending_tag = '0;
    for (int s = 0; s < 16; s++) begin
      if (pending_q[s]) pending_tag = pending_tag | sent_tag_q[s];
    end
    for (int e = 0; e < 8; e++) begin
      offered_sent[e] = sha_engine_dig_valid[e] && sent_q[{e[2:0], sha_engine_dig_slot[e]}];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      pending_q <= '0;
      done_expected_q <= '0;
      for (int s = 0; s < 16; s++) sent_tag_q[s] <= '0;
    end else begin
      done_expected_q <= handshake ? pending_q : '0;
      sent_q <= sent_q & ~sha_release;
      if (handshake) pending_q <= '0;
      for (int e = 0; e < 8; e++) begin
        if (sha_engine_dig_take[e]) begin
          sent_q[{e[2:0], sha_engine_dig_slot[e]}] <= 1'b1;
          pending_q[{e[2:0], sha_engine_dig_slot[e]}] <= 1'b1;
          sent_tag_q[{e[2:0], sha_engine_dig_slot[e]}] <= sha_engine_dig_tag[e];
        end
      end
    end
  end

  // engine side, assumed in the proof
  a_offer_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) offered_sent == 8'd0)
  else $error("engine offers a slot whose digest the bank holds");

  // bank side, proven
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pending_q) && ((pending_q != '0) == sha_dig_valid))
  else $error("bank output does not hold exactly the one digest taken");

  a_output_tag :
  assert property (@(posedge clk) disable iff (!rst_n) sha_dig_valid |-> sha_dig_tag == pending_tag)
  else $error("bank output tag differs from the tag taken");

  a_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (sha_release & ~(sent_q & pending_q)) == '0)
  else $error("release of a slot whose digest is not at the output");

  a_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n) sha_slot_done == done_expected_q)
  else $error("sha_slot_done does not follow the digest handed on");

endmodule

bind sd_sha_bank sd_sha_bank_proof_checker u_sd_sha_bank_proof_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sha_engine_dig_valid(sha_engine_dig_valid),
    .sha_engine_dig_slot (sha_engine_dig_slot),
    .sha_engine_dig_tag  (sha_engine_dig_tag),
    .sha_engine_dig_take (sha_engine_dig_take),
    .sha_release         (sha_release),
    .sha_dig_valid       (sha_dig_valid),
    .sha_dig_tag         (sha_dig_tag),
    .idx_dig_ready       (idx_dig_ready),
    .sha_slot_done       (sha_slot_done)
);
