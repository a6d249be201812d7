// Performance figures and ring stress tests of sd_top

`timescale 1ns / 1ps

package sd_perf_tests_pkg;

  import sd_tb_pkg::*;

  `include "sd_params.vh"
  `include "sd_record.vh"
  `include "sd_bucket.vh"
  `include "sd_regs.vh"

  // Block starts of one chunk, taken at its digest handshake
  class sd_chunk_timing;
    int     blocks;
    longint final_start;
    longint before_start;
  endclass

  class sd_chunk_latency;
    int              stream;
    longint unsigned offset;
    longint unsigned length;
    int              reason;
    int              blocks;
    bit              padding_block;
    longint          start;
    longint          latency;
  endclass

  // Everything the probe samples, once per cycle at the falling edge
  class sd_perf_watch;
    // slot block buffers
    bit                 buffer_full       [SD_NUM_SLOTS];
    int                 buffer_tag        [SD_NUM_SLOTS];
    bit                 buffer_first      [SD_NUM_SLOTS];

    // blocks started per tag
    int                 tag_blocks        [SD_NUM_TAGS];
    longint             tag_start         [SD_NUM_TAGS];
    longint             tag_before        [SD_NUM_TAGS];

    bit                 timing_on;
    bit                 verbose;
    sd_chunk_timing     hashed            [string][$];
    sd_chunk_latency    latencies         [$];

    // record port
    int                 record_beat;
    longint             record_cycle;
    bit          [63:0] record_words      [SD_RECORD_BEATS];

    // bucket reads open while digests wait at the index
    int                 reads_open;
    longint             backlog_cycles;
    longint             backlog_reads;
    longint             backlog_histogram [SD_PROBE_ENTRIES+1];

    // input port
    longint             bytes_in;
    longint             first_in_cycle;
    longint             last_in_cycle;
    longint             stall_cycles;
    bit                 log_beats;
    longint unsigned    stream_offset     [SD_NUM_STREAMS];
    longint unsigned    beat_end          [SD_NUM_STREAMS][$];
    longint             beat_cycle        [SD_NUM_STREAMS][$];

    function new();
      reset_state();
    endfunction

    function void reset_state();
      for (int slot = 0; slot < SD_NUM_SLOTS; slot++) buffer_full[slot] = 0;
      for (int tag = 0; tag < SD_NUM_TAGS; tag++) begin
        tag_blocks[tag] = 0;
        tag_start[tag] = -1;
        tag_before[tag] = -1;
      end
      for (int s = 0; s < SD_NUM_STREAMS; s++) stream_offset[s] = 0;
      hashed.delete();
      record_beat = 0;
      reads_open = 0;
    endfunction

    function void sample(longint cycle, bit blk_valid, bit [SD_SLOT_W-1:0] blk_slot,
                         bit blk_first, bit [SD_TAG_W-1:0] blk_tag,
                         bit [SD_NUM_SLOTS-1:0] slot_kill, bit [SD_NUM_SLOTS-1:0] blk_start,
                         bit dig_valid, bit dig_ready, bit [SD_TAG_W-1:0] dig_tag,
                         bit [SD_DIGEST_W-1:0] dig_data, bit ar_fire, bit r_done, bit in_fire,
                         bit in_stall, bit [3:0] in_tid, bit [7:0] in_keep, bit in_last,
                         bit out_fire, bit [63:0] out_data, bit out_last, bit read_waiting);
      // A start takes the buffer as it was before this cycle, so starts are
      // handled ahead of a write to the same slot in the same cycle.
      for (int slot = 0; slot < SD_NUM_SLOTS; slot++)
        if (blk_start[slot] && buffer_full[slot]) begin
          int tag = buffer_tag[slot];
          if (buffer_first[slot]) begin
            tag_blocks[tag] = 0;
            tag_start[tag] = -1;
          end
          tag_blocks[tag]++;
          tag_before[tag] = tag_start[tag];
          tag_start[tag] = cycle;
          buffer_full[slot] = 0;
        end
      for (int slot = 0; slot < SD_NUM_SLOTS; slot++) if (slot_kill[slot]) buffer_full[slot] = 0;
      if (blk_valid && !slot_kill[blk_slot]) begin
        buffer_full[blk_slot] = 1;
        buffer_tag[blk_slot] = int'(blk_tag);
        buffer_first[blk_slot] = blk_first;
      end

      if (timing_on && dig_valid && dig_ready) begin
        sd_chunk_timing timing = new();
        timing.blocks = tag_blocks[dig_tag];
        timing.final_start = tag_start[dig_tag];
        timing.before_start = tag_before[dig_tag];
        hashed[hex256(dig_data)].push_back(timing);
      end

      // Bursts count from the AR handshake through the last R beat, which is
      // from ARVALID while ARREADY stays high. A digest waits for its read at
      // the index port, or in a probe that is ready to read and not issued.
      if (ar_fire) reads_open++;
      if (dig_valid && !dig_ready || read_waiting) begin
        backlog_cycles++;
        backlog_reads += reads_open;
        backlog_histogram[reads_open > SD_PROBE_ENTRIES ? SD_PROBE_ENTRIES : reads_open]++;
      end
      if (r_done) reads_open--;

      if (in_stall) stall_cycles++;
      if (in_fire) begin
        int kept = $countones(in_keep);
        if (bytes_in == 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
        bytes_in += kept;
        stream_offset[in_tid] += kept;
        if (log_beats && kept > 0) begin
          beat_end[in_tid].push_back(stream_offset[in_tid]);
          beat_cycle[in_tid].push_back(cycle);
        end
        if (in_last) stream_offset[in_tid] = 0;
      end

      if (out_fire) begin
        // latency runs to the last beat of the record
        record_cycle = cycle;
        record_words[record_beat] = out_data;
        record_beat++;
        if (out_last || record_beat == SD_RECORD_BEATS) begin
          if (timing_on) record_done();
          record_beat = 0;
        end
      end
    endfunction

    function real busy_rate();
      if (last_in_cycle <= first_in_cycle) return 0.0;
      return real'(bytes_in) / real'(last_in_cycle - first_in_cycle + 1);
    endfunction

    // The block that holds the last byte of an L-byte chunk is block
    // (L-1)/64 of ceil((L+9)/64). It is the final block unless the 0x80 byte
    // and the 8-byte length need a block of their own (L mod 64 is 0 or 56
    // to 63), and then it is the block before the final one.
    function void record_done();
      bit [63:0] header = record_words[SD_REC_BEAT_HEADER];
      bit [SD_DIGEST_W-1:0] digest;
      string key;
      sd_chunk_timing timing;
      sd_chunk_latency item;
      int last_block;
      if (header[1:0] != SD_KIND_CHUNK) return;
      for (int i = 0; i < 4; i++) digest[64*i+:64] = record_words[SD_REC_BEAT_DIGEST+i];
      key = hex256(digest);
      item = new();
      item.stream = int'(header[11:8]);
      item.length = longint'(header[63:32]);
      item.offset = longint'(record_words[SD_REC_BEAT_OFFSET][SD_OFFSET_W-1:0]);
      item.reason = int'(header[3:2]);
      if (!hashed.exists(key) || hashed[key].size() == 0)
        fail($sformatf("chunk record at offset %0d length %0d without a digest handshake",
                       item.offset, item.length));
      timing = hashed[key].pop_front();
      if (hashed[key].size() == 0) hashed.delete(key);

      item.blocks = int'((item.length + 9 + 63) / 64);
      if (timing.blocks != item.blocks)
        fail($sformatf("chunk at offset %0d length %0d started %0d blocks, SHA-256 needs %0d",
                       item.offset, item.length, timing.blocks, item.blocks));
      last_block = int'((item.length - 1) / 64);
      item.padding_block = last_block != item.blocks - 1;
      item.start = item.padding_block ? timing.before_start : timing.final_start;
      item.latency = record_cycle - item.start;
      latencies.push_back(item);
      if (verbose)
        note($sformatf("record at cycle %0d: chunk offset %0d length %0d, block with the last byte started at %0d",
                       record_cycle, item.offset, item.length, item.start));
    endfunction
  endclass

  sd_perf_watch watch;

  class sd_perf_tests;
    sd_vif_t vif;
    sd_env   env;
    int      scale = 100;

    // port monitor of inflight_spill, running totals per cycle
    longint  monitor_start;
    longint  first_eight_cycle;
    longint  last_beat_cycle;
    longint  read_totals [$];
    longint  write_totals[$];

    function new(sd_vif_t vif);
      this.vif = vif;
    endfunction

    function bit has(string name);
      case (name)
        "perf16", "perf1", "latency", "latency_load", "inflight", "inflight_spill16",
            "inflight_spill4", "inflight_spill1", "ring_full_cut", "ring_offsets", "tiny_files",
            "small_files":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    task run(string name);
      // The bench drives the ports from its constructor, so it is built only
      // for a test of this file.
      env = new(vif);
      watch = new();
      watch.verbose = $test$plusargs("verbose");
      void'($value$plusargs("scale=%d", scale));
      case (name)
        "perf16":           perf16();
        "perf1":            perf1();
        "latency":          latency();
        "latency_load":     latency_load();
        "inflight":         inflight();
        "inflight_spill16": inflight_spill(16);
        "inflight_spill4":  inflight_spill(4);
        "inflight_spill1":  inflight_spill(1);
        "ring_full_cut":    ring_full_cut();
        "ring_offsets":     ring_offsets();
        "tiny_files":       tiny_files();
        "small_files":      small_files();
        default:            fail({"unknown test ", name});
      endcase
    endtask

    // Data

    function int scaled(int bytes);
      return bytes * scale / 100;
    endfunction

    function void fill_random(ref byte unsigned data[], input int size);
      data = new[size];
      for (int i = 0; i < size; i += 4) begin
        bit [31:0] word = $urandom;
        for (int k = 0; k < 4 && i + k < size; k++) data[i+k] = word[8*k+:8];
      end
    endfunction

    function sd_instance make_instance(ref byte unsigned data[], input sd_seg_policy policy);
      sd_instance item = new();
      item.data = data;
      item.policy = policy;
      return item;
    endfunction

    function bit [SD_DIGEST_W-1:0] sha256(ref byte unsigned data[]);
      longint unsigned d0, d1, d2, d3;
      sd_model_sha256_begin();
      for (int i = 0; i < data.size(); i += 8) begin
        longint unsigned word = 0;
        int n = data.size() - i < 8 ? data.size() - i : 8;
        for (int k = 0; k < n; k++) word[8*k+:8] = data[i+k];
        sd_model_sha256_update(word, n);
      end
      sd_model_sha256_final(d0, d1, d2, d3);
      return {d3, d2, d1, d0};
    endfunction

    // Chunks of one instance as the model cuts them. Stream 15 of the model
    // is scratch space, so a test that calls this sends nothing on it.
    function void model_chunks(ref byte unsigned data[], ref sd_record list[$]);
      int s = SD_NUM_STREAMS - 1;
      list.delete();
      for (int i = 0; i < data.size(); i += 8) begin
        longint unsigned word = 0;
        int n = data.size() - i < 8 ? data.size() - i : 8;
        for (int k = 0; k < n; k++) word[8*k+:8] = data[i+k];
        sd_model_push(s, word, n);
      end
      sd_model_last(s);
      while (sd_model_pending(s) > 0) begin
        sd_record r = new();
        int kind, length, reason, count;
        longint unsigned offset, d0, d1, d2, d3;
        void'(sd_model_pop(s, kind, offset, length, reason, d0, d1, d2, d3, count));
        r.kind = kind;
        r.offset = offset;
        r.length = longint'(length);
        r.reason = reason;
        r.digest = {d3, d2, d1, d0};
        if (kind == SD_KIND_CHUNK) list.push_back(r);
      end
    endfunction

    // Configuration

    // about 8.4 KiB on random data
    function void eight_kib_chunks(sd_cfg c);
      c.min_size = 2048;
      c.avg_size = 8192;
      c.max_size = 65536;
      c.mask_strict = random_mask(14, 62, 40);
      c.mask_loose = random_mask(11, 62, 40);
    endfunction

    // 2 to 16 KiB, with a good share of chunks past 8 KiB
    function void long_chunks(sd_cfg c);
      c.min_size = 2048;
      c.avg_size = 8192;
      c.max_size = 16384;
      c.mask_strict = random_mask(14, 62, 40);
      c.mask_loose = random_mask(12, 62, 40);
    endfunction

    function void fixed_memory(int latency, bit in_order);
      env.mem.in_order = in_order;
      env.mem.interleave_reads = 0;
      env.mem.read_latency_min = latency;
      env.mem.read_latency_max = latency;
      env.mem.write_latency_min = latency;
      env.mem.write_latency_max = latency;
    endfunction

    task bring_up(sd_cfg c);
      env.start();
      repeat (6) @(posedge vif.clk);
      #2;
      vif.rst_n = 1'b1;
      repeat (4) @(posedge vif.clk);
      env.configure(c);
    endtask

    // Index images

    function longint unsigned mem_word(bit [SD_DIGEST_W-1:0] digest, int word);
      return digest[64*word+:64];
    endfunction

    // The scoreboard checks preloaded digests against its own book, not
    // the model's index, so buckets go to the bench memory only.
    function void write_bucket(longint unsigned addr, bit [SD_DIGEST_W-1:0] digests[$],
                               longint unsigned locators[$], longint unsigned next);
      longint unsigned words[16];
      for (int e = 0; e < 3; e++) begin
        for (int w = 0; w < 4; w++) words[4*e+w] = e < digests.size() ? mem_word(digests[e], w) : 0;
        words[12+e] = e < digests.size() ? locators[e] : 0;
      end
      words[15] = longint'(digests.size()) | (next & 64'h0000_FFFF_FFFF_FF80);
      for (int w = 0; w < 16; w++) env.mem.write64(addr + 8 * w, words[w]);
    endfunction

    // A random digest whose home bucket is `home`
    function bit [SD_DIGEST_W-1:0] digest_for_home(int home);
      bit [SD_DIGEST_W-1:0] digest = {random64(), random64(), random64(), random64()};
      bit [63:0] prefix = random64();
      if (env.cfg.bucket_bits > 0) begin
        prefix = prefix >> env.cfg.bucket_bits;
        prefix = prefix | (64'(home) << (64 - env.cfg.bucket_bits));
      end
      for (int i = 0; i < 8; i++) digest[8*i+:8] = prefix[63-8*i-:8];
      return digest;
    endfunction

    function int home_index(bit [SD_DIGEST_W-1:0] digest);
      return int'((env.sb.home_bucket(digest) - env.cfg.index_base) / 128);
    endfunction

    // Input rate

    // Bytes that can sit between the port and the SHA-256 rounds: rings,
    // input queues, the loop with its front end, and the slot block buffers.
    function longint held_capacity(bit [15:0] streams);
      return longint'($countones(streams)) * (SD_RING_BYTES + SD_QUEUE_DEPTH * SD_BEAT_BYTES) +
             SD_NUM_SLOTS * 64 + 2 * SD_LOOP_STAGES * SD_BEAT_BYTES;
    endfunction

    // The window opens `warmup` cycles after the first accepted beat, when
    // the rings, slots and index are all in use, and lasts `window` cycles.
    // Every stream of `streams` must still have data queued when it closes,
    // so the figure never includes the drain. The port can outrun the
    // SHA-256 bank while the rings fill, so `carried` takes off what the
    // buffers could have absorbed and is a lower bound on the hashed rate.
    task measure_input(int warmup, int window, bit [15:0] streams, output real rate,
                       output real carried);
      longint start_bytes;
      longint start_cycle;
      longint slice_bytes;
      real slice_low = 1.0e9;
      real slice_high = 0.0;
      int slice = window / 10;
      while (watch.bytes_in == 0) @(posedge vif.clk);
      repeat (warmup) @(posedge vif.clk);
      start_bytes = watch.bytes_in;
      start_cycle = vif.cycle;
      slice_bytes = start_bytes;
      for (int step = 1; step <= window; step++) begin
        @(posedge vif.clk);
        for (int s = 0; s < SD_NUM_STREAMS; s++)
          if (streams[s] && env.source.pending[s].size() == 0)
            fail($sformatf("stream %0d ran out of data %0d cycles into the window", s, step));
        if (step % slice == 0) begin
          real part = real'(watch.bytes_in - slice_bytes) / real'(slice);
          if (part < slice_low) slice_low = part;
          if (part > slice_high) slice_high = part;
          slice_bytes = watch.bytes_in;
        end
      end
      rate = real'(watch.bytes_in - start_bytes) / real'(window);
      carried = real'(watch.bytes_in - start_bytes - held_capacity(streams)) / real'(window);
      note($sformatf("window: cycles %0d to %0d, opened %0d cycles after the first beat, %0d bytes in",
                     start_cycle, start_cycle + window, warmup, watch.bytes_in - start_bytes));
      note($sformatf("at least %0.3f bytes per cycle reached the SHA-256 bank, the buffers holding at most %0d bytes",
                     carried, held_capacity(streams)));
      note($sformatf("tenths of the window ran at %0.3f to %0.3f bytes per cycle", slice_low,
                     slice_high));
    endtask

    function real mean_chunk();
      if (env.sb.chunk_records == 0) return 0.0;
      return real'(env.sb.bytes_in) / real'(env.sb.chunk_records);
    endfunction

    // Tests

    task perf16();
      sd_cfg c = new();
      real rate;
      real carried;
      int warmup = 40000;
      int window = 200000;
      int bytes = scaled(136 * 1024);
      void'($value$plusargs("warmup=%d", warmup));
      void'($value$plusargs("window=%d", window));
      eight_kib_chunks(c);
      fixed_memory(100, 0);
      env.source.max_burst = 1;
      bring_up(c);
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        byte unsigned data[];
        fill_random(data, bytes);
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
      end
      measure_input(warmup, window, 16'hFFFF, rate, carried);
      env.end_checks();
      note($sformatf("mean chunk %0.0f bytes over %0d chunks, %0d NEW, port stalled %0d cycles",
                     mean_chunk(), env.sb.chunk_records, env.sb.new_records, watch.stall_cycles));
      note($sformatf("FIGURE perf16 %0.3f bytes per cycle at the input, at least %0.3f hashed (target 7.5)",
                     rate, carried));
      if (mean_chunk() < 7168.0 || mean_chunk() > 10240.0)
        fail($sformatf("mean chunk %0.0f bytes is not near 8 KiB", mean_chunk()));
      if (env.sb.new_records * 10 < env.sb.chunk_records * 9) fail("fewer than 90% of the chunks missed");
      if (rate < 7.5 || carried < 7.5)
        fail($sformatf("%0.3f bytes per cycle with sixteen streams (at least %0.3f hashed), target 7.5",
                       rate, carried));
      env.end_test();
    endtask

    task perf1();
      sd_cfg c = new();
      real rate;
      real carried;
      int warmup = 20000;
      int window = 200000;
      int bytes = scaled(184 * 1024);
      int s = $urandom_range(SD_NUM_STREAMS - 2, 0);
      void'($value$plusargs("warmup=%d", warmup));
      void'($value$plusargs("window=%d", window));
      eight_kib_chunks(c);
      fixed_memory(100, 1);
      bring_up(c);
      begin
        byte unsigned data[];
        fill_random(data, bytes);
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
      end
      measure_input(warmup, window, 16'(1) << s, rate, carried);
      env.end_checks();
      note($sformatf("stream %0d, mean chunk %0.0f bytes over %0d chunks", s, mean_chunk(),
                     env.sb.chunk_records));
      note($sformatf("FIGURE perf1 %0.4f bytes per cycle at the input, at least %0.4f hashed (target 0.48)",
                     rate, carried));
      if (rate < 0.48 || carried < 0.48)
        fail($sformatf("%0.4f bytes per cycle on one stream (at least %0.4f hashed), target 0.48",
                       rate, carried));
      env.end_test();
    endtask

    // Each instance ends with a short END chunk right after a chunk of at
    // least 8 KiB. The tails give both kinds of final block: the last byte
    // in the final block, or in the block before a padding-only block.
    task latency();
      sd_cfg c = new();
      int s = $urandom_range(SD_NUM_STREAMS - 2, 0);
      int tails[$] = '{1, 55, 520, 1000, 2000, 56, 63, 64, 1984, 2040, 2047};
      byte unsigned files[$][];
      bit [SD_DIGEST_W-1:0] digests[$];
      int worst = 0;
      int worst_padding = 0;
      int worst_final = 0;
      longint total = 0;
      sd_chunk_latency worst_item;

      long_chunks(c);
      c.bucket_bits = 14;
      fixed_memory(200, 1);
      env.sink.ready_percent = 100;
      bring_up(c);
      tails.shuffle();

      foreach (tails[t]) begin
        byte unsigned data[];
        byte unsigned file[];
        sd_record list[$];
        int cut_end = 0;
        int long_chunk = $urandom_range(1, 0);
        for (int tries = 0; tries < 100 && cut_end == 0; tries++) begin
          fill_random(data, 40 * 1024);
          model_chunks(data, list);
          if (list.size() > long_chunk + 1 && list[long_chunk].length >= 8192 &&
              list[long_chunk].reason != SD_REASON_END)
            cut_end = int'(list[long_chunk].offset + list[long_chunk].length);
        end
        if (cut_end == 0) fail("no data found with a long chunk");
        file = new[cut_end + tails[t]];
        foreach (file[i]) file[i] = data[i];
        model_chunks(file, list);
        if (list[$].reason != SD_REASON_END || list[$].length != tails[t] || list[$-1].length < 8192)
          fail($sformatf("instance does not end in a %0d-byte END chunk after a long chunk", tails[t]));
        foreach (list[i]) digests.push_back(list[i].digest);
        files.push_back(file);
        note($sformatf("instance %0d: %0d chunks, the last two %0d and %0d bytes", t, list.size(),
                       list[$-1].length, list[$].length));
      end

      // every digest in entry 0 to 2 of its home bucket
      begin
        bit [SD_DIGEST_W-1:0] by_home[int][$];
        longint unsigned locator = 64'h5EED_0000_0000_0000;
        foreach (digests[i]) by_home[home_index(digests[i])].push_back(digests[i]);
        foreach (by_home[home]) begin
          bit [SD_DIGEST_W-1:0] entries[$] = by_home[home];
          longint unsigned locators[$];
          if (entries.size() > 3) fail("more than three chunks share a home bucket");
          for (int e = 0; e < entries.size(); e++) begin
            locators.push_back(locator);
            env.sb.preload(entries[e], locator);
            locator++;
          end
          write_bucket(env.cfg.index_base + 128 * longint'(home), entries, locators, 0);
        end
      end

      watch.timing_on = 1;
      foreach (files[i]) begin
        byte unsigned data[] = files[i];
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
      end
      env.end_checks();

      // every chunk must have hit in its home bucket
      if (env.counters[SD_CNT_DUPLICATE] != env.sb.chunk_records ||
          env.counters[SD_CNT_BUCKET_READS] != env.sb.chunk_records ||
          env.counters[SD_CNT_CHAIN_READS] != 0)
        fail($sformatf("%0d chunks, %0d DUPLICATE, %0d bucket reads, %0d chain reads",
                       env.sb.chunk_records, env.counters[SD_CNT_DUPLICATE],
                       env.counters[SD_CNT_BUCKET_READS], env.counters[SD_CNT_CHAIN_READS]));
      if (watch.latencies.size() != env.sb.chunk_records)
        fail($sformatf("%0d latencies for %0d chunk records", watch.latencies.size(),
                       env.sb.chunk_records));

      foreach (watch.latencies[i]) begin
        sd_chunk_latency item = watch.latencies[i];
        string block = "final";
        if (item.padding_block) block = "next-to-final";
        note($sformatf("chunk offset %0d length %0d reason %0d: %0d blocks, last byte in the %s block, %0d cycles",
                       item.offset, item.length, item.reason, item.blocks, block, item.latency));
        total += item.latency;
        if (item.latency > worst) begin
          worst = int'(item.latency);
          worst_item = item;
        end
        if (item.padding_block && item.latency > worst_padding) worst_padding = int'(item.latency);
        if (!item.padding_block && item.latency > worst_final) worst_final = int'(item.latency);
      end
      note($sformatf("worst %0d cycles with the last byte in the final block, %0d with it before a padding block",
                     worst_final, worst_padding));
      note($sformatf("FIGURE latency worst %0d cycles (offset %0d length %0d), mean %0.1f over %0d chunks (target 600)",
                     worst, worst_item.offset, worst_item.length,
                     real'(total) / real'(watch.latencies.size()), watch.latencies.size()));
      if (worst > 600)
        fail($sformatf("chunk at offset %0d length %0d took %0d cycles from the start of the block with its last byte to its record",
                       worst_item.offset, worst_item.length, worst));
      env.end_test();
    endtask

    // Sixteen streams at full input rate, 8 KiB chunks, every digest a hit
    // in a full home bucket and 200 cycles of memory. The latency of every
    // chunk counts, from the start of the block with its last byte to its
    // record, so this is the same figure as latency but with the rings,
    // slots and index all busy. The probe below takes the block starts from
    // the SHA-256 bank, as for latency.
    task latency_load();
      sd_cfg c = new();
      int bytes = scaled(128 * 1024);
      byte unsigned files[SD_NUM_STREAMS][];
      bit [SD_DIGEST_W-1:0] by_home[int][$];
      int chunks = 0;
      int worst = 0;
      int over = 0;
      int worst_final = 0;
      int worst_padding = 0;
      longint total = 0;
      int histogram[int];
      string spread = "";
      sd_chunk_latency worst_item;

      eight_kib_chunks(c);
      c.bucket_bits = 14;
      fixed_memory(200, 0);
      env.sink.ready_percent = 100;
      env.source.max_burst = 1;
      bring_up(c);

      // Chunks are cut by the model ahead of the run. Its scratch stream is a
      // fresh instance again after each call, so stream 15 can carry data.
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        byte unsigned data[];
        sd_record list[$];
        fill_random(data, bytes);
        model_chunks(data, list);
        files[s] = data;
        foreach (list[i]) by_home[home_index(list[i].digest)].push_back(list[i].digest);
        chunks += list.size();
      end

      // full home buckets, each chunk's digest in one of entries 0 to 2
      begin
        longint unsigned locator = 64'h7A7E_0000_0000_0000;
        foreach (by_home[home]) begin
          bit [SD_DIGEST_W-1:0] entries[$] = by_home[home];
          longint unsigned locators[$];
          if (entries.size() > 3) fail($sformatf("%0d chunks share home bucket %0d", entries.size(), home));
          while (entries.size() < 3) entries.push_back(digest_for_home(home));
          entries.shuffle();
          foreach (entries[e]) begin
            locators.push_back(locator);
            env.sb.preload(entries[e], locator);
            locator++;
          end
          write_bucket(env.cfg.index_base + 128 * longint'(home), entries, locators, 0);
        end
      end
      note($sformatf("%0d chunks on %0d streams preloaded into %0d full home buckets", chunks,
                     SD_NUM_STREAMS, by_home.num()));

      watch.timing_on = 1;
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        byte unsigned data[] = files[s];
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
      end
      env.end_checks();

      if (env.sb.chunk_records != chunks || env.counters[SD_CNT_DUPLICATE] != chunks ||
          env.counters[SD_CNT_BUCKET_READS] != chunks || env.counters[SD_CNT_CHAIN_READS] != 0)
        fail($sformatf("%0d chunks cut ahead, %0d records, %0d DUPLICATE, %0d bucket reads, %0d chain reads",
                       chunks, env.sb.chunk_records, env.counters[SD_CNT_DUPLICATE],
                       env.counters[SD_CNT_BUCKET_READS], env.counters[SD_CNT_CHAIN_READS]));
      if (watch.latencies.size() != chunks)
        fail($sformatf("%0d latencies for %0d chunk records", watch.latencies.size(), chunks));
      if (mean_chunk() < 7168.0 || mean_chunk() > 10240.0)
        fail($sformatf("mean chunk %0.0f bytes is not near 8 KiB", mean_chunk()));

      foreach (watch.latencies[i]) begin
        sd_chunk_latency item = watch.latencies[i];
        int bin = int'(item.latency) / 100;
        if (watch.verbose)
          note($sformatf("stream %0d chunk offset %0d length %0d: %0d cycles", item.stream,
                         item.offset, item.length, item.latency));
        histogram[bin] = histogram.exists(bin) ? histogram[bin] + 1 : 1;
        total += item.latency;
        if (item.latency > 600) over++;
        if (item.padding_block && item.latency > worst_padding) worst_padding = int'(item.latency);
        if (!item.padding_block && item.latency > worst_final) worst_final = int'(item.latency);
        if (item.latency > worst) begin
          worst = int'(item.latency);
          worst_item = item;
        end
      end
      foreach (histogram[bin]) spread = {spread, $sformatf(" %0d:%0d", 100 * bin, histogram[bin])};
      note($sformatf("chunks by latency in cycles (from:count)%s", spread));
      note($sformatf("worst %0d cycles with the last byte in the final block, %0d with it before a padding block",
                     worst_final, worst_padding));
      note($sformatf("mean chunk %0.0f bytes, %0.3f bytes per cycle at the input, port stalled %0d cycles",
                     mean_chunk(), watch.busy_rate(), watch.stall_cycles));
      note($sformatf("worst: stream %0d chunk offset %0d length %0d", worst_item.stream,
                     worst_item.offset, worst_item.length));
      note($sformatf("FIGURE latency_load worst %0d mean %0.1f over %0d chunks (target 600)", worst,
                     real'(total) / real'(chunks), chunks));
      if (worst > 600)
        fail($sformatf("%0d of %0d chunks took more than 600 cycles, the worst %0d (stream %0d offset %0d length %0d)",
                       over, chunks, worst, worst_item.stream, worst_item.offset, worst_item.length));
      env.end_test();
    endtask

    // Tiny files keep the SHA-256 bank far ahead of the index, so digests
    // wait at it. Every home bucket is preloaded with a chain of two or three
    // buckets whose last one has room, so a miss reads the whole chain and
    // then inserts or spills. A quarter of the files are preloaded and hit.
    task inflight();
      sd_cfg c = new();
      int files_per_stream = scaled(100);
      bit [SD_DIGEST_W-1:0] hits_by_home[int][$];
      bit seen[string];
      sd_instance plan[SD_NUM_STREAMS][$];
      longint unsigned overflow;
      longint unsigned locator = 64'h6000_0000_0000_0000;
      int chain_buckets = 0;
      int hit_count = 0;
      real mean;
      string histogram = "";

      c.bucket_bits = 10;
      c.chain_limit = 8;
      fixed_memory(300, 0);
      env.sink.ready_percent = 100;
      bring_up(c);

      for (int s = 0; s < SD_NUM_STREAMS; s++)
        for (int i = 0; i < files_per_stream; i++) begin
          byte unsigned data[];
          bit [SD_DIGEST_W-1:0] digest;
          fill_random(data, $urandom_range(55, 9));
          digest = sha256(data);
          if (seen.exists(hex256(digest))) continue;
          seen[hex256(digest)] = 1;
          if (chance(25)) begin
            hits_by_home[home_index(digest)].push_back(digest);
            hit_count++;
          end
          plan[s].push_back(make_instance(data, sd_seg_policy::full()));
        end

      overflow = env.cfg.index_base + 48'h0000_1000_0000;
      for (int home = 0; home < (1 << c.bucket_bits); home++) begin
        bit [SD_DIGEST_W-1:0] entries[$];
        int length = chance(50) ? 3 : 2;
        int total = 3 * (length - 1) + $urandom_range(2, 1);
        longint unsigned bucket = env.cfg.index_base + 128 * longint'(home);
        if (hits_by_home.exists(home)) entries = hits_by_home[home];
        while (total < entries.size()) begin
          length++;
          total += 3;
        end
        while (entries.size() < total) entries.push_back(digest_for_home(home));
        entries.shuffle();
        for (int b = 0; b < length; b++) begin
          bit [SD_DIGEST_W-1:0] part[$];
          longint unsigned locators[$];
          longint unsigned next = b + 1 < length ? overflow : 0;
          for (int e = 0; e < 3 && entries.size() > 0; e++) begin
            part.push_back(entries.pop_front());
            locators.push_back(locator);
            env.sb.preload(part[$], locator);
            locator++;
          end
          write_bucket(bucket, part, locators, next);
          if (next != 0) begin
            sd_model_audit_allow(next);
            chain_buckets++;
            bucket = next;
            overflow += 128;
          end
        end
      end
      note($sformatf("preloaded %0d home buckets with %0d chain buckets, %0d files, %0d of them preloaded",
                     1 << c.bucket_bits, chain_buckets, files_per_stream * SD_NUM_STREAMS, hit_count));

      for (int s = 0; s < SD_NUM_STREAMS; s++) foreach (plan[s][i]) env.source.send(s, plan[s][i]);
      env.end_checks();

      mean = watch.backlog_cycles > 0 ? real'(watch.backlog_reads) / real'(watch.backlog_cycles) : 0.0;
      for (int n = 0; n <= SD_PROBE_ENTRIES; n++)
        if (watch.backlog_histogram[n] > 0)
          histogram = {histogram, $sformatf(" %0d:%0d", n, watch.backlog_histogram[n])};
      note($sformatf("reads open in backlog cycles (reads:cycles)%s", histogram));
      note($sformatf("counters: %0d bucket reads, %0d chain reads, %0d spills, %0d NEW, %0d DUPLICATE, %0d merged",
                     env.counters[SD_CNT_BUCKET_READS], env.counters[SD_CNT_CHAIN_READS],
                     env.counters[SD_CNT_SPILLS], env.counters[SD_CNT_NEW],
                     env.counters[SD_CNT_DUPLICATE], env.counters[SD_CNT_MERGED]));
      note($sformatf("FIGURE inflight %0.1f (%0.3f) bucket reads open on average over %0d cycles with digests waiting for a read (target 16)",
                     mean, mean, watch.backlog_cycles));
      if (env.counters[SD_CNT_CHAIN_READS] * 2 < env.counters[SD_CNT_BUCKET_READS])
        fail("fewer than half of the bucket reads followed a chain");
      if (watch.backlog_cycles < 10000)
        fail($sformatf("only %0d cycles with digests waiting at the index", watch.backlog_cycles));
      if ($sformatf("%0.1f", mean) != "16.0")
        fail($sformatf("%0.3f bucket reads open while digests wait, target 16", mean));
      env.end_test();
    endtask

    // Sample the AXI ports once a cycle. A read counts from its AR handshake
    // through its RLAST, a write from its AW handshake through its B.
    task monitor_ports();
      longint reads = 0;
      longint writes = 0;
      longint read_sum = 0;
      longint write_sum = 0;
      monitor_start = -1;
      first_eight_cycle = -1;
      last_beat_cycle = -1;
      read_totals.delete();
      write_totals.delete();
      forever begin
        @(negedge vif.clk);
        if (monitor_start < 0) monitor_start = vif.cycle;
        if (vif.rst_n) begin
          if (vif.m_axi_arvalid && vif.m_axi_arready) reads++;
          if (vif.m_axi_awvalid && vif.m_axi_awready) writes++;
          if (vif.s_axis_tvalid && vif.s_axis_tready) last_beat_cycle = vif.cycle;
        end
        if (reads >= 8 && first_eight_cycle < 0) first_eight_cycle = vif.cycle;
        read_sum += reads;
        write_sum += writes;
        read_totals.push_back(read_sum);
        write_totals.push_back(write_sum);
        if (vif.rst_n && vif.m_axi_rvalid && vif.m_axi_rready && vif.m_axi_rlast) reads--;
        if (vif.rst_n && vif.m_axi_bvalid && vif.m_axi_bready) writes--;
      end
    endtask

    function real window_mean(ref longint totals[$], input longint start, input longint stop);
      longint earlier = totals[start-monitor_start-1];
      return real'(totals[stop-monitor_start] - earlier) / real'(stop - start + 1);
    endfunction

    // Tiny files that all miss, sent round robin over the first `streams`
    // streams. Every home bucket starts full with no overflow, and with 2^16
    // of them nearly every miss spills, because a second miss of a home is
    // rare and inserts into the bucket that the first one took. The ports do
    // not show whether a digest waits for its read, so only the reads and
    // writes in flight are measured.
    task inflight_spill(int streams);
      sd_cfg c = new();
      int files = scaled(700);
      int room;
      byte unsigned plan[$][];
      bit [SD_DIGEST_W-1:0] digests[$];
      bit seen[string];
      int misses[int];
      int news[int];
      int chain_errors[int];
      longint unsigned locator = 64'h5B11_0000_0000_0000;
      longint expect_new = 0;
      longint expect_chain_errors = 0;
      longint expect_spills = 0;
      longint expect_reads = 0;
      longint window_start;
      longint window_end;
      real reads_mean;
      real writes_mean;
      string tenths = "";
      string name = $sformatf("inflight_spill%0d", streams);

      c.bucket_bits = 16;
      c.chain_limit = 8;
      room = 3 * (c.chain_limit - 1);
      fixed_memory(300, 0);
      env.sink.ready_percent = 100;
      env.source.round_robin = 1;
      fork
        monitor_ports();
      join_none
      bring_up(c);

      // files of 1 to 40 bytes, every digest distinct
      for (int i = 0; i < files; i++) begin
        byte unsigned data[];
        bit [SD_DIGEST_W-1:0] digest;
        do begin
          fill_random(data, $urandom_range(40, 1));
          digest = sha256(data);
        end while (seen.exists(hex256(digest)));
        seen[hex256(digest)] = 1;
        plan.push_back(data);
        digests.push_back(digest);
      end

      // three entries in every home bucket
      for (int home = 0; home < (1 << c.bucket_bits); home++) begin
        bit [SD_DIGEST_W-1:0] entries[$];
        longint unsigned locators[$];
        while (entries.size() < 3) begin
          bit [SD_DIGEST_W-1:0] digest = digest_for_home(home);
          if (seen.exists(hex256(digest))) continue;
          seen[hex256(digest)] = 1;
          entries.push_back(digest);
          locators.push_back(locator);
          env.sb.preload(digest, locator);
          locator++;
        end
        write_bucket(env.cfg.index_base + 128 * longint'(home), entries, locators, 0);
      end

      // expected index results, from the bucket layout and CHAIN_LIMIT
      // The chain of a home holds 3 + k entries before its miss k (from 0),
      // so that miss reads 1 + ceil(k / 3) buckets until the chain is full.
      foreach (digests[i]) begin
        int home = home_index(digests[i]);
        misses[home] = misses.exists(home) ? misses[home] + 1 : 1;
      end
      foreach (misses[home]) begin
        int inserts = misses[home] < room ? misses[home] : room;
        for (int k = 0; k < misses[home]; k++) expect_reads += 1 + ((k < room ? k : room) + 2) / 3;
        expect_new += inserts;
        expect_chain_errors += misses[home] - inserts;
        expect_spills += (inserts + 2) / 3;
      end

      foreach (plan[i]) begin
        byte unsigned data[] = plan[i];
        env.source.send(i % streams, make_instance(data, sd_seg_policy::full()));
      end
      env.end_checks();

      // results per home bucket
      foreach (digests[i]) begin
        string key = hex256(digests[i]);
        int home = home_index(digests[i]);
        sd_index_entry entry;
        if (!env.sb.book.exists(key)) fail($sformatf("no record of digest %s", digest_text(digests[i])));
        entry = env.sb.book[key];
        if (entry.news + entry.chain_errors != 1)
          fail($sformatf("digest %s of home %0d: %0d NEW, %0d DUPLICATE, %0d CHAIN_ERROR, %0d other errors",
                         digest_text(digests[i]), home, entry.news, entry.duplicates,
                         entry.chain_errors, entry.read_errors + entry.write_errors));
        news[home] = (news.exists(home) ? news[home] : 0) + entry.news;
        chain_errors[home] = (chain_errors.exists(home) ? chain_errors[home] : 0) + entry.chain_errors;
      end
      foreach (misses[home]) begin
        int inserts = misses[home] < room ? misses[home] : room;
        if (news[home] != inserts || chain_errors[home] != misses[home] - inserts)
          fail($sformatf("home %0d with %0d misses: %0d NEW and %0d CHAIN_ERROR, expected %0d and %0d",
                         home, misses[home], news[home], chain_errors[home], inserts,
                         misses[home] - inserts));
      end
      if (env.sb.chunk_records != files || env.counters[SD_CNT_PROBES] != files ||
          env.counters[SD_CNT_NEW] != expect_new ||
          env.counters[SD_CNT_INDEX_ERRORS] != expect_chain_errors ||
          env.counters[SD_CNT_SPILLS] != expect_spills ||
          env.counters[SD_CNT_BUCKET_READS] != expect_reads ||
          env.counters[SD_CNT_CHAIN_READS] != expect_reads - files)
        fail($sformatf("%0d chunk records, %0d probes, %0d NEW, %0d errors, %0d spills, %0d bucket reads, %0d chain reads, expected %0d, %0d, %0d, %0d, %0d, %0d, %0d",
                       env.sb.chunk_records, env.counters[SD_CNT_PROBES], env.counters[SD_CNT_NEW],
                       env.counters[SD_CNT_INDEX_ERRORS], env.counters[SD_CNT_SPILLS],
                       env.counters[SD_CNT_BUCKET_READS], env.counters[SD_CNT_CHAIN_READS], files,
                       files, expect_new, expect_chain_errors, expect_spills, expect_reads,
                       expect_reads - files));
      if (env.counters[SD_CNT_FREE_EMPTY] != 0)
        fail($sformatf("%0d probes waited for the free list", env.counters[SD_CNT_FREE_EMPTY]));

      // from 2,000 cycles after eight reads were first outstanding to the last input beat
      if (first_eight_cycle < 0) fail("eight bucket reads were never outstanding");
      window_start = first_eight_cycle + 2000;
      window_end = last_beat_cycle;
      if (window_start > window_end)
        fail($sformatf("no window: eight reads first outstanding at cycle %0d, last input beat at %0d",
                       first_eight_cycle, window_end));
      reads_mean = window_mean(read_totals, window_start, window_end);
      writes_mean = window_mean(write_totals, window_start, window_end);
      for (int part = 0; part < 10; part++) begin
        longint length = (window_end - window_start + 1) / 10;
        longint start = window_start + part * length;
        tenths = {tenths, $sformatf(" %0.1f", window_mean(read_totals, start, start + length - 1))};
      end
      note($sformatf("%0d files on %0d streams, %0d NEW (%0d spills), %0d CHAIN_ERROR, %0d bucket reads",
                     files, streams, expect_new, expect_spills, expect_chain_errors, expect_reads));
      note($sformatf("window: cycles %0d to %0d, eight reads first outstanding at %0d, run ended at %0d",
                     window_start, window_end, first_eight_cycle, vif.cycle));
      note($sformatf("bucket reads in flight by tenths of the window:%s", tenths));
      note($sformatf("FIGURE %s %0.1f (%0.3f) bucket reads and %0.2f writes in flight on average over %0d cycles (no target)",
                     name, reads_mean, reads_mean, writes_mean, window_end - window_start + 1));
      env.end_test();
    endtask

    // One stream runs well below the loop's byte a cycle, so its ring is
    // what holds the input back. When a chunk's predecessor finishes, the
    // release jumps to the chunk's own read position and the ring refills at
    // the loop's rate for about 8 KiB, so only chunks of 14 KiB and more are
    // cut with the ring full. Every cut is checked for that: the last 1 KiB
    // before it came in at under 0.75 bytes per cycle, so the ring was full
    // when the cut was made and the younger chunk started in a second slot
    // behind unread bytes of the older one.
    task ring_full_cut();
      sd_cfg c = new();
      int s = $urandom_range(SD_NUM_STREAMS - 2, 0);
      int checked = 0;
      real fastest = 0.0;
      longint unsigned fast_cut = 0;
      string rates = "";
      c.min_size = 14336;
      c.avg_size = 16384;
      c.max_size = 24576;
      c.mask_strict = random_mask(14, 62, 40);
      c.mask_loose = random_mask(12, 62, 40);
      c.exact_index = 1;
      fixed_memory(100, 1);
      env.sb.keep_log = 1;
      watch.log_beats = 1;
      bring_up(c);
      begin
        byte unsigned data[];
        fill_random(data, scaled(128 * 1024));
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
      end
      env.end_checks();

      foreach (env.sb.received[s][i]) begin
        sd_record r = env.sb.received[s][i];
        longint unsigned cut = r.offset + r.length;
        int first = -1;
        int last = -1;
        real rate;
        if (r.kind != SD_KIND_CHUNK || r.reason == SD_REASON_END || cut < 8192) continue;
        foreach (watch.beat_end[s][b]) begin
          if (first < 0 && watch.beat_end[s][b] >= cut - 1024) first = b;
          if (last < 0 && watch.beat_end[s][b] >= cut) last = b;
        end
        rate = real'(watch.beat_end[s][last] - watch.beat_end[s][first]) /
               real'(watch.beat_cycle[s][last] - watch.beat_cycle[s][first]);
        rates = {rates, $sformatf(" %0d:%0.3f", cut, rate)};
        if (rate > fastest) begin
          fastest = rate;
          fast_cut = cut;
        end
        checked++;
      end
      note($sformatf("input rate in the 1 KiB before each cut (offset:rate):%s", rates));
      if (fastest > 0.75)
        fail($sformatf("cut at offset %0d: the 1 KiB before it came in at %0.3f bytes per cycle, the ring was not full",
                       fast_cut, fastest));
      note($sformatf("%0d cuts made with the ring full, %0.3f bytes per cycle overall", checked,
                     watch.busy_rate()));
      if (checked < 5) fail($sformatf("only %0d cuts past the first 8 KiB", checked));
      env.end_test();
    endtask

    // All chunks are L bytes with L odd modulo 16, so on every stream the
    // chunk starts walk through all sixteen byte offsets of a ring word. The
    // index answers after 8000 cycles, so finished digests hold the slots,
    // the rings fill up behind them and the port stalls.
    task ring_offsets();
      sd_cfg c = new();
      int length = 2048 + 16 * $urandom_range(3, 0) + 2 * $urandom_range(7, 0) + 1;
      int upper_half = 0;
      c.min_size = length;
      c.avg_size = length;
      c.max_size = length;
      c.mask_strict = random_mask(14, 62, 40);
      c.mask_loose = random_mask(14, 62, 40);
      fixed_memory(8000, 0);
      env.sink.ready_percent = 25;
      env.source.max_burst = 1;
      env.sb.keep_log = 1;
      env.watchdog_cycles = 200000;
      bring_up(c);
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        byte unsigned data[];
        fill_random(data, length * (16 + s % 3) + $urandom_range(length - 1, 0));
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
      end
      env.end_checks();

      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        bit [15:0] offsets = 0;
        foreach (env.sb.received[s][i])
          if (env.sb.received[s][i].kind == SD_KIND_CHUNK) begin
            offsets[env.sb.received[s][i].offset%16] = 1'b1;
            if (env.sb.received[s][i].offset % 16 >= 8) upper_half++;
          end
        if (offsets != 16'hFFFF)
          fail($sformatf("stream %0d started chunks only at word offsets %04h", s, offsets));
      end
      note($sformatf("chunks of %0d bytes, %0d of them starting in the upper half of a ring word, %0.3f bytes per cycle overall",
                     length, upper_half, watch.busy_rate()));
      note($sformatf("port stalled in %0d of %0d cycles", watch.stall_cycles,
                     watch.last_in_cycle - watch.first_in_cycle + 1));
      if (watch.stall_cycles * 4 < watch.last_in_cycle - watch.first_in_cycle)
        fail("the port stalled in less than a quarter of the cycles, the rings were not kept full");
      env.end_test();
    endtask

    // Every stream alternates a long file with a run of tiny files. Memory
    // answers after 500 to 1500 cycles, so finished digests hold the slots
    // and the tiny files close long before a slot is free.
    task tiny_files();
      sd_cfg c = new();
      int tiny = 0;
      int sizes[$] = '{0, 1, 100, 300};
      c.min_size = 2048;
      c.avg_size = 4096;
      c.max_size = 16384;
      c.mask_strict = random_mask(12, 62, 40);
      c.mask_loose = random_mask(10, 62, 40);
      env.mem.in_order = 0;
      env.mem.read_latency_min = 500;
      env.mem.read_latency_max = 1500;
      env.mem.write_latency_min = 500;
      env.mem.write_latency_max = 1500;
      env.source.max_burst = 8;
      bring_up(c);
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        for (int round = 0; round < 2; round++) begin
          byte unsigned data[];
          fill_random(data, scaled($urandom_range(24 * 1024, 12 * 1024)));
          env.source.send(s, make_instance(data, sd_seg_policy::random_policy()));
          for (int i = 0; i < scaled(24); i++) begin
            int size = i < sizes.size() ? sizes[i] : $urandom_range(400, 0);
            fill_random(data, size);
            env.source.send(s, make_instance(data, sd_seg_policy::random_policy()));
            tiny++;
          end
        end
      env.end_checks();
      note($sformatf("%0d tiny files on %0d streams, %0d END records", tiny, SD_NUM_STREAMS,
                     env.sb.end_records));
      if (env.sb.end_records < tiny) fail("fewer END records than files");
      env.end_test();
    endtask

    // Files of 0 to 327 bytes whose final beats hold every length from 0 to 8
    task small_files();
      sd_cfg c = new();
      int s = $urandom_range(SD_NUM_STREAMS - 2, 0);
      int files = scaled(600);
      string lengths = "";
      c.min_size = 2048;
      c.avg_size = 4096;
      c.max_size = 8192;
      c.mask_strict = random_mask(12, 62, 40);
      c.mask_loose = random_mask(10, 62, 40);
      c.exact_index = 1;
      fixed_memory(100, 1);
      bring_up(c);
      for (int i = 0; i < files; i++) begin
        byte unsigned data[];
        sd_seg_policy policy = chance(25) ? sd_seg_policy::random_policy() : sd_seg_policy::full();
        if (chance(50)) policy.empty_last_percent = 100;
        fill_random(data, 8 * $urandom_range(40, 0) + i % 8);
        env.source.send(s, make_instance(data, policy));
      end
      env.end_checks();
      for (int f = 0; f <= 8; f++) lengths = {lengths, $sformatf(" %0d", env.sb.final_beat_length[f])};
      note($sformatf("%0d files on stream %0d, final beats of 0 to 8 bytes:%s", files, s, lengths));
      for (int f = 0; f <= 8; f++)
        if (env.sb.final_beat_length[f] < files / 40)
          fail($sformatf("only %0d final beats of %0d bytes", env.sb.final_beat_length[f], f));
      env.end_test();
    endtask
  endclass

endpackage

// The probe reads the SHA-256 bank inside the design, which a netlist does not
// keep, so a netlist build leaves it out and runs no performance test.
`ifndef SD_NETLIST

