// Index memory tests of sd_top

`timescale 1ns / 1ps

package sd_memory_tests_pkg;

  import sd_tb_pkg::*;
  import sd_top_tests_pkg::*;

  `include "sd_params.vh"
  `include "sd_regs.vh"

  typedef bit [255:0] sd_digest_list_t[$];

  class sd_memory_tests;
    sd_vif_t         vif;
    sd_top_tests     top;
    sd_env           env;
    longint unsigned soft_locator;
    bit              phases_done;

    function new(sd_vif_t vif);
      this.vif = vif;
    endfunction

    function bit has(string name);
      case (name)
        "mem_reorder", "mem_stall", "mem_beat_errors", "mem_software_index", "mem_merge_write",
            "mem_address_wrap", "mem_aw_with_w":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // The bench is built here, because every hook object is created before
    // the test is chosen.
    task run(string name);
      top = new(vif);
      env = top.env;
      case (name)
        "mem_reorder":        mem_reorder();
        "mem_stall":          mem_stall();
        "mem_beat_errors":    mem_beat_errors();
        "mem_software_index": mem_software_index();
        "mem_merge_write":    mem_merge_write();
        "mem_address_wrap":   mem_address_wrap();
        "mem_aw_with_w":      mem_aw_with_w();
        default:              fail({"unknown test ", name});
      endcase
    endtask

    // Memory set-ups

    function void reorder_memory(int read_min, int read_max, int write_min, int write_max);
      env.mem.in_order = 0;
      env.mem.interleave_reads = 1;
      env.mem.interleave_switch = 1;
      env.mem.read_latency_min = read_min;
      env.mem.read_latency_max = read_max;
      env.mem.write_latency_min = write_min;
      env.mem.write_latency_max = write_max;
      env.mem.ar_ready_percent = 100;
      env.mem.aw_ready_percent = 100;
      env.mem.w_ready_percent = 100;
      env.mem.r_valid_percent = $urandom_range(100, 60);
      env.mem.b_valid_percent = $urandom_range(100, 60);
    endfunction

    function void memory_summary();
      note($sformatf("memory: %0d reads, %0d writes, %0d interleaved beats, %0d reads and %0d responses out of order, up to %0d reads and %0d writes outstanding",
                     env.mem.read_bursts, env.mem.write_bursts, env.mem.interleaved_beats,
                     env.mem.reordered_reads, env.mem.reordered_responses,
                     env.mem.max_reads_outstanding, env.mem.max_writes_outstanding));
      note($sformatf("memory: longest waits AR %0d, AW %0d, W %0d, R %0d, B %0d cycles",
                     env.mem.stall_longest[0], env.mem.stall_longest[1], env.mem.stall_longest[2],
                     env.mem.stall_longest[3], env.mem.stall_longest[4]));
    endfunction

    // Software writes to the index go to both images.
    function void write_word(longint unsigned addr, longint unsigned value);
      env.mem.write64(addr, value);
      sd_model_mem_write64(addr, value);
    endfunction

    function void put_bucket(longint unsigned addr, sd_digest_list_t digests,
                             longint unsigned locators[$], longint unsigned next);
      for (int e = 0; e < 3; e++) begin
        for (int w = 0; w < 4; w++)
          write_word(addr + 32 * e + 8 * w, e < digests.size() ? digests[e][64*w+:64] : 0);
        write_word(addr + 96 + 8 * e, e < digests.size() ? locators[e] : 0);
      end
      write_word(addr + 120, next | 64'(digests.size()));
    endfunction

    function void set_next(longint unsigned addr, longint unsigned next);
      longint unsigned control = env.mem.read64(addr + 120);
      write_word(addr + 120, (control & 64'h3) | next);
    endfunction

    function bit [255:0] foreign_digest(int home_index);
      bit [255:0] digest = {random64(), random64(), random64(), random64()};
      digest[7:6] = 2'(home_index);
      return digest;
    endfunction

    // Home bucket and the buckets linked from it, each once
    function void chain_of(bit [255:0] digest, ref longint unsigned chain[$]);
      longint unsigned bucket = env.sb.home_bucket(digest);
      bit seen[longint unsigned];
      chain.delete();
      while (!seen.exists(bucket) && chain.size() < 300) begin
        chain.push_back(bucket);
        seen[bucket] = 1;
        bucket = env.mem.read64(bucket + 120) & 64'h0000_FFFF_FFFF_FF80;
        if (bucket == 0) break;
      end
    endfunction

    // Ready patterns in turn: every channel toggling, long stretches low,
    // then a different pattern per channel.
    task ready_phases(int phase_cycles);
      int phase = 0;
      while (!phases_done) begin
        for (int c = 0; c < 5; c++)
          case (phase % 3)
            0: env.mem.ready_mode[c] = READY_TOGGLE;
            1: env.mem.ready_mode[c] = READY_STRETCH;
            default: env.mem.ready_mode[c] = sd_ready_mode_e'($urandom_range(2, 0));
          endcase
        repeat (phase_cycles) @(posedge vif.clk);
        phase++;
      end
    endtask

    // Files shorter than MIN_SIZE on streams 8 to 15, one chunk each, so many
    // digests reach the index close together.
    task tiny_files(int per_stream);
      for (int s = 8; s < SD_NUM_STREAMS; s++)
        for (int i = 0; i < per_stream; i++) begin
          byte unsigned data[];
          top.fill_random(data, $urandom_range(1500, 1));
          env.source.send(s, top.make_instance(data, sd_seg_policy::random_policy()));
        end
    endtask

    // Tests

    // Reads of different IDs return in any order with their beats
    // interleaved, and every read and write takes 1 to 1,000 cycles.
    task mem_reorder();
      sd_cfg c = new();
      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(5, 3);
      c.chain_limit = 32;
      reorder_memory(1, 1000, 1, 1000);
      top.random_backpressure();
      env.source.max_burst = chance(50) ? 1 : 8;
      top.bring_up(c);
      top.multi_traffic(top.scaled(320 * 1024), 2);
      tiny_files(top.scaled(40));
      env.end_checks();
      memory_summary();
      if (env.mem.interleaved_beats == 0) fail("no read beats of two IDs interleaved");
      if (env.mem.reordered_reads == 0) fail("no read completed ahead of an older one");
      if (env.mem.reordered_responses == 0) fail("no write response returned ahead of an older one");
      if (env.mem.max_reads_outstanding < 8)
        fail($sformatf("only %0d reads outstanding at most", env.mem.max_reads_outstanding));
      env.end_test();
    endtask

    // ARREADY, AWREADY, WREADY, RVALID and BVALID toggle every cycle or stay
    // low for up to 1,000 cycles, WREADY does not wait for the AW, and write
    // responses come 500 to 1,500 cycles after the data.
    task mem_stall();
      sd_cfg c = new();
      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(4, 2);
      c.chain_limit = 32;
      reorder_memory(10, 100, 500, 1500);
      env.mem.stretch_low_max = 1000;
      env.mem.stretch_high_max = 20;
      env.mem.w_before_aw = 1;
      top.random_backpressure();
      env.source.max_burst = 8;
      top.bring_up(c);
      phases_done = 0;
      fork
        ready_phases(15000);
      join_none
      top.multi_traffic(top.scaled(400 * 1024), 2);
      env.wait_drained();
      phases_done = 1;
      env.end_checks();
      memory_summary();
      note($sformatf("%0d W beats taken before their AW", env.mem.early_w_beats));
      for (int ch = 0; ch < 5; ch++)
        if (env.mem.stall_longest[ch] < 300)
          fail($sformatf("channel %0d of AR, AW, W, R and B never waited 300 cycles", ch));
      env.end_test();
    endtask

    // SLVERR or DECERR on the first, a middle or the last beat of a read,
    // and on inserts, new buckets and links, while other probes are in flight.
    // Every error result must be explained by an error the memory returned,
    // and every error the memory returned must show in a result.
    task mem_beat_errors();
      sd_cfg c = new();
      bit [31:0] status;
      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(3, 2);
      c.chain_limit = 32;
      top.busy_memory();
      env.mem.interleave_reads = 1;
      env.mem.read_error_permille = 100;
      env.mem.write_error_permille = 150;
      env.mem.read_error_beat = ERROR_BEAT_EDGES;
      env.mem.decode_errors = 1;
      env.mem.error_drops_write = chance(50);
      env.mem.w_before_aw = chance(50);
      top.random_backpressure();
      env.source.max_burst = 8;
      env.sb.keep_log = 1;
      top.bring_up(c);
      top.multi_traffic(top.scaled(240 * 1024), 2);
      tiny_files(top.scaled(16));
      env.wait_drained();
      env.wait_idle();

      env.apb.read_ok(SD_REG_IRQ_STATUS, status);
      if (!status[SD_IRQ_INDEX_ERROR] || !vif.irq)
        fail($sformatf("IRQ_STATUS %08h, irq %0d after index errors", status, vif.irq));
      env.apb.write_ok(SD_REG_IRQ_STATUS, status);
      env.irq_checks = 0;
      error_checks();
      env.finish();
    endtask

    function void error_checks();
      int              explained[longint unsigned];
      bit              reported [longint unsigned];
      longint unsigned chain    [$];
      int              read_records = 0;
      int              write_records = 0;
      int              middle = 0;
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        for (int i = 0; i < env.sb.received[s].size(); i++) begin
          sd_record r = env.sb.received[s][i];
          if (r.kind != SD_KIND_CHUNK) continue;
          if (r.result == SD_RESULT_READ_ERROR) begin
            bit found = 0;
            read_records++;
            chain_of(r.digest, chain);
            foreach (chain[k])
              if (env.mem.read_error_buckets.exists(chain[k])) begin
                found = 1;
                if (explained.exists(chain[k])) explained[chain[k]]++;
                else explained[chain[k]] = 1;
              end
            if (!found) fail({"READ_ERROR without a read error on the chain, ", r.describe()});
          end
          if (r.result == SD_RESULT_WRITE_ERROR) begin
            write_records++;
            if (!env.mem.write_error_locators.exists(r.locator))
              fail({"WRITE_ERROR with a locator whose writes all succeeded, ", r.describe()});
            reported[r.locator] = 1;
          end
        end
      foreach (env.mem.read_error_buckets[bucket])
        if (!explained.exists(bucket) || explained[bucket] < env.mem.read_error_buckets[bucket])
          fail($sformatf("%0d read errors on bucket %012h, %0d READ_ERROR records of its chain",
                         env.mem.read_error_buckets[bucket], bucket,
                         explained.exists(bucket) ? explained[bucket] : 0));
      foreach (env.mem.write_error_locators[locator])
        if (!reported.exists(locator))
          fail($sformatf("a write of the insert with locator %016h failed, no WRITE_ERROR reported", locator));

      for (int b = 1; b < 7; b++) middle += env.mem.read_error_positions[b];
      note($sformatf("read errors on the first beat %0d, a middle beat %0d, the last beat %0d, %0d DECERR; write errors on inserts %0d, new buckets %0d, links %0d; %0d READ_ERROR and %0d WRITE_ERROR records",
                     env.mem.read_error_positions[0], middle, env.mem.read_error_positions[7],
                     env.mem.decode_error_count, env.mem.insert_errors, env.mem.bucket_errors,
                     env.mem.link_errors, read_records, write_records));
      if (env.mem.read_error_positions[0] == 0 || middle == 0 || env.mem.read_error_positions[7] == 0)
        fail("read errors did not land on the first, a middle and the last beat");
      if (env.mem.insert_errors == 0 || env.mem.bucket_errors + env.mem.link_errors == 0)
        fail("write errors did not land on both an insert and a spill");
      if (env.mem.decode_error_count == 0) fail("no DECERR returned");
    endfunction

    // Index content that software can leave: a bucket linked to itself, a
    // link back to the home bucket from a bucket that is not full, a chain
    // longer than CHAIN_LIMIT, and a chain of exactly CHAIN_LIMIT buckets
    // with one free entry. The model walks the same image, and the probes of
    // one stream are checked against it in order.
    task mem_software_index();
      sd_cfg c = new();
      byte unsigned data[];
      byte unsigned more[];
      sd_record list[$];
      bit [255:0] real_digests[4][$];
      longint unsigned home[4];
      longint unsigned spare;
      longint unsigned chain2[$];
      longint unsigned chain3[$];
      longint unsigned a1;
      int limit;
      int s = $urandom_range(14, 0);
      int soft_duplicates = 0;

      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = 2;
      c.chain_limit = $urandom_range(4, 2);
      c.exact_index = 1;
      top.ordered_memory();
      top.random_backpressure();
      top.bring_up(c);
      limit = c.chain_limit;
      soft_locator = 64'hFEED_0000_0000_0000 | (longint'($urandom) << 16);

      // data with at least three different chunks in every home bucket
      top.fill_with_repeats(data, top.scaled(96 * 1024));
      for (int round = 0; round < 12; round++) begin
        bit seen[string];
        int fewest = 1000;
        top.model_chunks(data, list);
        foreach (real_digests[h]) real_digests[h].delete();
        foreach (list[i])
          if (!seen.exists(hex256(list[i].digest))) begin
            int h = int'((env.sb.home_bucket(list[i].digest) - c.index_base) >> 7);
            seen[hex256(list[i].digest)] = 1;
            real_digests[h].push_back(list[i].digest);
          end
        foreach (real_digests[h]) if (real_digests[h].size() < fewest) fewest = real_digests[h].size();
        if (fewest >= 3) break;
        if (round == 11) fail("no data found with three chunks in every home bucket");
        top.fill_random(more, 16384);
        data = {data, more};
      end
      foreach (home[h]) home[h] = c.index_base + 128 * h;
      spare = c.index_base + 4 * 128;

      // home 0 links to itself, its first entry is a chunk of the stream
      build_bucket(home[0], entries(0, 3, real_digests[0][0], 0), home[0], 1);

      // home 1 links to a bucket with two entries that links back to home 1
      a1 = take_spare(spare);
      build_bucket(home[1], entries(1, 3, 0, -1), a1, 1);
      build_bucket(a1, entries(1, 2, real_digests[1][0], 0), home[1], 1);

      // home 2 has one bucket past the limit, with a chunk of the stream in
      // the last bucket within the limit and one in the bucket past it
      chain2.push_back(home[2]);
      for (int k = 0; k < limit; k++) chain2.push_back(take_spare(spare));
      foreach (chain2[k]) begin
        sd_digest_list_t digests;
        if (k == limit - 1) digests = entries(2, 3, real_digests[2][0], 1);
        else if (k == limit) digests = entries(2, 3, real_digests[2][1], 2);
        else digests = entries(2, 3, 0, -1);
        build_bucket(chain2[k], digests, k < limit ? chain2[k+1] : 0, k < limit);
      end

      // home 3 is exactly CHAIN_LIMIT buckets long with one free entry left
      chain3.push_back(home[3]);
      for (int k = 1; k < limit; k++) chain3.push_back(take_spare(spare));
      foreach (chain3[k]) begin
        sd_digest_list_t digests;
        if (k < limit - 1) digests = entries(3, 3, 0, -1);
        else digests = entries(3, 2, real_digests[3][0], 1);
        build_bucket(chain3[k], digests, k < limit - 1 ? chain3[k+1] : 0, 1);
      end
      note($sformatf("CHAIN_LIMIT %0d, distinct chunks per home bucket %0d %0d %0d %0d", limit,
                     real_digests[0].size(), real_digests[1].size(), real_digests[2].size(),
                     real_digests[3].size()));

      env.sb.keep_log = 1;
      env.source.send(s, top.make_instance(data, sd_seg_policy::mixed()));
      env.wait_drained();
      for (int i = 0; i < env.sb.received[s].size(); i++) begin
        sd_record r = env.sb.received[s][i];
        if (r.kind == SD_KIND_CHUNK && r.result == SD_RESULT_DUPLICATE && r.locator >> 48 == 16'hFEED)
          soft_duplicates++;
      end
      note($sformatf("%0d chain errors, %0d duplicates of entries software wrote, %0d new",
                     env.sb.chain_error_records, soft_duplicates, env.sb.new_records));
      if (env.sb.chain_error_records == 0) fail("no CHAIN_ERROR");
      if (soft_duplicates < 4) fail("fewer than four chunks found in entries software wrote");
      if (env.sb.new_records == 0) fail("no insert into the chain with a free entry");

      // software repairs the image, so the audit sees a well-formed index
      set_next(home[0], 0);
      set_next(a1, 0);
      set_next(chain2[limit-1], 0);
      env.finish();
    endtask

    // Digests of one home bucket that the stream never sends, with one chunk
    // of the stream as entry "at" when that is not negative
    function sd_digest_list_t entries(int home_index, int count, bit [255:0] chunk, int at);
      sd_digest_list_t digests;
      for (int e = 0; e < count; e++) digests.push_back(e == at ? chunk : foreign_digest(home_index));
      return digests;
    endfunction

    function longint unsigned take_spare(ref longint unsigned spare);
      longint unsigned addr = spare;
      spare += 128;
      sd_model_audit_allow(addr);
      return addr;
    endfunction

    // A bucket written by software. Its entries join the book of the index
    // when they stay reachable after the repair at the end of the test.
    function void build_bucket(longint unsigned addr, sd_digest_list_t digests, longint unsigned next,
                               bit reachable);
      longint unsigned locators[$];
      foreach (digests[e]) begin
        locators.push_back(soft_locator);
        if (reachable) env.sb.preload(digests[e], soft_locator);
        env.sb.model_locator_map[soft_locator] = soft_locator;
        env.sb.mapped_locators[soft_locator] = 1;
        soft_locator++;
      end
      put_bucket(addr, digests, locators, next);
    endfunction

    // Several streams carry the same data a few hundred cycles apart, while
    // reads take a few cycles and write responses over 800, so the later
    // copies of a chunk meet its insert or spill with the write in flight.
    task mem_merge_write();
      sd_cfg c = new();
      int streams[$];
      int distinct = 0;
      byte unsigned kept[];
      sd_record first[$];
      sd_record again[$];
      top.small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(2, 1);
      c.chain_limit = 64;
      reorder_memory(2, 20, 800, 1500);
      env.mem.r_valid_percent = 100;
      env.mem.b_valid_percent = 100;
      env.sink.ready_percent = 100;
      env.sb.keep_log = 1;
      top.bring_up(c);
      for (int s = 0; s < SD_NUM_STREAMS; s++) streams.push_back(s);
      streams.shuffle();

      for (int round = 0; round < 2; round++) begin
        byte unsigned data[];
        sd_record chunks[$];
        top.fill_random(data, top.scaled($urandom_range(40 * 1024, 24 * 1024)));
        if (round == 0) kept = data;
        for (int k = 0; k < 6; k++) begin
          env.source.send(streams[6*round+k], top.make_instance(data, sd_seg_policy::full()));
          repeat ($urandom_range(300, 100)) @(posedge vif.clk);
        end
        env.wait_drained();
        top.chunks_since(streams[6*round], 0, chunks);
        distinct += chunks.size();
      end

      // a copy sent after every write is done makes its own lookups
      env.wait_idle();
      top.chunks_since(streams[0], 0, first);
      env.source.send(streams[12], top.make_instance(kept, sd_seg_policy::random_policy()));
      env.wait_drained();
      top.chunks_since(streams[12], 0, again);
      top.check_replay(first, again, $sformatf("late copy on stream %0d", streams[12]));

      env.end_checks();
      memory_summary();
      note($sformatf("%0d distinct chunks, %0d merged", distinct, env.counters[SD_CNT_MERGED]));
      if (env.counters[SD_CNT_MERGED] < distinct)
        fail($sformatf("only %0d digests merged for %0d distinct chunks sent six times",
                       env.counters[SD_CNT_MERGED], distinct));
      env.end_test();
    endtask

    // INDEX_BASE just below 2^48, so the upper half of the home buckets wraps
    // to the bottom of the address space and one of them sits at address 0.
    task mem_address_wrap();
      sd_cfg c = new();
      byte unsigned data[];
      int s = $urandom_range(15, 0);
      int wrapped = 0;
      int unwrapped = 0;
      int at_zero = 0;
      bit refused;
      top.small_chunks(c);
      c.bucket_bits = $urandom_range(4, 2);
      c.index_base = (64'h0001_0000_0000_0000 - 128 * ((1 << c.bucket_bits) / 2)) & 64'h0000_FFFF_FFFF_FFFF;
      c.locator_next = random64() >> 2;
      c.chain_limit = 8;
      c.exact_index = 1;
      c.free_initial = 0;
      c.free_refill = 0;
      top.ordered_memory();
      top.random_backpressure();
      env.sb.keep_log = 1;
      top.bring_up(c);

      // free buckets low in memory, clear of the wrapped home buckets
      env.next_free = 64'h0000_0400_0000 + 128 * $urandom_range(1000, 0);
      for (int i = 0; i < SD_FREE_DEPTH; i++) begin
        env.push_free(refused);
        if (refused) fail($sformatf("FREE_PUSH of %012h refused", env.next_free));
      end
      c.free_refill = 1;

      top.fill_with_repeats(data, top.scaled(128 * 1024));
      env.source.send(s, top.make_instance(data, sd_seg_policy::mixed()));
      env.wait_drained();
      for (int i = 0; i < env.sb.received[s].size(); i++) begin
        sd_record r = env.sb.received[s][i];
        longint unsigned bucket;
        if (r.kind != SD_KIND_CHUNK) continue;
        bucket = env.sb.home_bucket(r.digest);
        if (bucket < c.index_base) wrapped++;
        else unwrapped++;
        if (bucket == 0) at_zero++;
      end
      note($sformatf("%0d chunks in wrapped home buckets, %0d below 2^48, %0d in the bucket at address 0",
                     wrapped, unwrapped, at_zero));
      if (wrapped == 0 || unwrapped == 0) fail("the chunks did not reach home buckets on both sides of the wrap");
      env.finish();
    endtask

    // The memory raises AWREADY only in a cycle in which AWVALID and WVALID
    // are both high, and WREADY only for a burst whose AW it has taken. A
    // master that holds W back until AWREADY hangs at its first insert, and
    // the watchdog ends the run. First one short instance, then eight
    // streams with spills while the memory also stalls and reorders.
    task mem_aw_with_w();
      sd_cfg c = new();
      byte unsigned data[];
      int streams[$];
      c.min_size = 2048;
      c.avg_size = 2048;
      c.max_size = 4096;
      c.mask_strict = 64'h0000_0000_000F_0000;
      c.mask_loose = 64'h0000_0000_000F_0000;
      c.randomize_index();
      c.bucket_bits = $urandom_range(3, 2);
      c.chain_limit = 32;
      env.mem.aw_waits_for_w = 1;
      top.bring_up(c);

      // one instance on stream 0 into an empty index
      top.fill_random(data, 2100);
      env.source.send(0, top.make_instance(data, sd_seg_policy::full()));
      env.wait_drained();
      note($sformatf("first instance: %0d records, %0d writes", env.sb.chunk_records, env.mem.write_bursts));
      if (env.mem.write_bursts == 0) fail("no index write for the first instance");

      // eight streams of random data
      top.busy_memory();
      top.random_backpressure();
      for (int s = 0; s < SD_NUM_STREAMS; s++) streams.push_back(s);
      streams.shuffle();
      for (int k = 0; k < 8; k++) begin
        top.fill_random(data, top.scaled($urandom_range(48 * 1024, 16 * 1024)));
        env.source.send(streams[k], top.make_instance(data, sd_seg_policy::random_policy()));
      end
      env.end_checks();
      memory_summary();
      note($sformatf("%0d writes, %0d of them links, %0d cycles of AWVALID waiting for WVALID",
                     env.mem.write_bursts, env.mem.link_writes, env.mem.aw_waits_on_w));
      if (env.mem.link_writes == 0) fail("no spill, so no link write met the memory");
      env.end_test();
    endtask
  endclass

endpackage
