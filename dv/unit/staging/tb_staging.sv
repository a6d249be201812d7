// Unit testbench of staging and dispatch, with models of its neighbours
module tb_staging;
  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NS = SD_NUM_STREAMS;
  localparam int NQ = SD_NUM_SLOTS;
  localparam int BLOCK_BYTES = 64;
  // pick to loop output, and the issue's spacing of one stream's beats
  localparam int LOOP_LATENCY = 13;
  localparam int ISSUE_GAP = 8;
  localparam int MATCH_MIN = 2048;
  localparam int STALL_LIMIT = 30000;

  typedef enum int {
    NODE_CHUNK,
    NODE_END,
    NODE_ABORT
  } node_kind_e;

  typedef enum int {
    GEN_RUN,
    GEN_HOLD,
    GEN_DONE
  } gen_state_e;

  class chunk_c;
    int id;
    int stream;
    int inst;
    longint start;
    int len;
    int reason;
    int tag = -1;
    int slot = -1;
    bit dropped;
    longint drop_cycle;
    bit drop_seen;
    bit closed_seen;
    bit granted;
    bit digested;
    bit freed;
    int blocks_written;
    int early_blocks;
    int blocks_started;
    int nblocks;
    bit final_started;
    longint final_start_cycle;
    longint append_cycle;
  endclass

  class node_c;
    node_kind_e kind;
    longint offset;
    int count;
    chunk_c chunk;
    int tag;
    longint ready_at;
  endclass

  class file_c;
    int inst;
    longint len;
    int ends[$];
    int reasons[$];
    bit zero_final;
    int nbeats;
  endclass

  class beat_c;
    int stream;
    file_c file;
    longint base;
    int nbytes;
    bit final_beat;
    longint out_cycle;
    logic [63:0] data;
    bit open;
    int open_pos;
    int open_index;
    bit cut;
    int cut_pos;
    int cut_reason;
    int cut_len;
    bit end_chunk;
    int end_len;
  endclass

  class stream_c;
    int id;
    gen_state_e state;
    file_c files[$];
    int file_index;
    int beat_index;
    longint last_pick;
    longint resume_after;
    chunk_c open_chunk;
    longint close_offset;
    longint last_out;
    bit last_eventful;
    node_c expected[$];
    chunk_c chunks[$];
    int aborts;
  endclass

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic lp_out_valid;
  logic [3:0] lp_out_stream;
  logic [63:0] lp_out_data;
  logic [3:0] lp_out_nbytes;
  logic lp_out_final;
  logic [47:0] lp_out_base;
  logic lp_out_open;
  logic [2:0] lp_out_open_pos;
  logic lp_out_cut;
  logic [2:0] lp_out_cut_pos;
  logic [1:0] lp_out_cut_reason;
  logic [16:0] lp_out_cut_len;
  logic lp_out_end;
  logic [16:0] lp_out_end_len;
  logic iss_rsv_valid;
  logic [3:0] iss_rsv_stream;
  logic iss_rsv_final;
  logic iss_rsv_empty;
  logic [15:0] stg_room;
  logic dsp_tag_room;
  logic [15:0] dsp_hold;
  logic reg_abort_valid;
  logic [15:0] reg_abort_mask;
  logic [79:0] ing_inst_pending;
  logic dsp_blk_valid;
  logic [3:0] dsp_blk_slot;
  logic [511:0] dsp_blk_data;
  logic dsp_blk_first;
  logic dsp_blk_last;
  logic [5:0] dsp_blk_tag;
  logic [15:0] dsp_slot_kill;
  logic [15:0] sha_buf_empty;
  logic [15:0] sha_blk_start;
  logic [15:0] sha_slot_done;
  logic dsp_app0_valid;
  logic [5:0] dsp_app0_tag;
  logic [3:0] dsp_app0_stream;
  logic [1:0] dsp_app0_kind;
  logic [47:0] dsp_app0_offset;
  logic [7:0] dsp_app0_count;
  logic dsp_app1_valid;
  logic [5:0] dsp_app1_tag;
  logic [3:0] dsp_app1_stream;
  logic [1:0] dsp_app1_kind;
  logic [47:0] dsp_app1_offset;
  logic [7:0] dsp_app1_count;
  logic dsp_close0_valid;
  logic [5:0] dsp_close0_tag;
  logic [16:0] dsp_close0_len;
  logic [1:0] dsp_close0_reason;
  logic dsp_close1_valid;
  logic [5:0] dsp_close1_tag;
  logic [16:0] dsp_close1_len;
  logic [1:0] dsp_close1_reason;
  logic dsp_drop_valid;
  logic [5:0] dsp_drop_tag;
  logic rec_free_valid;
  logic [5:0] rec_free_tag;
  logic stg_idle;
  logic dsp_idle;

  always #5 clk = ~clk;

  sd_staging u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lp_out_valid     (lp_out_valid),
      .lp_out_stream    (lp_out_stream),
      .lp_out_data      (lp_out_data),
      .lp_out_nbytes    (lp_out_nbytes),
      .lp_out_final     (lp_out_final),
      .lp_out_base      (lp_out_base),
      .lp_out_open      (lp_out_open),
      .lp_out_open_pos  (lp_out_open_pos),
      .lp_out_cut       (lp_out_cut),
      .lp_out_cut_pos   (lp_out_cut_pos),
      .lp_out_cut_reason(lp_out_cut_reason),
      .lp_out_cut_len   (lp_out_cut_len),
      .lp_out_end       (lp_out_end),
      .lp_out_end_len   (lp_out_end_len),
      .iss_rsv_valid    (iss_rsv_valid),
      .iss_rsv_stream   (iss_rsv_stream),
      .iss_rsv_final    (iss_rsv_final),
      .iss_rsv_empty    (iss_rsv_empty),
      .stg_room         (stg_room),
      .dsp_tag_room     (dsp_tag_room),
      .dsp_hold         (dsp_hold),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .ing_inst_pending (ing_inst_pending),
      .dsp_blk_valid    (dsp_blk_valid),
      .dsp_blk_slot     (dsp_blk_slot),
      .dsp_blk_data     (dsp_blk_data),
      .dsp_blk_first    (dsp_blk_first),
      .dsp_blk_last     (dsp_blk_last),
      .dsp_blk_tag      (dsp_blk_tag),
      .dsp_slot_kill    (dsp_slot_kill),
      .sha_buf_empty    (sha_buf_empty),
      .sha_blk_start    (sha_blk_start),
      .sha_slot_done    (sha_slot_done),
      .dsp_app0_valid   (dsp_app0_valid),
      .dsp_app0_tag     (dsp_app0_tag),
      .dsp_app0_stream  (dsp_app0_stream),
      .dsp_app0_kind    (dsp_app0_kind),
      .dsp_app0_offset  (dsp_app0_offset),
      .dsp_app0_count   (dsp_app0_count),
      .dsp_app1_valid   (dsp_app1_valid),
      .dsp_app1_tag     (dsp_app1_tag),
      .dsp_app1_stream  (dsp_app1_stream),
      .dsp_app1_kind    (dsp_app1_kind),
      .dsp_app1_offset  (dsp_app1_offset),
      .dsp_app1_count   (dsp_app1_count),
      .dsp_close0_valid (dsp_close0_valid),
      .dsp_close0_tag   (dsp_close0_tag),
      .dsp_close0_len   (dsp_close0_len),
      .dsp_close0_reason(dsp_close0_reason),
      .dsp_close1_valid (dsp_close1_valid),
      .dsp_close1_tag   (dsp_close1_tag),
      .dsp_close1_len   (dsp_close1_len),
      .dsp_close1_reason(dsp_close1_reason),
      .dsp_drop_valid   (dsp_drop_valid),
      .dsp_drop_tag     (dsp_drop_tag),
      .rec_free_valid   (rec_free_valid),
      .rec_free_tag     (rec_free_tag),
      .stg_idle         (stg_idle),
      .dsp_idle         (dsp_idle)
  );

  // test knobs
  string test_name;
  int unsigned seed;
  longint max_cycles;
  int sha_round;  // cycles a slot spends on a block
  int sha_round_jitter;
  int sha_start_delay;  // extra random cycles from buffer write to start
  int sha_digest_delay;  // extra random cycles from last round to slot done
  bit sha_enabled;
  int free_delay;  // random record delay before a tag is freed
  int issue_skip_pct;  // cycles in which the issue picks nothing
  int abort_permyriad;  // random aborts per 10000 cycles
  int abort_target;  // directed aborts to make
  int throughput_start;  // cycle the SHA model starts in the throughput test
  int throughput_window;
  longint rate_from;  // window of the byte rate measurement
  longint rate_to;
  longint reset_at;  // cycle of a reset in traffic
  int reset_left;

  // bench state
  longint cycle;
  longint last_progress;
  int next_inst;
  int next_chunk_id;
  stream_c streams[NS];
  beat_c schedule[$];
  chunk_c tag_map[int];
  chunk_c grant_order[$];
  node_c records[NS][$];
  chunk_c slot_owner[NQ];
  chunk_c sha_holder[NQ];
  bit sha_full[NQ];
  bit sha_full_last[NQ];
  longint sha_full_since[NQ];
  longint sha_busy_until[NQ];
  longint sha_done_at[NQ];
  int sha_wait[NQ];
  longint double_abort_at;
  int double_abort_stream;

  // inputs for the next cycle
  logic [15:0] next_buf_empty;
  logic [15:0] next_blk_start;
  logic [15:0] next_slot_done;
  logic next_free_valid;
  logic [5:0] next_free_tag;
  logic next_rsv_valid;
  logic [3:0] next_rsv_stream;
  logic next_rsv_final;
  logic next_rsv_empty;
  logic next_abort_valid;
  logic [15:0] next_abort_mask;
  logic [79:0] next_pending;
  beat_c next_beat;

  // results
  int files_done;
  int chunks_made;
  int blocks_checked;
  int finals_checked;
  int tails_checked;
  int tails_overlapped;
  int rewinds_straddling;
  int aborts_made;
  int aborts_beat_dropped;
  int aborts_beat_kept;
  int resets_made;
  int drops_seen;
  int kills_seen;
  int grants_checked;
  int room_stalls;
  int tag_stalls;
  int collisions;
  longint bytes_out;
  longint rate_bytes;
  int measured_blocks;
  real measured_rate;

  task automatic fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // stream contents, a hash of the instance and the offset
  function automatic logic [7:0] data_byte(input int inst, input longint offset);
    logic [31:0] x;
    x = 32'(inst) * 32'h9E3779B1 ^ 32'(offset) * 32'h85EBCA77 ^ seed * 32'hC2B2AE3D;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    x = x ^ (x >> 15);
    return x[7:0];
  endfunction

  // SHA-256 padding of a chunk, independent of the design
  function automatic int block_count(input int len);
    return (len + 9 + BLOCK_BYTES - 1) / BLOCK_BYTES;
  endfunction

  function automatic logic [7:0] padded_byte(input chunk_c chunk, input int index);
    int total = block_count(chunk.len) * BLOCK_BYTES;
    longint unsigned bits = 64'(chunk.len) * 8;
    if (index < chunk.len) return data_byte(chunk.inst, chunk.start + index);
    if (index == chunk.len) return 8'h80;
    if (index >= total - 8) return 8'(bits >> (8 * (total - 1 - index)));
    return 8'h00;
  endfunction

  // files
  function automatic file_c new_file(input longint len, input int chunk_min, input int chunk_max,
                                     input int exact_end_pct);
    file_c  file = new();
    longint pos = 0;
    file.inst = next_inst++;
    file.len  = len;
    while (pos < len) begin
      longint rest = len - pos;
      int size = $urandom_range(chunk_max, chunk_min);
      if (size < rest) begin
        pos += size;
        file.ends.push_back(int'(pos));
        file.reasons.push_back($urandom_range(3) == 0 ? SD_REASON_MAX : SD_REASON_MATCH);
      end else begin
        pos = len;
        file.ends.push_back(int'(pos));
        if (rest >= MATCH_MIN && $urandom_range(99) < exact_end_pct) begin
          file.reasons.push_back(SD_REASON_MATCH);
        end else begin
          file.reasons.push_back(SD_REASON_END);
        end
      end
    end
    file.zero_final = (len % 8 == 0) && (len == 0 || $urandom_range(1) == 1);
    file.nbeats = int'(len / 8) + ((len % 8 != 0 || file.zero_final) ? 1 : 0);
    return file;
  endfunction

  function automatic file_c fixed_file(input int sizes[$], input bit exact_end);
    file_c  file = new();
    longint pos = 0;
    file.inst = next_inst++;
    foreach (sizes[i]) begin
      pos += sizes[i];
      file.ends.push_back(int'(pos));
      if (i + 1 < sizes.size() || exact_end) file.reasons.push_back(SD_REASON_MATCH);
      else file.reasons.push_back(SD_REASON_END);
    end
    file.len = pos;
    file.zero_final = (pos % 8 == 0) && (pos == 0 || $urandom_range(1) == 1);
    file.nbeats = int'(pos / 8) + ((pos % 8 != 0 || file.zero_final) ? 1 : 0);
    return file;
  endfunction

  // one beat of a file as the loop reports it
  function automatic beat_c make_beat(input int stream, input file_c file, input int index);
    beat_c beat = new();
    longint first;
    int chunks = file.ends.size();
    beat.stream = stream;
    beat.file = file;
    beat.base = 8 * index;
    beat.final_beat = index == file.nbeats - 1;
    beat.nbytes = beat.final_beat ? int'(file.len - beat.base) : 8;
    for (int b = 0; b < 8; b++) begin
      beat.data[8*b+:8] = b < beat.nbytes ? data_byte(file.inst, beat.base + b) : 8'($urandom);
    end
    for (int i = 0; i < chunks; i++) begin
      first = (i == 0) ? 0 : file.ends[i-1];
      if (first >= beat.base && first < beat.base + beat.nbytes) begin
        beat.open = 1'b1;
        beat.open_pos = int'(first - beat.base);
        beat.open_index = i;
      end
      if (file.reasons[i] != SD_REASON_END && file.ends[i] > beat.base &&
          file.ends[i] <= beat.base + beat.nbytes) begin
        beat.cut = 1'b1;
        beat.cut_pos = int'(file.ends[i] - 1 - beat.base);
        beat.cut_reason = file.reasons[i];
        beat.cut_len = int'(file.ends[i] - first);
      end
    end
    if (beat.final_beat && chunks != 0 && file.reasons[chunks-1] == SD_REASON_END) begin
      beat.end_chunk = 1'b1;
      beat.end_len   = int'(file.len - ((chunks == 1) ? 0 : file.ends[chunks-2]));
    end
    return beat;
  endfunction

  function automatic bit eventful(input beat_c beat);
    return beat.open || beat.cut || beat.end_chunk || beat.final_beat;
  endfunction

  // expected nodes of a beat that reaches the unit
  task automatic record_beat(input beat_c beat);
    stream_c gen = streams[beat.stream];
    bytes_out += beat.nbytes;
    gen.last_out = beat.out_cycle;
    gen.last_eventful = eventful(beat);
    if (beat.cut) begin
      if (gen.open_chunk == null) fail("bench: cut without an open chunk");
      gen.close_offset = beat.base + beat.cut_pos + 1;
      gen.open_chunk   = null;
    end
    if (beat.open) begin
      chunk_c chunk = new();
      node_c  node = new();
      longint first = (beat.open_index == 0) ? 0 : beat.file.ends[beat.open_index-1];
      chunk.id = next_chunk_id++;
      chunk.stream = beat.stream;
      chunk.inst = beat.file.inst;
      chunk.start = first;
      chunk.len = int'(beat.file.ends[beat.open_index] - first);
      chunk.reason = beat.file.reasons[beat.open_index];
      chunk.nblocks = block_count(chunk.len);
      gen.chunks.push_back(chunk);
      gen.open_chunk = chunk;
      node.kind = NODE_CHUNK;
      node.offset = first;
      node.chunk = chunk;
      gen.expected.push_back(node);
      chunks_made++;
    end
    if (beat.end_chunk) begin
      if (gen.open_chunk == null) fail("bench: end without an open chunk");
      gen.open_chunk = null;
    end
    if (beat.final_beat) begin
      node_c node = new();
      node.kind   = NODE_END;
      node.offset = beat.file.len;
      gen.expected.push_back(node);
      gen.close_offset = 0;
      files_done++;
    end
  endtask

  // abort of one stream in cycle at, decided one cycle ahead
  task automatic abort_stream(input int s, input longint at, input int count);
    stream_c gen = streams[s];
    node_c node = new();
    beat_c kept[$];
    if (gen.open_chunk != null) begin
      gen.open_chunk.dropped = 1'b1;
      gen.open_chunk.drop_cycle = at;
      gen.open_chunk = null;
    end
    foreach (schedule[i]) begin
      if (schedule[i].stream == s && schedule[i].out_cycle == at && eventful(schedule[i]))
        aborts_beat_dropped++;
    end
    if (gen.last_out == at - 1 && gen.last_eventful) aborts_beat_kept++;
    node.kind   = NODE_ABORT;
    node.count  = count;
    node.offset = gen.close_offset;
    gen.expected.push_back(node);
    gen.close_offset = 0;
    foreach (schedule[i]) begin
      if (schedule[i].stream != s || schedule[i].out_cycle <= at) kept.push_back(schedule[i]);
    end
    schedule = kept;
    if (gen.state != GEN_DONE) begin
      if (gen.beat_index != 0) begin
        gen.file_index++;
        gen.beat_index = 0;
      end
      gen.state = GEN_HOLD;
      gen.resume_after = at + 2 + $urandom_range(40);
    end
    gen.aborts++;
    aborts_made++;
  endtask

  // the oldest chunk before this one in its stream that survives
  function automatic chunk_c previous_chunk(input chunk_c chunk);
    stream_c gen = streams[chunk.stream];
    chunk_c  found = null;
    foreach (gen.chunks[i]) begin
      if (gen.chunks[i] == chunk) break;
      if (!gen.chunks[i].dropped) found = gen.chunks[i];
    end
    return found;
  endfunction

  // outputs of this cycle
  task automatic observe();
    // Aborts of stream 0 whose last closed chunk is unread and ends in the
    // lower half of a ring word. A rewind to the end of its half word would
    // land mid-word there.
    if (u_dut.tok_mask_q[0] && u_dut.last_end_q[0][3:0] != 4'd0 &&
        u_dut.last_end_q[0][3:0] <= 4'd8) begin
      foreach (streams[0].chunks[i]) begin
        if (!streams[0].chunks[i].dropped &&
            streams[0].chunks[i].blocks_written < streams[0].chunks[i].nblocks) begin
          rewinds_straddling++;
          break;
        end
      end
    end

    // kills
    for (int q = 0; q < NQ; q++) begin
      if (dsp_slot_kill[q]) begin
        if (slot_owner[q] == null) fail($sformatf("kill of free slot %0d", q));
        if (!slot_owner[q].dropped)
          fail($sformatf("kill of slot %0d holding a surviving chunk", q));
        if (dsp_blk_valid && dsp_blk_slot == 4'(q)) fail("block written in its slot's kill cycle");
        slot_owner[q] = null;
        sha_holder[q] = null;
        sha_full[q] = 1'b0;
        sha_done_at[q] = 0;
        kills_seen++;
      end
    end

    // blocks
    if (dsp_blk_valid) begin
      chunk_c chunk;
      int q = int'(dsp_blk_slot);
      int index;
      if (!tag_map.exists(int'(dsp_blk_tag)))
        fail($sformatf("block for unknown tag %0d", dsp_blk_tag));
      chunk = tag_map[int'(dsp_blk_tag)];
      if (chunk == null || slot_owner[q] != chunk)
        fail($sformatf("block of tag %0d in slot %0d not granted to it", dsp_blk_tag, q));
      if (!sha_buf_empty[q]) fail($sformatf("block into full buffer of slot %0d", q));
      if (dsp_blk_first) begin
        if (sha_holder[q] != null) fail($sformatf("first block into busy slot %0d", q));
        if (chunk.blocks_written != 0) fail("first block flag on a later block");
        sha_holder[q] = chunk;
        chunk.slot = q;
      end else if (sha_holder[q] != chunk) begin
        fail($sformatf("block of tag %0d in slot %0d that hashes another chunk", dsp_blk_tag, q));
      end
      index = chunk.blocks_written;
      if (index >= chunk.nblocks)
        fail($sformatf("block %0d of a %0d-block chunk", index, chunk.nblocks));
      if (dsp_blk_last != (index == chunk.nblocks - 1))
        fail($sformatf("last flag wrong on block %0d", index));
      for (int k = 0; k < BLOCK_BYTES; k++) begin
        logic [7:0] want = padded_byte(chunk, index * BLOCK_BYTES + k);
        if (dsp_blk_data[8*k+:8] !== want) begin
          fail($sformatf(
               "chunk %0d (stream %0d offset %0d length %0d) block %0d byte %0d is %02x, want %02x",
               chunk.id,
               chunk.stream,
               chunk.start,
               chunk.len,
               index,
               k,
               dsp_blk_data[8*k+:8],
               want
               ));
        end
      end
      // tail blocks held behind the previous chunk's final block
      begin
        chunk_c earlier = previous_chunk(chunk);
        bit behind = earlier != null && !(earlier.final_started && earlier.final_start_cycle < cycle);
        if (index < (chunk.len - 1) / BLOCK_BYTES) begin
          if (behind) chunk.early_blocks++;
        end else if (behind) begin
          fail($sformatf(
               "block %0d of chunk %0d (length %0d) before chunk %0d started its final block",
               index,
               chunk.id,
               chunk.len,
               earlier.id
               ));
        end else begin
          tails_checked++;
          if (chunk.early_blocks != 0) tails_overlapped++;
        end
      end
      if (dsp_blk_last) finals_checked++;
      chunk.blocks_written++;
      sha_full[q] = 1'b1;
      sha_full_last[q] = dsp_blk_last;
      sha_full_since[q] = cycle;
      sha_wait[q] = $urandom_range(sha_start_delay);
      blocks_checked++;
      if (throughput_window != 0 && cycle >= throughput_start &&
          cycle < throughput_start + throughput_window) begin
        measured_blocks++;
      end
      last_progress = cycle;
    end

    // closes and appends, in the order a beat makes them
    if (dsp_close0_valid) check_close(dsp_close0_tag, dsp_close0_len, dsp_close0_reason);
    if (dsp_app0_valid)
      check_append(dsp_app0_tag, dsp_app0_stream, dsp_app0_kind, dsp_app0_offset, dsp_app0_count);
    if (dsp_close1_valid) check_close(dsp_close1_tag, dsp_close1_len, dsp_close1_reason);
    if (dsp_app1_valid)
      check_append(dsp_app1_tag, dsp_app1_stream, dsp_app1_kind, dsp_app1_offset, dsp_app1_count);

    if (dsp_drop_valid) begin
      chunk_c chunk;
      if (!tag_map.exists(int'(dsp_drop_tag)))
        fail($sformatf("drop of unknown tag %0d", dsp_drop_tag));
      chunk = tag_map[int'(dsp_drop_tag)];
      if (chunk == null) fail($sformatf("drop of marker tag %0d", dsp_drop_tag));
      if (!chunk.dropped || chunk.drop_seen)
        fail($sformatf("unexpected drop of chunk %0d", chunk.id));
      chunk.drop_seen = 1'b1;
      drops_seen++;
      last_progress = cycle;
    end

    // grants in arrival order, skipping dropped chunks
    if (u_dut.u_dispatch.grant_go) begin
      int tag = int'(u_dut.u_dispatch.grant_tag);
      chunk_c chunk;
      if (!tag_map.exists(tag)) fail($sformatf("grant of unknown tag %0d", tag));
      chunk = tag_map[tag];
      if (chunk == null) fail($sformatf("grant of marker tag %0d", tag));
      if (chunk.dropped && cycle > chunk.drop_cycle)
        fail($sformatf("grant of chunk %0d after its abort", chunk.id));
      if (slot_owner[int'(u_dut.u_dispatch.grant_slot)] != null) fail("grant of an owned slot");
      slot_owner[int'(u_dut.u_dispatch.grant_slot)] = chunk;
      while (grant_order.size() != 0 && grant_order[0] != chunk && grant_order[0].dropped) begin
        void'(grant_order.pop_front());
      end
      if (grant_order.size() == 0 || grant_order[0] != chunk) begin
        fail($sformatf("grant of chunk %0d out of arrival order", chunk.id));
      end
      void'(grant_order.pop_front());
      chunk.granted = 1'b1;
      grants_checked++;
    end

    if (u_dut.dsp_rd_valid && !u_dut.stg_rd_ready) collisions++;
    if (next_beat == null) begin
      foreach (streams[s]) begin
        if (streams[s].state == GEN_RUN && !stg_room[s]) room_stalls++;
      end
      if (!dsp_tag_room) tag_stalls++;
    end
  endtask

  task automatic check_close(input logic [5:0] tag, input logic [16:0] len,
                             input logic [1:0] reason);
    chunk_c chunk;
    if (!tag_map.exists(int'(tag))) fail($sformatf("close of unknown tag %0d", tag));
    chunk = tag_map[int'(tag)];
    if (chunk == null) fail($sformatf("close of marker tag %0d", tag));
    if (chunk.dropped || chunk.closed_seen)
      fail($sformatf("unexpected close of chunk %0d", chunk.id));
    if (int'(len) != chunk.len || int'(reason) != chunk.reason) begin
      fail($sformatf(
           "close of chunk %0d with length %0d reason %0d, want %0d reason %0d",
           chunk.id,
           len,
           reason,
           chunk.len,
           chunk.reason
           ));
    end
    chunk.closed_seen = 1'b1;
  endtask

  task automatic check_append(input logic [5:0] tag, input logic [3:0] stream,
                              input logic [1:0] kind, input logic [47:0] offset,
                              input logic [7:0] count);
    stream_c gen = streams[int'(stream)];
    node_c   node;
    if (tag_map.exists(int'(tag))) fail($sformatf("tag %0d appended while in use", tag));
    if (gen.expected.size() == 0) fail($sformatf("unexpected node on stream %0d", stream));
    node = gen.expected.pop_front();
    case (node.kind)
      NODE_CHUNK:
      if (kind != SD_KIND_CHUNK)
        fail($sformatf("stream %0d: node kind %0d, want CHUNK", stream, kind));
      NODE_END:
      if (kind != SD_KIND_END) fail($sformatf("stream %0d: node kind %0d, want END", stream, kind));
      default:
      if (kind != SD_KIND_ABORT)
        fail($sformatf("stream %0d: node kind %0d, want ABORT", stream, kind));
    endcase
    if (longint'(offset) != node.offset || int'(count) != node.count) begin
      fail($sformatf(
           "stream %0d: node offset %0d count %0d, want %0d and %0d",
           stream,
           offset,
           count,
           node.offset,
           node.count
           ));
    end
    if (node.kind == NODE_ABORT) begin
      foreach (gen.chunks[i]) begin
        if (gen.chunks[i].dropped && !gen.chunks[i].drop_seen && gen.chunks[i].tag >= 0) begin
          fail($sformatf(
               "ABORT marker of stream %0d before the drop of chunk %0d", stream, gen.chunks[i].id
               ));
        end
      end
    end
    node.tag = int'(tag);
    node.ready_at = -1;
    if (node.kind == NODE_CHUNK) begin
      node.chunk.tag = int'(tag);
      node.chunk.append_cycle = cycle;
      tag_map[int'(tag)] = node.chunk;
      grant_order.push_back(node.chunk);
    end else begin
      tag_map[int'(tag)] = null;
    end
    records[int'(stream)].push_back(node);
    last_progress = cycle;
  endtask

  // digest taken, the slot is free in the next cycle
  task automatic finish_slot(input int q);
    next_slot_done[q] = 1'b1;
    sha_holder[q].digested = 1'b1;
    sha_holder[q] = null;
    slot_owner[q] = null;
    sha_done_at[q] = 0;
  endtask

  // SHA bank: start a full buffer once the slot's rounds allow, then report
  // the digest taken some cycles after the last block
  task automatic plan_sha();
    next_blk_start = '0;
    next_slot_done = '0;
    for (int q = 0; q < NQ; q++) begin
      if (sha_holder[q] != null && sha_done_at[q] != 0 && sha_done_at[q] <= cycle + 1)
        finish_slot(q);
      if (sha_enabled && sha_full[q] && cycle + 1 >= sha_busy_until[q] &&
          cycle + 1 >= sha_full_since[q] + 2 + sha_wait[q]) begin
        chunk_c chunk = sha_holder[q];
        next_blk_start[q] = 1'b1;
        sha_full[q] = 1'b0;
        sha_busy_until[q] = cycle + 1 + sha_round + $urandom_range(sha_round_jitter);
        if (cycle + 1 >= rate_from && cycle + 1 < rate_to) begin
          int left = chunk.len - BLOCK_BYTES * chunk.blocks_started;
          rate_bytes += left < 0 ? 0 : left > BLOCK_BYTES ? BLOCK_BYTES : left;
        end
        chunk.blocks_started++;
        if (sha_full_last[q]) begin
          chunk.final_started = 1'b1;
          chunk.final_start_cycle = cycle + 1;
          sha_done_at[q] = sha_busy_until[q] + 1 + $urandom_range(sha_digest_delay);
        end
      end
      next_buf_empty[q] = !sha_full[q];
    end
  endtask

  // record unit: frees each stream's head node once its record could leave
  task automatic plan_records();
    int ready[$];
    next_free_valid = 1'b0;
    for (int s = 0; s < NS; s++) begin
      if (records[s].size() != 0) begin
        node_c head = records[s][0];
        bit done = head.kind != NODE_CHUNK || head.chunk.digested || head.chunk.drop_seen;
        if (done && head.ready_at < 0) head.ready_at = cycle + 1 + $urandom_range(free_delay);
        if (done && head.ready_at <= cycle + 1) ready.push_back(s);
      end
    end
    if (ready.size() != 0) begin
      int s = ready[$urandom_range(ready.size()-1)];
      node_c head = records[s].pop_front();
      if (head.kind == NODE_CHUNK) begin
        if (!head.chunk.dropped && !head.chunk.closed_seen)
          fail($sformatf("chunk %0d digested unclosed", head.chunk.id));
        head.chunk.freed = 1'b1;
      end
      tag_map.delete(head.tag);
      next_free_valid = 1'b1;
      next_free_tag   = 6'(head.tag);
    end
  endtask

  // issue: one pick a cycle among streams with a beat, room and no hold
  task automatic plan_issue();
    int eligible[$];
    next_rsv_valid = 1'b0;
    for (int s = 0; s < NS; s++) begin
      stream_c gen = streams[s];
      if (gen.state == GEN_HOLD && cycle >= gen.resume_after && !dsp_hold[s]) begin
        gen.state = (gen.file_index < gen.files.size()) ? GEN_RUN : GEN_DONE;
      end
      if (gen.state == GEN_RUN && gen.file_index >= gen.files.size()) gen.state = GEN_DONE;
      if (gen.state == GEN_RUN && cycle >= gen.last_pick + ISSUE_GAP && stg_room[s] && dsp_tag_room &&
          !dsp_hold[s] && !(reg_abort_valid && reg_abort_mask[s])) begin
        eligible.push_back(s);
      end
    end
    if (eligible.size() == 0 || $urandom_range(99) < issue_skip_pct) return;
    begin
      int s = eligible[$urandom_range(eligible.size()-1)];
      stream_c gen = streams[s];
      file_c file = gen.files[gen.file_index];
      beat_c beat = make_beat(s, file, gen.beat_index);
      beat.out_cycle = cycle + LOOP_LATENCY;
      schedule.push_back(beat);
      gen.last_pick = cycle;
      gen.beat_index++;
      if (gen.beat_index == file.nbeats) begin
        gen.file_index++;
        gen.beat_index = 0;
      end
      next_rsv_valid  = 1'b1;
      next_rsv_stream = 4'(s);
      next_rsv_final  = beat.final_beat;
      next_rsv_empty  = beat.final_beat && beat.nbytes == 0;
    end
  endtask

  // the chunk waits at the head of the grant queue for a slot
  function automatic bit at_grant_head(input chunk_c chunk);
    return u_dut.u_dispatch.grant_any && int'(u_dut.u_dispatch.grant_tag) == chunk.tag &&
        !u_dut.u_dispatch.grant_go;
  endfunction

  // aborts: random, or directed at a chosen state of stream 0
  function automatic bit directed_abort();
    stream_c gen = streams[0];
    chunk_c  open = gen.open_chunk;
    if (gen.state != GEN_RUN || aborts_made >= abort_target) return 1'b0;
    case (test_name)
      "staging_abort_slot":
      return open != null && open.blocks_written >= 2 && $urandom_range(7) == 0;
      "staging_abort_fifo":
      return open != null && open.tag >= 0 && !open.granted &&
          cycle > open.append_cycle + 40 && (at_grant_head(
          open
      ) || $urandom_range(
          1999
      ) == 0);
      "staging_abort_rewind": begin
        chunk_c closed = null;
        foreach (gen.chunks[i]) begin
          if (!gen.chunks[i].dropped && gen.chunks[i] != open &&
              gen.chunks[i].blocks_written < gen.chunks[i].nblocks) begin
            closed = gen.chunks[i];
          end
        end
        return open != null && closed != null && open.start % 8 != 0 && $urandom_range(15) == 0;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit streams_finished();
    foreach (streams[s]) if (streams[s].state != GEN_DONE) return 1'b0;
    return 1'b1;
  endfunction

  task automatic plan_abort();
    next_abort_valid = 1'b0;
    next_abort_mask  = '0;
    if (directed_abort()) begin
      next_abort_mask[0] = 1'b1;
      // A slot freed now is granted in the abort's token cycle, the last
      // chance for the grant queue to hand out the dropped chunk.
      if (at_grant_head(streams[0].open_chunk)) begin
        for (int q = 0; q < NQ; q++) begin
          if (next_abort_mask[0] && sha_holder[q] != null && sha_done_at[q] != 0 && !sha_full[q]) begin
            finish_slot(q);
            break;
          end
        end
      end
      if (test_name == "staging_abort_reuse" || $urandom_range(3) == 0) begin
        double_abort_at = cycle + 2 + $urandom_range(4);
        double_abort_stream = 0;
      end
    end
    if (abort_permyriad != 0 && !streams_finished() && $urandom_range(9999) < abort_permyriad) begin
      int s = $urandom_range(NS - 1);
      next_abort_mask[s] = 1'b1;
      if ($urandom_range(3) == 0) next_abort_mask[$urandom_range(NS-1)] = 1'b1;
      if (test_name == "staging_abort_reuse" && $urandom_range(2) == 0) begin
        double_abort_at = cycle + 2 + $urandom_range(6);
        double_abort_stream = s;
      end
    end
    // Aim some aborts at a stream whose beat with a node or a close sits at the
    // loop output in the abort cycle (discarded) or one cycle earlier (kept).
    if (test_name == "staging_abort_reuse" && !streams_finished() && $urandom_range(3) == 0) begin
      foreach (streams[s]) begin
        if (streams[s].last_out == cycle && streams[s].last_eventful) next_abort_mask[s] = 1'b1;
      end
      foreach (schedule[i]) begin
        if (schedule[i].out_cycle == cycle + 1 && eventful(schedule[i]))
          next_abort_mask[schedule[i].stream] = 1'b1;
      end
    end
    if (double_abort_at == cycle + 1) begin
      next_abort_mask[double_abort_stream] = 1'b1;
      double_abort_at = 0;
    end
    if (next_abort_mask != '0) begin
      next_abort_valid = 1'b1;
      for (int s = 0; s < NS; s++) begin
        if (next_abort_mask[s]) abort_stream(s, cycle + 1, int'(next_pending[5*s+:5]));
      end
    end
  endtask

  // loop output of the next cycle; a beat of a stream aborted in that cycle is
  // still presented, and the unit must discard it
  task automatic plan_loop();
    beat_c rest[$];
    next_beat = null;
    foreach (schedule[i]) begin
      if (schedule[i].out_cycle == cycle + 1) next_beat = schedule[i];
      else rest.push_back(schedule[i]);
    end
    schedule = rest;
    if (next_beat != null && !(next_abort_valid && next_abort_mask[next_beat.stream])) begin
      record_beat(next_beat);
    end
  endtask

  task automatic apply();
    sha_buf_empty = rst_n ? next_buf_empty : '0;
    sha_blk_start = next_blk_start;
    sha_slot_done = next_slot_done;
    rec_free_valid = next_free_valid;
    rec_free_tag = next_free_tag;
    iss_rsv_valid = next_rsv_valid;
    iss_rsv_stream = next_rsv_stream;
    iss_rsv_final = next_rsv_final;
    iss_rsv_empty = next_rsv_empty;
    reg_abort_valid = next_abort_valid;
    reg_abort_mask = next_abort_mask;
    ing_inst_pending = next_pending;
    lp_out_valid = next_beat != null;
    if (next_beat != null) begin
      lp_out_stream = 4'(next_beat.stream);
      lp_out_data = next_beat.data;
      lp_out_nbytes = 4'(next_beat.nbytes);
      lp_out_final = next_beat.final_beat;
      lp_out_base = 48'(next_beat.base);
      lp_out_open = next_beat.open;
      lp_out_open_pos = 3'(next_beat.open_pos);
      lp_out_cut = next_beat.cut;
      lp_out_cut_pos = 3'(next_beat.cut_pos);
      lp_out_cut_reason = 2'(next_beat.cut_reason);
      lp_out_cut_len = 17'(next_beat.cut_len);
      lp_out_end = next_beat.end_chunk;
      lp_out_end_len = 17'(next_beat.end_len);
    end else begin
      lp_out_stream = 4'($urandom);
      lp_out_data = {$urandom, $urandom};
      lp_out_nbytes = 4'($urandom);
      lp_out_final = 1'($urandom);
      lp_out_open = 1'($urandom);
      lp_out_cut = 1'($urandom);
      lp_out_end = 1'($urandom);
    end
  endtask

  // one cycle of every model, from the falling edge
  bit running;
  int drain;
  bit finished;
  always @(negedge clk) begin
    if (running && reset_left != 0) begin
      // every valid output quiet while reset is asserted
      cycle++;
      if (dsp_blk_valid || dsp_app0_valid || dsp_app1_valid || dsp_close0_valid || dsp_close1_valid ||
          dsp_drop_valid || dsp_slot_kill != '0 || stg_room != '0 || dsp_tag_room || dsp_hold != '0) begin
        fail("output active in reset");
      end
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end else if (running && reset_at != 0 && cycle + 1 == reset_at) begin
      cycle++;
      rst_n = 1'b0;
      reset_left = 4;
      clear_bench();
      apply();
    end else if (running) begin
      cycle++;
      apply();
      observe();
      plan_sha();
      plan_records();
      plan_issue();
      for (int s = 0; s < NS; s++) begin
        if ($urandom_range(199) == 0) next_pending[5*s+:5] = 5'($urandom_range(3));
      end
      plan_abort();
      plan_loop();
      if (throughput_start != 0 && cycle == throughput_start) sha_enabled = 1'b1;
      if (cycle > max_cycles) fail("cycle limit reached");
      if (cycle > last_progress + STALL_LIMIT) fail("no progress");

      // run until the bench has nothing left, then let the unit settle
      if (drain < 20 || bench_done()) drain--;
      if (drain == 0) begin
        running  = 1'b0;
        finished = 1'b1;
      end
    end
  end

  // a reset drops everything in flight; streams restart with their next file
  task automatic clear_bench();
    schedule.delete();
    tag_map.delete();
    grant_order.delete();
    for (int s = 0; s < NS; s++) begin
      stream_c gen = streams[s];
      records[s].delete();
      gen.expected.delete();
      gen.chunks.delete();
      gen.open_chunk   = null;
      gen.close_offset = 0;
      if (gen.beat_index != 0) begin
        gen.file_index++;
        gen.beat_index = 0;
      end
      if (gen.state == GEN_HOLD) gen.state = GEN_RUN;
      gen.last_pick = cycle;
    end
    for (int q = 0; q < NQ; q++) begin
      slot_owner[q] = null;
      sha_holder[q] = null;
      sha_full[q] = 1'b0;
      sha_busy_until[q] = 0;
      sha_done_at[q] = 0;
    end
    next_buf_empty = '1;
    next_blk_start = '0;
    next_slot_done = '0;
    next_free_valid = 1'b0;
    next_rsv_valid = 1'b0;
    next_abort_valid = 1'b0;
    next_abort_mask = '0;
    next_beat = null;
    double_abort_at = 0;
    resets_made++;
  endtask

  function automatic bit bench_done();
    if (schedule.size() != 0 || next_beat != null) return 1'b0;
    for (int s = 0; s < NS; s++) begin
      if (streams[s].state != GEN_DONE || streams[s].expected.size() != 0 || records[s].size() != 0)
        return 1'b0;
    end
    for (int q = 0; q < NQ; q++) if (slot_owner[q] != null) return 1'b0;
    return double_abort_at == 0;
  endfunction

  // test setups
  task automatic add_files(input int s, input int count, input int len_min, input int len_max,
                           input int chunk_min, input int chunk_max);
    for (int i = 0; i < count; i++) begin
      streams[s].files.push_back(new_file($urandom_range(len_max, len_min), chunk_min, chunk_max, 20
                                 ));
    end
  endtask

  task automatic setup();
    sha_round = 130;
    sha_round_jitter = 0;
    sha_start_delay = 3;
    sha_digest_delay = 6;
    sha_enabled = 1'b1;
    free_delay = 20;
    issue_skip_pct = 0;
    abort_permyriad = 0;
    abort_target = 0;
    throughput_start = 0;
    throughput_window = 0;
    reset_at = 0;
    rate_from = 0;
    rate_to = 0;
    case (test_name)
      // one stream, chunks longer than the ring, so cuts meet a full ring
      "staging_ring_full": begin
        for (int f = 0; f < 3; f++) begin
          streams[0].files.push_back(new_file($urandom_range(14000, 9000), MATCH_MIN, 7000, 20));
        end
        streams[0].files.push_back(fixed_file('{5000, 2048, 9000, 2100}, 1'b0));
      end
      // sixteen rings kept full, chunk starts at every byte offset of a word
      "staging_offsets": begin
        sha_round = 300;
        for (int s = 0; s < NS; s++) begin
          int sizes[$];
          for (int i = 0; i < 12; i++)
          sizes.push_back(MATCH_MIN + 16 * $urandom_range(12) + (s + 3 * i) % 16);
          streams[s].files.push_back(fixed_file(sizes, 1'b0));
        end
      end
      // many tiny files per stream while every slot is busy
      "staging_tiny_files": begin
        sha_round = 300;
        for (int s = 0; s < NS; s++) add_files(s, 40, 0, 300, MATCH_MIN, MATCH_MIN);
      end
      // 600 small files on one stream, every final-beat length 0 to 8
      "staging_small_files": begin
        sha_round = 20;
        for (int i = 0; i < 600; i++) begin
          int tail = i % 9;
          int beats = $urandom_range(12);
          file_c file = new_file(8 * beats + (tail == 0 ? 0 : tail), MATCH_MIN, MATCH_MIN, 0);
          if (tail == 0) begin
            file.zero_final = 1'b1;
            file.nbeats = beats + 1;
          end else if (tail == 8) begin
            file.zero_final = 1'b0;
            file.nbeats = beats + 1;
          end
          streams[0].files.push_back(file);
        end
      end
      // abort while the open chunk hashes in a slot
      "staging_abort_slot": begin
        abort_target = 6;
        for (int f = 0; f < 10; f++)
        streams[0].files.push_back(new_file(20000, MATCH_MIN, 6000, 0));
        for (int s = 1; s < 4; s++) add_files(s, 2, 2000, 9000, MATCH_MIN, 5000);
      end
      // abort while the open chunk waits in the grant queue behind busy slots
      "staging_abort_fifo": begin
        abort_target = 8;
        sha_round = 200;
        for (int f = 0; f < 16; f++) streams[0].files.push_back(new_file(6000, MATCH_MIN, 4000, 0));
        for (int s = 1; s < NS; s++) add_files(s, 16, 100, 900, MATCH_MIN, MATCH_MIN);
      end
      // abort with a closed chunk unread while the open chunk straddles a word
      "staging_abort_rewind": begin
        abort_target = 8;
        sha_round = 200;
        for (int f = 0; f < 12; f++) begin
          streams[0].files.push_back(fixed_file('{MATCH_MIN + 1 + $urandom_range(14), 3000}, 1'b0));
        end
        for (int s = 1; s < NS; s++) add_files(s, 3, 500, 4000, MATCH_MIN, 3000);
      end
      // aborts at any time, twice in a row, and reuse of the stream
      "staging_abort_reuse": begin
        abort_permyriad = 40;
        sha_round = 60;
        for (int s = 0; s < 4; s++) add_files(s, 25, 0, 5000, MATCH_MIN, 3000);
      end
      // a short END chunk after a long one, the tail lengths giving every
      // kind of last block, padding-only ones included
      "staging_tail_hold": begin
        int tails[$] = '{1, 55, 56, 63, 64, 64, 120, 128, 520, 1984, 2040, 2047};
        tails.shuffle();
        foreach (tails[i]) begin
          file_c file = fixed_file('{8 * $urandom_range(1500, 1024), tails[i]}, 1'b0);
          // A tail of whole blocks closes on an empty final beat, a beat
          // after its last block is staged.
          if (tails[i] % BLOCK_BYTES == 0) begin
            file.zero_final = 1'b1;
            file.nbeats = int'(file.len / 8) + 1;
          end
          streams[0].files.push_back(file);
        end
        for (int s = 1; s < 4; s++) add_files(s, 3, 2000, 9000, MATCH_MIN, 5000);
      end
      // builder rate with every ring full and instant hashing
      "staging_throughput": begin
        sha_enabled = 1'b0;
        sha_round = 2;
        sha_start_delay = 0;
        sha_digest_delay = 1;
        throughput_start = 12000;
        throughput_window = 3000;
        for (int s = 0; s < NS; s++) add_files(s, 1, 16000, 16000, 4000, 8000);
      end
      // reset in traffic, then a second run on the same streams
      "staging_reset": begin
        abort_permyriad = 10;
        sha_round = 50;
        reset_at = 5000 + $urandom_range(3000);
        for (int s = 0; s < NS; s++) begin
          add_files(s, 2, 0, 600, MATCH_MIN, MATCH_MIN);
          add_files(s, 2, 2000, 9000, MATCH_MIN, 5000);
        end
      end
      // sixteen streams, 8 KiB chunks, every block started on its budget
      "staging_rate": begin
        sha_start_delay = 0;
        sha_digest_delay = 1;
        rate_from = 20000;
        rate_to = 80000;
        for (int s = 0; s < NS; s++) add_files(s, 1, 60000, 60000, 4096, 12288);
      end
      // everything at once
      default: begin
        abort_permyriad = 4;
        sha_round = 40;
        sha_round_jitter = 90;
        issue_skip_pct = 10;
        free_delay = 60;
        for (int s = 0; s < NS; s++) begin
          add_files(s, 2, 0, 600, MATCH_MIN, MATCH_MIN);
          add_files(s, 2, 2000, 14000, MATCH_MIN, 6000);
        end
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "staging_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    $display("%s: seed %0d", test_name, seed);

    for (int s = 0; s < NS; s++) begin
      streams[s] = new();
      streams[s].id = s;
      streams[s].state = GEN_RUN;
      streams[s].last_pick = -ISSUE_GAP;
    end
    for (int q = 0; q < NQ; q++) begin
      slot_owner[q] = null;
      sha_holder[q] = null;
      sha_full[q] = 1'b0;
      sha_busy_until[q] = 0;
      sha_done_at[q] = 0;
    end
    setup();

    next_buf_empty = '1;
    next_blk_start = '0;
    next_slot_done = '0;
    next_free_valid = 1'b0;
    next_free_tag = '0;
    next_rsv_valid = 1'b0;
    next_rsv_stream = '0;
    next_rsv_final = 1'b0;
    next_rsv_empty = 1'b0;
    next_abort_valid = 1'b0;
    next_abort_mask = '0;
    next_pending = '0;
    next_beat = null;
    lp_out_base = '0;
    lp_out_open_pos = '0;
    lp_out_cut_pos = '0;
    lp_out_cut_reason = '0;
    lp_out_cut_len = '0;
    lp_out_end_len = '0;
    cycle = 0;
    running = 1'b0;
    rst_n = 1'b0;
    apply();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    last_progress = 0;

    drain = 20;
    finished = 1'b0;
    running = 1'b1;
    wait (finished);
    if (!stg_idle || !dsp_idle) fail("unit not idle at the end");
    if (blocks_checked == 0) fail("no block checked");

    if (throughput_window != 0) begin
      measured_rate = real'(measured_blocks) / real'(throughput_window);
      $display("builder throughput %.3f blocks per cycle over %0d cycles (%0d blocks)",
               measured_rate, throughput_window, measured_blocks);
      if (measured_rate < 1.0 / 8.0) fail("builder below one block per 8 cycles");
    end
    if (test_name == "staging_abort_reuse" && (aborts_beat_dropped == 0 || aborts_beat_kept == 0)) begin
      fail($sformatf(
           "abort corners not reached: %0d with a node beat at the loop output, %0d one cycle after one",
           aborts_beat_dropped,
           aborts_beat_kept
           ));
    end
    if (reset_at != 0 && resets_made == 0) fail("reset not reached");
    if (test_name == "staging_tail_hold" && tails_overlapped < 4)
      fail($sformatf("only %0d short chunks hashed beside their predecessor", tails_overlapped));
    if (rate_to != 0) begin
      real rate;
      rate = real'(rate_bytes) / real'(rate_to - rate_from);
      $display("hashed %.3f message bytes per cycle from cycle %0d to %0d", rate, rate_from, rate_to);
      if (rate < 7.5) fail("sixteen streams below 7.5 bytes per cycle");
    end
    if (test_name == "staging_abort_rewind") begin
      $display("%0d aborts rewound into a ring word holding the tail of a live chunk",
               rewinds_straddling);
      if (rewinds_straddling == 0) fail("no abort rewound into a word holding a live chunk's tail");
    end
    if (abort_target != 0 && aborts_made < abort_target)
      fail($sformatf("only %0d of %0d aborts made", aborts_made, abort_target));
    $display(
        "%0d cycles, %0d files, %0d chunks, %0d blocks, %0d finals, %0d grants, %0d aborts, %0d drops, %0d kills",
        cycle, files_done, chunks_made, blocks_checked, finals_checked, grants_checked,
        aborts_made, drops_seen, kills_seen);
    $display("aborts with a node beat at the loop output %0d, one cycle after one %0d, resets %0d",
             aborts_beat_dropped, aborts_beat_kept, resets_made);
    $display("%0d tail blocks checked, %0d chunks hashed beside their predecessor", tails_checked,
             tails_overlapped);
    $display(
        "%0d bytes staged, %.3f bytes per cycle, %0d room stalls, %0d tag stalls, %0d read collisions",
        bytes_out, real'(bytes_out) / real'(cycle), room_stalls, tag_stalls, collisions);
    $display("SD_TEST_RESULT: PASS %s", test_name);
    $finish;
  end

endmodule
