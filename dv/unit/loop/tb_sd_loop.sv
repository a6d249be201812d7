// Boundary loop against the reference chunker, one build per hash
module tb_sd_loop;

  `include "sd_params.vh"
  `include "sd_model_dpi.svh"

  localparam int STREAMS = SD_NUM_STREAMS;
  localparam int STAGES = SD_LOOP_STAGES;
  localparam longint unsigned WATCHDOG = 5_000_000;
  localparam longint unsigned ALL_ONES = 64'hFFFF_FFFF_FFFF_FFFF;
`ifdef SD_BUILD_GEAR
  localparam bit GEAR = 1'b1;
  localparam string NAME = "unit-loop-gear";
`else
  localparam bit GEAR = 1'b0;
  localparam string NAME = "unit-loop-rabin";
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT ports
  logic        iss_la_valid;
  logic [63:0] iss_la_data;
  logic        iss_valid;
  logic [ 3:0] iss_stream;
  logic [63:0] iss_data;
  logic [ 3:0] iss_nbytes;
  logic        iss_final;
  logic [63:0] iss_hash;
  logic [16:0] iss_count;
  logic [47:0] iss_offset;
  logic [63:0] iss_outgoing;
  logic [16:0] reg_min_size;
  logic [16:0] reg_avg_size;
  logic [16:0] reg_max_size;
  logic [63:0] reg_mask_strict;
  logic [63:0] reg_mask_loose;
  logic        reg_gear_we;
  logic [ 7:0] reg_gear_addr;
  logic [63:0] reg_gear_wdata;
  logic        reg_abort_valid;
  logic [15:0] reg_abort_mask;
  logic        lp_out_valid;
  logic [ 3:0] lp_out_stream;
  logic [63:0] lp_out_data;
  logic [ 3:0] lp_out_nbytes;
  logic        lp_out_final;
  logic [47:0] lp_out_base;
  logic [63:0] lp_out_hash;
  logic [16:0] lp_out_count;
  logic [47:0] lp_out_offset;
  logic        lp_out_open;
  logic [ 2:0] lp_out_open_pos;
  logic        lp_out_cut;
  logic [ 2:0] lp_out_cut_pos;
  logic [ 1:0] lp_out_cut_reason;
  logic [16:0] lp_out_cut_len;
  logic        lp_out_end;
  logic [16:0] lp_out_end_len;
  logic        lp_idle;
  logic [15:0] lp_busy;

  sd_loop u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_la_valid     (iss_la_valid),
      .iss_la_data      (iss_la_data),
      .iss_valid        (iss_valid),
      .iss_stream       (iss_stream),
      .iss_data         (iss_data),
      .iss_nbytes       (iss_nbytes),
      .iss_final        (iss_final),
      .iss_hash         (iss_hash),
      .iss_count        (iss_count),
      .iss_offset       (iss_offset),
      .iss_outgoing     (iss_outgoing),
      .reg_min_size     (reg_min_size),
      .reg_avg_size     (reg_avg_size),
      .reg_max_size     (reg_max_size),
      .reg_mask_strict  (reg_mask_strict),
      .reg_mask_loose   (reg_mask_loose),
      .reg_gear_we      (reg_gear_we),
      .reg_gear_addr    (reg_gear_addr),
      .reg_gear_wdata   (reg_gear_wdata),
      .reg_abort_valid  (reg_abort_valid),
      .reg_abort_mask   (reg_abort_mask),
      .lp_out_valid     (lp_out_valid),
      .lp_out_stream    (lp_out_stream),
      .lp_out_data      (lp_out_data),
      .lp_out_nbytes    (lp_out_nbytes),
      .lp_out_final     (lp_out_final),
      .lp_out_base      (lp_out_base),
      .lp_out_hash      (lp_out_hash),
      .lp_out_count     (lp_out_count),
      .lp_out_offset    (lp_out_offset),
      .lp_out_open      (lp_out_open),
      .lp_out_open_pos  (lp_out_open_pos),
      .lp_out_cut       (lp_out_cut),
      .lp_out_cut_pos   (lp_out_cut_pos),
      .lp_out_cut_reason(lp_out_cut_reason),
      .lp_out_cut_len   (lp_out_cut_len),
      .lp_out_end       (lp_out_end),
      .lp_out_end_len   (lp_out_end_len),
      .lp_idle          (lp_idle),
      .lp_busy          (lp_busy)
  );

  // A beat as the front end issues it
  typedef struct {
    bit              valid;
    int              stream;
    longint unsigned data;
    int              nbytes;
    bit              final_beat;
  } beat_t;

  // Data patterns of a stream instance
  typedef enum int {
    FILL_RANDOM,
    FILL_ZERO,
    FILL_SPARSE
  } fill_t;

  // Settings of one phase
  typedef struct {
    string           name;
    int              min_size;
    int              avg_size;
    int              max_size;
    longint unsigned mask_strict;
    longint unsigned mask_loose;
    int              streams;
    int              files;
    int              file_min;
    int              file_max;
    int              tiny_percent;
    int              idle_percent;
    int              abort_period;
    bit              burst;
    bit              reset_midway;
  } phase_t;

  phase_t          phase;
  longint unsigned cycle;

  // front end state per stream
  longint unsigned ctx_hash           [STREAMS];
  int              ctx_count          [STREAMS];
  longint unsigned ctx_offset         [STREAMS];
  longint unsigned history            [STREAMS] [8];
  int              beat_index         [STREAMS];
  int              file_left          [STREAMS];
  bit              file_open          [STREAMS];
  fill_t           file_fill          [STREAMS];
  int              files_left         [STREAMS];
  longint          last_issue         [STREAMS];
  bit              in_pipe            [STREAMS];
  beat_t           flight             [STREAMS];
  int              checked_beats      [STREAMS];

  // issue pipeline: beat on iss_* now, next cycle, and on iss_la_* now
  beat_t           pipe_now;
  beat_t           pipe_next;

  // coverage of the corners the bench is meant to reach
  int              cover_match_pos    [      8];
  int              cover_max_pos      [      8];
  int              cover_final_len    [      9];
  int              cover_match_at_max;
  int              cover_end;
  int              cover_end_empty;
  int              cover_bypass;
  int              cover_context;
  int              cover_abort_loop;
  int              cover_abort_out;
  int              cover_abort_issue;
  int              cover_direct;
  int              cover_cuts;
  longint unsigned cover_bytes;

  task automatic fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s %s", NAME, reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic longint unsigned byte_mask(input int nbytes);
    return nbytes >= 8 ? ALL_ONES : (64'd1 << (8 * nbytes)) - 64'd1;
  endfunction

  function automatic longint unsigned random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint unsigned fill_word(input fill_t fill);
    longint unsigned word;
    case (fill)
      FILL_ZERO: word = 64'd0;
      FILL_SPARSE: begin
        word = 64'd0;
        for (int i = 0; i < 8; i++) begin
          if ($urandom_range(15, 0) == 0) word[8*i+:8] = 8'($urandom());
        end
      end
      default:   word = random_word();
    endcase
    return word;
  endfunction

  // Configuration

  task automatic apply_config();
    // the last cycle of a phase may have left a beat or an abort on the ports
    idle_inputs();
    reg_min_size = 17'(phase.min_size);
    reg_avg_size = 17'(phase.avg_size);
    reg_max_size = 17'(phase.max_size);
    reg_mask_strict = phase.mask_strict;
    reg_mask_loose = phase.mask_loose;
    sd_model_config(phase.min_size, phase.avg_size, phase.max_size, phase.mask_strict,
                    phase.mask_loose);
    // the loop registers its size limits one cycle later
    repeat (2) @(negedge clk);
  endtask

  task automatic load_gear_table();
    for (int index = 0; index < 256; index++) begin
      longint unsigned value = random_word();
      reg_gear_we = 1'b1;
      reg_gear_addr = 8'(index);
      reg_gear_wdata = value;
      sd_model_gear_write(index, value);
      @(negedge clk);
    end
    reg_gear_we = 1'b0;
    @(negedge clk);
  endtask

  task automatic clear_stream(input int stream);
    ctx_hash[stream]   = 0;
    ctx_count[stream]  = 0;
    ctx_offset[stream] = 0;
    for (int i = 0; i < 8; i++) history[stream][i] = 0;
    beat_index[stream] = 0;
    file_left[stream] = 0;
    file_open[stream] = 1'b0;
    flight[stream].valid = 1'b0;
    in_pipe[stream] = 1'b0;
    last_issue[stream] = -100;
  endtask

  task automatic idle_inputs();
    iss_la_valid = 1'b0;
    iss_la_data = 0;
    iss_valid = 1'b0;
    iss_stream = 0;
    iss_data = 0;
    iss_nbytes = 0;
    iss_final = 1'b0;
    iss_hash = 0;
    iss_count = 0;
    iss_offset = 0;
    iss_outgoing = 0;
    reg_gear_we = 1'b0;
    reg_gear_addr = 0;
    reg_gear_wdata = 0;
    reg_abort_valid = 1'b0;
    reg_abort_mask = 0;
    pipe_now.valid = 1'b0;
    pipe_next.valid = 1'b0;
  endtask

  // Beat sources

  function automatic void start_file(input int stream);
    int length;
    if ($urandom_range(99, 0) < phase.tiny_percent) begin
      // tiny files and files just over a chunk, which end on or near a cut
      length = $urandom_range(1, 0) ? $urandom_range(24, 0) :
          phase.max_size - 8 + $urandom_range(16, 0);
    end else begin
      length = $urandom_range(phase.file_max, phase.file_min);
    end
    file_left[stream] = length;
    file_open[stream] = 1'b1;
    files_left[stream]--;
    case ($urandom_range(
        9, 0
    ))
      0: file_fill[stream] = FILL_ZERO;
      1: file_fill[stream] = FILL_SPARSE;
      default: file_fill[stream] = FILL_RANDOM;
    endcase
  endfunction

  function automatic bit can_pick(input int stream, input bit [15:0] blocked);
    if (stream >= phase.streams || blocked[stream] || in_pipe[stream]) return 1'b0;
    if (!file_open[stream] && files_left[stream] == 0) return 1'b0;
    // the beat reaches stage 0 two cycles from now, at least 8 after the last
    return longint'(cycle) + 2 - last_issue[stream] >= STAGES;
  endfunction

  function automatic beat_t next_beat(input int stream);
    beat_t beat;
    int left;
    if (!file_open[stream]) start_file(stream);
    left = file_left[stream];
    beat.valid = 1'b1;
    beat.stream = stream;
    if (left > 8 || (left == 8 && $urandom_range(1, 0) == 1)) begin
      beat.nbytes = 8;
      beat.final_beat = 1'b0;
      beat.data = fill_word(file_fill[stream]);
      file_left[stream] = left - 8;
    end else begin
      // bytes past nbytes carry junk, which the loop must ignore
      beat.nbytes = left;
      beat.final_beat = 1'b1;
      beat.data = (fill_word(file_fill[stream]) & byte_mask(left)) |
          (random_word() & ~byte_mask(left));
      file_left[stream] = 0;
      file_open[stream] = 1'b0;
    end
    return beat;
  endfunction

  function automatic beat_t pick_beat(input bit [15:0] blocked);
    beat_t none;
    int candidates[$];
    none.valid = 1'b0;
    if (!phase.burst && $urandom_range(99, 0) < phase.idle_percent) return none;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (can_pick(stream, blocked)) candidates.push_back(stream);
    end
    if (candidates.size() == 0) return none;
    return next_beat(candidates[$urandom_range(candidates.size()-1, 0)]);
  endfunction

  // Checks of one beat leaving the loop

  task automatic pop_expect(input int stream, output int kind, output longint unsigned offset,
                            output int length, output int reason);
    longint unsigned d0, d1, d2, d3;
    int count;
    if (sd_model_pop(stream, kind, offset, length, reason, d0, d1, d2, d3, count) == 0) begin
      kind = -1;
    end
  endtask

  task automatic check_beat(input int stream);
    beat_t           beat;
    longint unsigned base;
    int              open_length;
    int              kind;
    longint unsigned offset;
    int              length;
    int              reason;
    bit              exp_cut;
    int              exp_cut_pos;
    int              exp_cut_len;
    int              exp_reason;
    bit              exp_open;
    int              exp_open_pos;
    bit              exp_end;
    int              exp_end_len;
    string           where;

    beat  = flight[stream];
    where = $sformatf("stream %0d beat %0d", stream, checked_beats[stream]);
    if (!beat.valid) fail($sformatf("%s left the loop without being issued", where));
    if (lp_out_data != beat.data || lp_out_nbytes != 4'(beat.nbytes)
        || lp_out_final != beat.final_beat) begin
      fail($sformatf("%s data, nbytes or final changed in the loop", where));
    end
    flight[stream].valid = 1'b0;
    checked_beats[stream]++;

    base = sd_model_position(stream);
    open_length = sd_model_chunk_length(stream);
    if (lp_out_base != 48'(base)) begin
      fail($sformatf("%s base %0d, model %0d", where, lp_out_base, base));
    end

    // the model's records for these bytes
    sd_model_push(stream, beat.data & byte_mask(beat.nbytes), beat.nbytes);
    exp_cut = 1'b0;
    exp_end = 1'b0;
    exp_cut_pos = 0;
    exp_cut_len = 0;
    exp_reason = 0;
    exp_end_len = 0;
    while (sd_model_pending(
        stream
    ) > 0) begin
      pop_expect(stream, kind, offset, length, reason);
      if (kind != SD_KIND_CHUNK || exp_cut) begin
        fail($sformatf("%s model gave record kind %0d after a push", where, kind));
      end
      exp_cut = 1'b1;
      exp_cut_pos = int'(offset + longint'(length) - 1 - base);
      exp_cut_len = length;
      exp_reason = reason;
    end
    if (beat.final_beat) begin
      sd_model_last(stream);
      pop_expect(stream, kind, offset, length, reason);
      if (kind == SD_KIND_CHUNK) begin
        if (reason != SD_REASON_END)
          fail($sformatf("%s model closed with reason %0d", where, reason));
        exp_end = 1'b1;
        exp_end_len = length;
        pop_expect(stream, kind, offset, length, reason);
      end
      if (kind != SD_KIND_END || offset != base + longint'(beat.nbytes)) begin
        fail($sformatf("%s model END marker missing", where));
      end
    end

    exp_open = 1'b0;
    exp_open_pos = 0;
    if (beat.nbytes > 0 && open_length == 0) begin
      exp_open = 1'b1;
    end else if (exp_cut && exp_cut_pos + 1 < beat.nbytes) begin
      exp_open = 1'b1;
      exp_open_pos = exp_cut_pos + 1;
    end

    // compare
    if (lp_out_cut != exp_cut) begin
      fail($sformatf(
           "%s cut %0d, model %0d (pos %0d len %0d)",
           where,
           lp_out_cut,
           exp_cut,
           exp_cut_pos,
           exp_cut_len
           ));
    end
    if (exp_cut && (lp_out_cut_pos != 3'(exp_cut_pos) || lp_out_cut_len != 17'(exp_cut_len)
        || lp_out_cut_reason != 2'(exp_reason))) begin
      fail($sformatf(
           "%s cut pos %0d len %0d reason %0d, model pos %0d len %0d reason %0d",
           where,
           lp_out_cut_pos,
           lp_out_cut_len,
           lp_out_cut_reason,
           exp_cut_pos,
           exp_cut_len,
           exp_reason
           ));
    end
    if (lp_out_open != exp_open || (exp_open && lp_out_open_pos != 3'(exp_open_pos))) begin
      fail($sformatf(
           "%s open %0d at %0d, expected %0d at %0d",
           where,
           lp_out_open,
           lp_out_open_pos,
           exp_open,
           exp_open_pos
           ));
    end
    if (lp_out_end != exp_end || (exp_end && lp_out_end_len != 17'(exp_end_len))) begin
      fail($sformatf(
           "%s end %0d len %0d, model %0d len %0d",
           where,
           lp_out_end,
           lp_out_end_len,
           exp_end,
           exp_end_len
           ));
    end

    if (beat.final_beat) begin
      if (lp_out_hash != 0 || lp_out_count != 0 || lp_out_offset != 0) begin
        fail($sformatf("%s state not cleared after a final beat", where));
      end
    end else begin
      if (lp_out_count != 17'(sd_model_chunk_length(stream))) begin
        fail($sformatf("%s count %0d, model %0d", where, lp_out_count, sd_model_chunk_length(stream)
             ));
      end
      if (lp_out_offset != 48'(sd_model_position(stream))) begin
        fail($sformatf("%s offset %0d, model %0d", where, lp_out_offset, sd_model_position(stream)
             ));
      end
      if (lp_out_hash != sd_model_state(stream)) begin
        fail($sformatf("%s hash %016x, model %016x", where, lp_out_hash, sd_model_state(stream)));
      end
      // direct window reduction, always in the first 128 bytes, then sampled
      if (sd_model_position(stream) <= 128 || $urandom_range(3, 0) == 0) begin
        if (lp_out_hash != sd_model_direct(stream)) begin
          fail($sformatf(
               "%s hash %016x, window reduction %016x", where, lp_out_hash, sd_model_direct(stream)
               ));
        end
        cover_direct++;
      end
    end

    // coverage
    cover_bytes += longint'(beat.nbytes);
    if (exp_cut) begin
      cover_cuts++;
      if (exp_reason == SD_REASON_MATCH) cover_match_pos[exp_cut_pos]++;
      else cover_max_pos[exp_cut_pos]++;
      if (exp_reason == SD_REASON_MATCH && exp_cut_len == phase.max_size) cover_match_at_max++;
    end
    if (beat.final_beat) begin
      cover_final_len[beat.nbytes]++;
      if (exp_end) cover_end++;
      else if (exp_cut && exp_cut_pos == beat.nbytes - 1) cover_end_empty++;
    end

    // context write-back
    ctx_hash[stream]   = lp_out_hash;
    ctx_count[stream]  = int'(lp_out_count);
    ctx_offset[stream] = lp_out_offset;
  endtask

  // Abort of a set of streams in this cycle

  task automatic abort_streams(input bit [15:0] mask);
    int              kind;
    longint unsigned offset;
    int              length;
    int              reason;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (!mask[stream]) continue;
      if (flight[stream].valid) cover_abort_loop++;
      sd_model_abort(stream, 0);
      pop_expect(stream, kind, offset, length, reason);
      if (kind != SD_KIND_ABORT || sd_model_pending(stream) != 0) begin
        fail($sformatf("stream %0d model had records left at the abort", stream));
      end
      clear_stream(stream);
    end
    if (pipe_next.valid && mask[pipe_next.stream]) pipe_next.valid = 1'b0;
  endtask

  // One cycle of the front end, run at the falling edge

  task automatic step_cycle(input bit allow_pick);
    bit    [15:0] abort_mask;
    beat_t        picked;
    int           stream;
    bit           bypass;

    cycle++;
    if (cycle > WATCHDOG) fail("watchdog expired");

    abort_mask = 0;
    if (phase.abort_period > 0 && $urandom_range(phase.abort_period - 1, 0) == 0) begin
      abort_mask = 16'(1 << $urandom_range(phase.streams - 1, 0));
      if ($urandom_range(3, 0) == 0) abort_mask |= 16'($urandom());
    end
    reg_abort_valid = abort_mask != 0;
    reg_abort_mask  = abort_mask;

    // loop output, discarded for streams aborted in this cycle
    if (lp_out_valid) begin
      if (abort_mask[lp_out_stream]) cover_abort_out++;
      else check_beat(int'(lp_out_stream));
    end
    if (abort_mask != 0) abort_streams(abort_mask);

    // beat at stage 0, which the loop drops itself if its stream is aborted now
    iss_valid = pipe_now.valid;
    if (pipe_now.valid) begin
      stream = pipe_now.stream;
      bypass = lp_out_valid && int'(lp_out_stream) == stream;
      iss_stream = 4'(stream);
      iss_data = pipe_now.data;
      iss_nbytes = 4'(pipe_now.nbytes);
      iss_final = pipe_now.final_beat;
      iss_outgoing = beat_index[stream] >= 8 ? history[stream][beat_index[stream]%8] : 64'd0;
      if (bypass) begin
        // a real front end would still hold the previous beat's state here
        iss_hash   = random_word();
        iss_count  = 17'($urandom());
        iss_offset = 48'(random_word());
        cover_bypass++;
      end else begin
        iss_hash   = ctx_hash[stream];
        iss_count  = 17'(ctx_count[stream]);
        iss_offset = 48'(ctx_offset[stream]);
        if (checked_beats[stream] > 0) cover_context++;
      end
      in_pipe[stream] = 1'b0;
      if (abort_mask[stream]) begin
        cover_abort_issue++;
      end else begin
        history[stream][beat_index[stream]%8] = pipe_now.data;
        beat_index[stream]++;
        flight[stream] = pipe_now;
        last_issue[stream] = longint'(cycle);
        if (pipe_now.final_beat) begin
          beat_index[stream] = 0;
          for (int i = 0; i < 8; i++) history[stream][i] = 0;
        end
      end
    end else begin
      iss_stream = 4'($urandom());
      iss_data   = random_word();
      iss_nbytes = 4'($urandom());
      iss_final  = 1'($urandom());
    end

    // new pick, two cycles ahead
    picked.valid = 1'b0;
    if (allow_pick) picked = pick_beat(abort_mask);
    iss_la_valid = picked.valid;
    iss_la_data  = picked.valid ? picked.data : random_word();
    if (picked.valid) in_pipe[picked.stream] = 1'b1;
    pipe_now  = pipe_next;
    pipe_next = picked;

    @(negedge clk);
  endtask

  function automatic bit streams_done();
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (file_open[stream] || files_left[stream] > 0 || flight[stream].valid) return 1'b0;
    end
    return !pipe_now.valid && !pipe_next.valid && lp_idle;
  endfunction

  // Reset in the middle of traffic, then the context of every stream restarts
  task automatic reset_midway();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    if (lp_out_valid || !lp_idle) fail("loop not empty in reset");
    sd_model_reset(int'(GEAR));
    for (int stream = 0; stream < STREAMS; stream++) begin
      clear_stream(stream);
      checked_beats[stream] = 0;
    end
    rst_n = 1'b1;
    apply_config();
    if (GEAR) load_gear_table();
  endtask

  task automatic run_phase(input phase_t settings);
    longint unsigned start;
    longint unsigned reset_at;
    phase = settings;
    apply_config();
    for (int stream = 0; stream < STREAMS; stream++) begin
      files_left[stream] = stream < phase.streams ? phase.files : 0;
    end
    start = cycle;
    reset_at = 0;
    if (phase.reset_midway) reset_at = cycle + 2000 + longint'($urandom_range(2000, 0));
    while (!streams_done()) begin
      if (reset_at != 0 && cycle == reset_at) begin
        reset_midway();
        for (int stream = 0; stream < STREAMS; stream++) begin
          files_left[stream] = stream < phase.streams ? 1 : 0;
        end
        reset_at = 0;
      end
      step_cycle(1'b1);
    end
    $display("phase %s: %0d cycles, %0d cuts so far", phase.name, cycle - start, cover_cuts);
  endtask

  function automatic phase_t base_phase(input string name);
    phase_t settings;
    settings.name = name;
    settings.min_size = 2048;
    settings.avg_size = 8192;
    settings.max_size = 65536;
    settings.mask_strict = 64'h7FFF_0000_0000_0000;
    settings.mask_loose = 64'h7FF0_0000_0000_0000;
    settings.streams = STREAMS;
    settings.files = 1;
    settings.file_min = 4096;
    settings.file_max = 40000;
    settings.tiny_percent = 0;
    settings.idle_percent = 10;
    settings.abort_period = 0;
    settings.burst = 1'b0;
    settings.reset_midway = 1'b0;
    return settings;
  endfunction

  task automatic check_coverage();
    for (int pos = 0; pos < 8; pos++) begin
      if (cover_match_pos[pos] == 0) fail($sformatf("no MATCH cut on byte %0d", pos));
      if (cover_max_pos[pos] == 0) fail($sformatf("no MAX cut on byte %0d", pos));
    end
    for (int length = 0; length <= 8; length++) begin
      if (cover_final_len[length] == 0) fail($sformatf("no final beat of %0d bytes", length));
    end
    if (cover_match_at_max == 0) fail("no MATCH cut at MAX");
    if (cover_end == 0 || cover_end_empty == 0) fail("END with and without a last chunk not seen");
    if (cover_bypass == 0 || cover_context == 0) fail("bypass or context path not used");
    if (cover_abort_loop == 0 || cover_abort_out == 0 || cover_abort_issue == 0) begin
      fail("abort corners not reached");
    end
    if (cover_direct < 1000) fail("too few window reductions compared");
  endtask

  initial begin
    int unsigned seed;
    phase_t settings;

    // a falling edge at time 0 resets the flops before the first clock
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("%s: seed %0d", NAME, seed);

    idle_inputs();
    reg_min_size = 17'd2048;
    reg_avg_size = 17'd8192;
    reg_max_size = 17'd65536;
    reg_mask_strict = 0;
    reg_mask_loose = 0;
    cycle = 0;
    sd_model_reset(int'(GEAR));
    for (int stream = 0; stream < STREAMS; stream++) begin
      clear_stream(stream);
      checked_beats[stream] = 0;
      files_left[stream] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (GEAR) load_gear_table();

    // random data at the reset sizes and masks
    settings = base_phase("default sizes");
    settings.files = 2;
    settings.file_min = 16000;
    settings.file_max = 120000;
    run_phase(settings);

    // every chunk cut at MAX
    settings = base_phase("all MAX");
    settings.min_size = 2048;
    settings.avg_size = 2048;
    settings.max_size = 2048;
    settings.mask_strict = ALL_ONES;
    settings.mask_loose = ALL_ONES;
    run_phase(settings);

    // MAX cuts on every byte position
    settings = base_phase("odd MAX");
    settings.avg_size = 2048;
    settings.max_size = 2053;
    settings.mask_strict = ALL_ONES;
    settings.mask_loose = ALL_ONES;
    run_phase(settings);

    // every chunk cut by a match at exactly MIN, then at exactly AVG
    settings = base_phase("MIN edge");
    settings.min_size = 2051;
    settings.mask_strict = 64'd0;
    settings.mask_loose = 64'd0;
    run_phase(settings);

    settings = base_phase("AVG edge");
    settings.avg_size = 2053;
    settings.mask_strict = ALL_ONES;
    settings.mask_loose = 64'd0;
    run_phase(settings);

    // MAX coinciding with a match
    settings = base_phase("MATCH at MAX");
    settings.avg_size = 2048;
    settings.max_size = 2048;
    settings.mask_strict = 64'h0000_0000_0000_0100;
    settings.mask_loose = 64'h0000_0000_0000_0100;
    run_phase(settings);

    // a match one byte before MAX, so the next byte must not see MAX
    settings = base_phase("match before MAX");
    settings.avg_size = 2048;
    settings.max_size = 2049;
    settings.mask_strict = 64'h0000_0000_0001_0000;
    settings.mask_loose = 64'h0000_0000_0001_0000;
    run_phase(settings);

    // masks that match often, so cuts land on every byte
    settings = base_phase("dense matches");
    settings.min_size = 2049;
    settings.avg_size = 2100;
    settings.max_size = 4099;
    settings.mask_strict = 64'h0000_0030_0000_0004;
    settings.mask_loose = 64'h0000_0000_0800_0000;
    settings.files = 2;
    run_phase(settings);

    // tiny files and files ending on or just past a cut
    settings = base_phase("short files");
    settings.avg_size = 2048;
    settings.max_size = 2048;
    settings.mask_strict = ALL_ONES;
    settings.mask_loose = ALL_ONES;
    settings.files = 40;
    settings.tiny_percent = 100;
    settings.idle_percent = 30;
    run_phase(settings);

    // few streams issued back to back through the bypass
    settings = base_phase("back to back");
    settings.min_size = 2048;
    settings.avg_size = 3000;
    settings.max_size = 6000;
    settings.mask_strict = 64'h0000_0000_0000_0E00;
    settings.mask_loose = 64'h0000_0000_0000_0300;
    settings.streams = 2;
    settings.files = 3;
    settings.burst = 1'b1;
    run_phase(settings);

    // aborts of random stream sets in mid-stream
    settings = base_phase("aborts");
    settings.min_size = 2048;
    settings.avg_size = 4096;
    settings.max_size = 8192;
    settings.mask_strict = 64'h0000_0000_00F0_0000;
    settings.mask_loose = 64'h0000_0000_0030_0000;
    settings.files = 3;
    settings.abort_period = 800;
    settings.idle_percent = 5;
    run_phase(settings);

    // reset with beats in the loop
    settings = base_phase("reset midway");
    settings.file_min = 8000;
    settings.file_max = 20000;
    settings.reset_midway = 1'b1;
    run_phase(settings);

    repeat (4) step_cycle(1'b0);
    check_coverage();
    $display("%s: %0d cycles, %0d bytes, %0d cuts, %0d window checks, %0d bypass beats", NAME,
             cycle, cover_bytes, cover_cuts, cover_direct, cover_bypass);
    $display("%s: aborts hit %0d beats in the loop, %0d in lp_out, %0d at stage 0", NAME,
             cover_abort_loop, cover_abort_out, cover_abort_issue);
    $display("SD_TEST_RESULT: PASS %s", NAME);
    $finish;
  end

endmodule