// Samples the slots, the digest handshake and the ports for the tests above
module sd_perf_probe;

  import sd_perf_tests_pkg::*;

  always @(negedge sd_tb_top.clk) begin
    if (watch != null) begin
      if (!sd_tb_top.tb.rst_n) watch.reset_state();
      else
        watch.sample(
            sd_tb_top.tb.cycle, sd_tb_top.dut.u_sha_bank.dsp_blk_valid,
            sd_tb_top.dut.u_sha_bank.dsp_blk_slot, sd_tb_top.dut.u_sha_bank.dsp_blk_first,
            sd_tb_top.dut.u_sha_bank.dsp_blk_tag, sd_tb_top.dut.u_sha_bank.dsp_slot_kill,
            sd_tb_top.dut.u_sha_bank.sha_blk_start, sd_tb_top.dut.u_sha_bank.sha_dig_valid,
            sd_tb_top.dut.u_sha_bank.idx_dig_ready, sd_tb_top.dut.u_sha_bank.sha_dig_tag,
            sd_tb_top.dut.u_sha_bank.sha_dig_data,
            sd_tb_top.tb.m_axi_arvalid && sd_tb_top.tb.m_axi_arready,
            sd_tb_top.tb.m_axi_rvalid && sd_tb_top.tb.m_axi_rready && sd_tb_top.tb.m_axi_rlast,
            sd_tb_top.tb.s_axis_tvalid && sd_tb_top.tb.s_axis_tready,
            sd_tb_top.tb.s_axis_tvalid && !sd_tb_top.tb.s_axis_tready, sd_tb_top.tb.s_axis_tid,
            sd_tb_top.tb.s_axis_tkeep, sd_tb_top.tb.s_axis_tlast,
            sd_tb_top.tb.m_axis_tvalid && sd_tb_top.tb.m_axis_tready, sd_tb_top.tb.m_axis_tdata,
            sd_tb_top.tb.m_axis_tlast,
            |(sd_tb_top.dut.u_index.probe_read_request & ~sd_tb_top.dut.u_index.read_issue));
    end
  end

endmodule

bind sd_tb_top sd_perf_probe u_sd_perf_probe ();

`endif
