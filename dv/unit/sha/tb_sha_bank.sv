// Unit testbench of sd_sha_bank, digests checked against the reference model
module tb_sha_bank;
  `include "sd_params.vh"

  `include "sd_model_dpi.svh"

  localparam string TEST_NAME = "unit_sha";
  localparam int BLOCK_BYTES = 64;
  localparam int BLOCK_CYCLES = 130;
  localparam int ENGINE_SLOTS = SD_NUM_SLOTS / SD_NUM_ENGINES;
  // A buffered block is written at least this long before the previous block
  // of its slot finishes its rounds, so it must start exactly on budget.
  localparam int BUFFERED_BY = BLOCK_CYCLES - 3;
  localparam int START_LIMIT = 4;
  localparam int STALL_LIMIT = 4000;

  class sha_chunk;
    int unsigned tag;
    int unsigned slot;
    int unsigned length;
    logic [SD_BLOCK_W-1:0] blocks[$];
    logic [SD_DIGEST_W-1:0] digest;
    longint write_cycle[$];
    int unsigned written;
    int unsigned started;
    longint last_start;
    longint final_start;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic dsp_blk_valid;
  logic [SD_SLOT_W-1:0] dsp_blk_slot;
  logic [SD_BLOCK_W-1:0] dsp_blk_data;
  logic dsp_blk_first;
  logic dsp_blk_last;
  logic [SD_TAG_W-1:0] dsp_blk_tag;
  logic [SD_NUM_SLOTS-1:0] sha_buf_empty;
  logic [SD_NUM_SLOTS-1:0] sha_blk_start;
  logic [SD_NUM_SLOTS-1:0] sha_slot_done;
  logic [SD_NUM_SLOTS-1:0] dsp_slot_kill;
  logic sha_dig_valid;
  logic [SD_TAG_W-1:0] sha_dig_tag;
  logic [SD_DIGEST_W-1:0] sha_dig_data;
  logic idx_dig_ready;
  logic sha_idle;

  always #5 clk = ~clk;

  sd_sha_bank u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dsp_blk_valid(dsp_blk_valid),
      .dsp_blk_slot (dsp_blk_slot),
      .dsp_blk_data (dsp_blk_data),
      .dsp_blk_first(dsp_blk_first),
      .dsp_blk_last (dsp_blk_last),
      .dsp_blk_tag  (dsp_blk_tag),
      .sha_buf_empty(sha_buf_empty),
      .sha_blk_start(sha_blk_start),
      .sha_slot_done(sha_slot_done),
      .dsp_slot_kill(dsp_slot_kill),
      .sha_dig_valid(sha_dig_valid),
      .sha_dig_tag  (sha_dig_tag),
      .sha_dig_data (sha_dig_data),
      .idx_dig_ready(idx_dig_ready),
      .sha_idle     (sha_idle)
  );

  // bench state
  sha_chunk slot_chunk[SD_NUM_SLOTS];
  sha_chunk tag_chunk[SD_NUM_TAGS];
  bit slot_buf_full[SD_NUM_SLOTS];
  bit done_due;
  int unsigned done_due_slot;
  longint slot_free_cycle[SD_NUM_SLOTS];
  longint cycle;
  longint max_cycles;
  longint last_progress;
  bit passed;
  bit failed;

  // knobs of the running phase
  int unsigned chunks_left;
  int unsigned slot_mask;
  int unsigned ready_pct;
  int unsigned write_pct;
  int unsigned kill_permil;
  int unsigned min_blocks;
  int unsigned max_blocks;
  int unsigned fixed_lengths[$];
  int unsigned write_next;

  // results
  int unsigned digests_checked;
  int unsigned blocks_started;
  int unsigned kills;
  int unsigned kills_buffered;
  int unsigned kills_hashing;
  int unsigned kill_write_same_cycle;
  int unsigned slot_reuse_fast;
  int unsigned pair_busy_cycles;
  int unsigned budget_samples;
  int unsigned budget_min;
  int unsigned budget_max;
  int unsigned late_samples;
  int unsigned first_latency_max;
  bit [BLOCK_BYTES-1:0] residues_seen;
  int unsigned length_zero_seen;
  int unsigned longest_chunk_blocks;
  longint digest_latency_min;
  longint digest_latency_max;

  task automatic fail(input string reason);
    failed = 1'b1;
    $display("SD_TEST_RESULT: FAIL %s %s (cycle %0d)", TEST_NAME, reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // Standard SHA-256 padding, independent of the design.
  function automatic sha_chunk make_chunk(input int unsigned length);
    sha_chunk chunk = new();
    byte unsigned message[] = new[length];
    byte unsigned padded[];
    longint unsigned digest_word[4];
    longint unsigned packed_bytes;
    int unsigned padded_length = ((length + 9 + BLOCK_BYTES - 1) / BLOCK_BYTES) * BLOCK_BYTES;
    longint unsigned bit_length = 64'(length) * 8;
    logic [SD_BLOCK_W-1:0] block;

    foreach (message[i]) message[i] = 8'($urandom);

    // reference digest, fed 8 bytes at a time
    sd_model_sha256_begin();
    for (int i = 0; i < int'(length); i += 8) begin
      packed_bytes = 0;
      for (int k = 0; k < 8 && i + k < int'(length); k++) packed_bytes[8*k+:8] = message[i+k];
      sd_model_sha256_update(packed_bytes, (int'(length) - i < 8) ? int'(length) - i : 8);
    end
    sd_model_sha256_final(digest_word[0], digest_word[1], digest_word[2], digest_word[3]);
    chunk.digest = {digest_word[3], digest_word[2], digest_word[1], digest_word[0]};

    padded = new[padded_length];
    foreach (padded[i]) padded[i] = 8'h00;
    foreach (message[i]) padded[i] = message[i];
    padded[length] = 8'h80;
    for (int i = 0; i < 8; i++) padded[padded_length-1-i] = 8'(bit_length >> (8 * i));

    for (int b = 0; b < int'(padded_length / BLOCK_BYTES); b++) begin
      for (int k = 0; k < BLOCK_BYTES; k++) block[8*k+:8] = padded[b*BLOCK_BYTES+k];
      chunk.blocks.push_back(block);
    end
    chunk.length = length;
    return chunk;
  endfunction

  function automatic int unsigned pick_length();
    int unsigned residues[5] = '{0, 1, 55, 56, 63};
    int unsigned blocks = min_blocks + $urandom_range(max_blocks - min_blocks);
    if (fixed_lengths.size() != 0) return fixed_lengths.pop_front();
    case ($urandom_range(9))
      0: return 0;
      1, 2, 3, 4, 5, 6: return blocks * BLOCK_BYTES + residues[$urandom_range(4)];
      default: return blocks * BLOCK_BYTES + $urandom_range(BLOCK_BYTES - 1);
    endcase
  endfunction

  // block starts seen this cycle
  task automatic observe_starts();
    for (int slot = 0; slot < SD_NUM_SLOTS; slot++) begin
      if (sha_blk_start[slot]) begin
        sha_chunk chunk = slot_chunk[slot];
        longint written_at;
        if (chunk == null || !slot_buf_full[slot]) fail($sformatf("slot %0d started without a block", slot));
        written_at = chunk.write_cycle[chunk.started];
        if (chunk.started > 0) begin
          longint gap = cycle - chunk.last_start;
          if (gap < BLOCK_CYCLES) fail($sformatf("slot %0d started a block after %0d cycles", slot, gap));
          if (written_at <= chunk.last_start + BUFFERED_BY) begin
            if (gap != BLOCK_CYCLES) begin
              fail($sformatf("slot %0d buffered block started after %0d cycles", slot, gap));
            end
            budget_samples++;
            if (gap < budget_min) budget_min = int'(gap);
            if (gap > budget_max) budget_max = int'(gap);
          end else begin
            if (cycle > written_at + START_LIMIT) fail($sformatf("slot %0d late block start", slot));
            late_samples++;
          end
        end else begin
          if (cycle > written_at + START_LIMIT) fail($sformatf("slot %0d late first block", slot));
          if (cycle - written_at > first_latency_max) first_latency_max = int'(cycle - written_at);
        end
        chunk.last_start = cycle;
        chunk.started++;
        if (chunk.started == chunk.blocks.size()) chunk.final_start = cycle;
        slot_buf_full[slot] = 1'b0;
        blocks_started++;
        last_progress = cycle;
      end
    end
  endtask

  task automatic observe_done();
    logic [SD_NUM_SLOTS-1:0] expected = '0;
    if (done_due) expected[done_due_slot] = 1'b1;
    if (sha_slot_done !== expected) fail($sformatf("sha_slot_done %h, expected %h", sha_slot_done, expected));
    if (done_due) begin
      slot_chunk[done_due_slot] = null;
      slot_free_cycle[done_due_slot] = cycle;
    end
    done_due = 1'b0;
  endtask

  task automatic drive_sink();
    idx_dig_ready = ($urandom_range(99) < ready_pct);
    if (sha_dig_valid && idx_dig_ready) begin
      sha_chunk chunk = tag_chunk[sha_dig_tag];
      if (chunk == null) fail($sformatf("digest for tag %0d, which holds no chunk", sha_dig_tag));
      if (chunk.started != chunk.blocks.size()) fail($sformatf("digest of tag %0d before its final block", sha_dig_tag));
      if (cycle < chunk.final_start + BLOCK_CYCLES) fail($sformatf("digest of tag %0d too early", sha_dig_tag));
      if (sha_dig_data !== chunk.digest) begin
        fail($sformatf("digest of tag %0d (length %0d) is %h, expected %h", sha_dig_tag, chunk.length,
                       sha_dig_data, chunk.digest));
      end
      if (cycle - chunk.final_start < digest_latency_min) digest_latency_min = cycle - chunk.final_start;
      if (cycle - chunk.final_start > digest_latency_max) digest_latency_max = cycle - chunk.final_start;
      tag_chunk[sha_dig_tag] = null;
      done_due = 1'b1;
      done_due_slot = chunk.slot;
      digests_checked++;
      last_progress = cycle;
    end
  endtask

  task automatic drive_kill(output logic [SD_NUM_SLOTS-1:0] killed);
    int unsigned candidates[$];
    killed = '0;
    if (kill_permil != 0 && $urandom_range(999) < kill_permil) begin
      for (int slot = 0; slot < SD_NUM_SLOTS; slot++) begin
        sha_chunk chunk = slot_chunk[slot];
        if (chunk != null && chunk.written < chunk.blocks.size()) candidates.push_back(slot);
      end
      if (candidates.size() != 0) begin
        int unsigned slot = candidates[$urandom_range(candidates.size() - 1)];
        sha_chunk chunk = slot_chunk[slot];
        if (slot_buf_full[slot]) kills_buffered++;
        if (chunk.started != 0) kills_hashing++;
        tag_chunk[chunk.tag] = null;
        slot_chunk[slot] = null;
        slot_buf_full[slot] = 1'b0;
        slot_free_cycle[slot] = cycle + 1;
        killed[slot] = 1'b1;
        kills++;
      end
    end
    dsp_slot_kill = killed;
  endtask

  task automatic allocate(input logic [SD_NUM_SLOTS-1:0] killed);
    int unsigned slots[$];
    int unsigned tags[$];
    if (chunks_left == 0) return;
    for (int slot = 0; slot < SD_NUM_SLOTS; slot++) begin
      if (slot_mask[slot] && slot_chunk[slot] == null && !killed[slot]) slots.push_back(slot);
    end
    for (int tag = 0; tag < SD_NUM_TAGS; tag++) begin
      if (tag_chunk[tag] == null) tags.push_back(tag);
    end
    if (slots.size() != 0 && tags.size() != 0) begin
      int unsigned slot = slots[$urandom_range(slots.size() - 1)];
      sha_chunk chunk = make_chunk(pick_length());
      chunk.slot = slot;
      chunk.tag = tags[$urandom_range(tags.size() - 1)];
      slot_chunk[slot] = chunk;
      tag_chunk[chunk.tag] = chunk;
      if (cycle - slot_free_cycle[slot] <= 1) slot_reuse_fast++;
      if (chunk.length == 0) length_zero_seen++;
      residues_seen[chunk.length%BLOCK_BYTES] = 1'b1;
      if (chunk.blocks.size() > longest_chunk_blocks) longest_chunk_blocks = chunk.blocks.size();
      chunks_left--;
    end
  endtask

  task automatic drive_write(input logic [SD_NUM_SLOTS-1:0] killed);
    dsp_blk_valid = 1'b0;
    dsp_blk_slot = SD_SLOT_W'($urandom);
    dsp_blk_first = 1'($urandom);
    dsp_blk_last = 1'($urandom);
    dsp_blk_tag = SD_TAG_W'($urandom);
    for (int word = 0; word < SD_BLOCK_W / 32; word++) dsp_blk_data[32*word+:32] = $urandom;

    if ($urandom_range(99) < write_pct) begin
      for (int step = 0; step < SD_NUM_SLOTS; step++) begin
        int unsigned slot = (write_next + step) % SD_NUM_SLOTS;
        sha_chunk chunk = slot_chunk[slot];
        if (chunk != null && chunk.written < chunk.blocks.size() && sha_buf_empty[slot]) begin
          dsp_blk_valid = 1'b1;
          dsp_blk_slot = SD_SLOT_W'(slot);
          dsp_blk_data = chunk.blocks[chunk.written];
          dsp_blk_first = (chunk.written == 0);
          dsp_blk_last = (chunk.written == chunk.blocks.size() - 1);
          dsp_blk_tag = SD_TAG_W'(chunk.tag);
          chunk.write_cycle.push_back(cycle);
          chunk.written++;
          slot_buf_full[slot] = 1'b1;
          write_next = slot + 1;
          return;
        end
      end
    end

    // A block arriving with its slot's kill must be dropped with the slot.
    for (int slot = 0; slot < SD_NUM_SLOTS; slot++) begin
      if (killed[slot] && sha_buf_empty[slot] && $urandom_range(1) == 0) begin
        dsp_blk_valid = 1'b1;
        dsp_blk_slot = SD_SLOT_W'(slot);
        dsp_blk_last = 1'b0;
        kill_write_same_cycle++;
        return;
      end
    end
  endtask

  task automatic count_pairs();
    for (int engine = 0; engine < SD_NUM_ENGINES; engine++) begin
      bit both = 1'b1;
      for (int local_slot = 0; local_slot < ENGINE_SLOTS; local_slot++) begin
        sha_chunk chunk = slot_chunk[engine*ENGINE_SLOTS+local_slot];
        if (chunk == null || chunk.started == 0) both = 1'b0;
      end
      if (both) pair_busy_cycles++;
    end
  endtask

  task automatic clear_bench();
    foreach (slot_chunk[slot]) begin
      slot_chunk[slot] = null;
      slot_buf_full[slot] = 1'b0;
      slot_free_cycle[slot] = cycle;
    end
    foreach (tag_chunk[tag]) tag_chunk[tag] = null;
    done_due = 1'b0;
  endtask

  task automatic idle_inputs();
    dsp_blk_valid = 1'b0;
    dsp_blk_slot = '0;
    dsp_blk_data = '0;
    dsp_blk_first = 1'b0;
    dsp_blk_last = 1'b0;
    dsp_blk_tag = '0;
    dsp_slot_kill = '0;
    idx_dig_ready = 1'b0;
  endtask

  function automatic bit bench_busy();
    if (done_due) return 1'b1;
    foreach (slot_chunk[slot]) if (slot_chunk[slot] != null) return 1'b1;
    return 1'b0;
  endfunction

  // one cycle of dispatch and index, driven at the falling edge
  task automatic tick();
    logic [SD_NUM_SLOTS-1:0] killed;
    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) fail("cycle limit reached");
    if (bench_busy() && cycle - last_progress > STALL_LIMIT) fail("no progress");
    observe_starts();
    observe_done();
    drive_sink();
    drive_kill(killed);
    allocate(killed);
    drive_write(killed);
    count_pairs();
  endtask

  task automatic run_phase(input string name, input int unsigned chunks);
    longint begin_cycle = cycle;
    int unsigned begin_blocks = blocks_started;
    chunks_left = chunks;
    while (chunks_left != 0 || bench_busy()) tick();
    repeat (2) tick();
    if (!sha_idle) fail($sformatf("bank not idle after phase %s", name));
    $display("phase %s: %0d chunks, %0d blocks, %0d cycles, %.2f blocks per 130 cycles", name, chunks,
             blocks_started - begin_blocks, cycle - begin_cycle,
             real'(blocks_started - begin_blocks) * BLOCK_CYCLES / real'(cycle - begin_cycle));
  endtask

  task automatic set_knobs(input int unsigned mask, input int unsigned ready, input int unsigned write,
                           input int unsigned kill, input int unsigned low, input int unsigned high);
    slot_mask = mask;
    ready_pct = ready;
    write_pct = write;
    kill_permil = kill;
    min_blocks = low;
    max_blocks = high;
  endtask

  task automatic reset_in_traffic();
    chunks_left = 1000;
    repeat (1500 + $urandom_range(500)) tick();
    if (!bench_busy()) fail("reset phase found the bank empty");
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    idle_inputs();
    clear_bench();
    repeat (4) begin
      @(negedge clk);
      cycle++;
      if (sha_dig_valid || sha_blk_start != '0 || sha_slot_done != '0 || sha_buf_empty != '0) begin
        fail("output active in reset");
      end
    end
    rst_n = 1'b1;
    @(negedge clk);
    cycle++;
    if (sha_buf_empty != '1 || !sha_idle) fail("bank not empty after reset");
    chunks_left = 0;
    last_progress = cycle;
  endtask

  int unsigned seed;

  initial begin
    passed = 1'b0;
    failed = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));
    $display("%s: seed %0d", TEST_NAME, seed);

    cycle = 0;
    last_progress = 0;
    write_next = 0;
    budget_min = '1;
    digest_latency_min = 64'(max_cycles);
    budget_max = 0;
    clear_bench();
    idle_inputs();
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // one slot, chunk after chunk
    set_knobs(32'h0001, 100, 100, 0, 0, 0);
    fixed_lengths = '{0, 1, 55, 56, 63, 64, 65, 119, 120, 127, 128, 129, 64 * 20 + 55};
    run_phase("one slot", fixed_lengths.size());
    set_knobs(32'h8000, 30, 100, 0, 0, 0);
    fixed_lengths = '{0, 55, 56, 63, 64, 65, 64 * 100 + 3};
    run_phase("last slot", fixed_lengths.size());

    // both slots of engine 3
    set_knobs(32'h00c0, 100, 100, 0, 8, 16);
    run_phase("engine pair", 8);

    // every slot with long chunks, dispatch always ready
    set_knobs(32'hffff, 100, 100, 0, 24, 32);
    run_phase("full load", 64);

    // dispatch slower than the rounds, so blocks arrive after their slot went idle
    set_knobs(32'h0f00, 100, 3, 0, 1, 6);
    run_phase("slow dispatch", 60);

    // random lengths, backpressure, kills
    set_knobs(32'hffff, 60, 70, 2, 0, 12);
    run_phase("random", 1500);
    set_knobs(32'hffff, 15, 25, 10, 0, 4);
    run_phase("slow sink", 400);

    // short chunks behind a crawling sink, so finished digests queue up
    set_knobs(32'hffff, 3, 100, 0, 0, 1);
    run_phase("digest queue", 200);

    // reset with chunks hashing, then traffic again
    set_knobs(32'hffff, 50, 80, 4, 0, 8);
    reset_in_traffic();
    run_phase("after reset", 200);

    $display("digests %0d, blocks %0d, kills %0d (buffered %0d, hashing %0d, with write %0d)",
             digests_checked, blocks_started, kills, kills_buffered, kills_hashing,
             kill_write_same_cycle);
    $display("block budget: %0d back-to-back starts, %0d to %0d cycles; %0d late-buffered starts",
             budget_samples, budget_min, budget_max, late_samples);
    $display("first block start within %0d cycles of its write, digest %0d to %0d cycles after final start",
             first_latency_max, digest_latency_min, digest_latency_max);
    $display("slot reused at once %0d times, engine pair busy %0d cycles, longest chunk %0d blocks",
             slot_reuse_fast, pair_busy_cycles, longest_chunk_blocks);

    // the run must have covered what it claims
    if (budget_samples < 1000 || budget_min != BLOCK_CYCLES || budget_max != BLOCK_CYCLES) fail("block budget");
    if (kills < 20 || kills_buffered == 0 || kills_hashing == 0 || kill_write_same_cycle == 0) fail("kill cases");
    if (slot_reuse_fast == 0 || pair_busy_cycles == 0 || late_samples == 0) fail("slot cases");
    if (length_zero_seen == 0 || !residues_seen[0] || !residues_seen[1] || !residues_seen[55] ||
        !residues_seen[56] || !residues_seen[63]) fail("length cases");
    if (digests_checked < 1500) fail("too few digests");

    passed = 1'b1;
    $display("SD_TEST_RESULT: PASS %s", TEST_NAME);
    $finish;
  end

  final begin
    if (!passed && !failed) $display("SD_TEST_RESULT: FAIL %s stopped before the end of the test", TEST_NAME);
  end

endmodule
