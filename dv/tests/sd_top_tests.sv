// End-to-end tests of sd_top

`timescale 1ns / 1ps

package sd_top_tests_pkg;

  import sd_tb_pkg::*;

  `include "sd_params.vh"
  `include "sd_regs.vh"
  `include "sd_bucket.vh"

  class sd_top_tests;
    sd_vif_t vif;
    sd_env   env;
    int      scale = 100;  // percent of the default data sizes
    int      aborts_behind_two_chunks;

    function new(sd_vif_t vif);
      this.vif = vif;
      env = new(vif);
      void'($value$plusargs("scale=%d", scale));
    endfunction

    task run(string name);
      case (name)
        "single_random": single_random();
        "segmentation":  segmentation();
        "cut_edges":     cut_edges();
        "max_match":     max_match();
        "final_lengths": final_lengths();
        "second_pass":   second_pass();
        "multi_stream":  multi_stream();
        "index_errors":  index_errors();
        "index_chain":   index_chain();
        "free_empty":    free_empty();
        "collide":       collide();
        "reset_mid":     reset_mid();
        "aborts":        aborts();
        "abort_edge":    abort_edge();
        default:         fail({"unknown test ", name});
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

    // Random data in which about a third of the pieces repeat earlier ones,
    // so the chunker resynchronizes and the index sees duplicates.
    function void fill_with_repeats(ref byte unsigned data[], input int size);
      byte unsigned piece[];
      int at = 0;
      data = new[size];
      while (at < size) begin
        int length = $urandom_range(24576, 2048);
        if (at + length > size) length = size - at;
        if (at > 16384 && chance(35)) begin
          int from = $urandom_range(at - length > 0 ? at - length : 0, 0);
          for (int i = 0; i < length; i++) data[at+i] = data[from+i];
        end else begin
          fill_random(piece, length);
          for (int i = 0; i < length; i++) data[at+i] = piece[i];
        end
        at += length;
      end
    endfunction

    function sd_instance make_instance(ref byte unsigned data[], input sd_seg_policy policy,
                                       input bit last = 1);
      sd_instance item = new();
      item.data = data;
      item.policy = policy;
      item.last = last;
      return item;
    endfunction

    // Configuration

    // Sizes and masks that give chunks of a few KiB, so every test sees many cuts.
    function void small_chunks(sd_cfg c);
      c.min_size = 2048;
      c.avg_size = 2048 * $urandom_range(3, 1);
      c.max_size = c.avg_size + 1024 * $urandom_range(24, 4);
      if (chance(20)) c.max_size = 65536;
      c.mask_strict = random_mask($urandom_range(13, 11), 62, 40);
      c.mask_loose = random_mask($urandom_range(11, 9), 62, 40);
    endfunction

    task bring_up(sd_cfg c);
      env.start();
      repeat ($urandom_range(12, 4)) @(posedge vif.clk);
      #2;
      vif.rst_n = 1'b1;
      repeat ($urandom_range(6, 3)) @(posedge vif.clk);
      env.configure(c);
    endtask

    // A memory that answers in order with a fixed latency, so the index sees
    // the probes of one stream in record order and the model can follow it.
    function void ordered_memory();
      int latency = $urandom_range(200, 20);
      env.mem.in_order = 1;
      env.mem.read_latency_min = latency;
      env.mem.read_latency_max = latency;
      env.mem.write_latency_min = latency / 2;
      env.mem.write_latency_max = latency / 2;
      env.mem.ar_ready_percent = $urandom_range(100, 50);
      env.mem.aw_ready_percent = $urandom_range(100, 50);
      env.mem.w_ready_percent = $urandom_range(100, 50);
      env.mem.r_valid_percent = 100;
      env.mem.b_valid_percent = 100;
    endfunction

    function void busy_memory();
      env.mem.in_order = 0;
      env.mem.interleave_reads = chance(50);
      env.mem.read_latency_min = $urandom_range(40, 10);
      env.mem.read_latency_max = env.mem.read_latency_min + $urandom_range(300, 0);
      env.mem.write_latency_min = $urandom_range(40, 5);
      env.mem.write_latency_max = env.mem.write_latency_min + $urandom_range(200, 0);
      env.mem.ar_ready_percent = $urandom_range(100, 40);
      env.mem.aw_ready_percent = $urandom_range(100, 40);
      env.mem.w_ready_percent = $urandom_range(100, 40);
      env.mem.r_valid_percent = $urandom_range(100, 50);
      env.mem.b_valid_percent = $urandom_range(100, 50);
    endfunction

    function void random_backpressure();
      env.sink.ready_percent = $urandom_range(100, 40);
      env.sink.stall_percent = $urandom_range(1, 0);
      env.sink.stall_max = 300;
      env.source.idle_percent = $urandom_range(20, 0);
    endfunction

    // Records of stream s received since index first
    function void chunks_since(int s, int first, ref sd_record list[$]);
      list.delete();
      for (int i = first; i < env.sb.received[s].size(); i++)
        if (env.sb.received[s][i].kind == SD_KIND_CHUNK) list.push_back(env.sb.received[s][i]);
    endfunction

    // A replay must cut the same chunks and find every one of them in the
    // index under the locator of the first pass.
    function void check_replay(ref sd_record first[$], ref sd_record again[$], input string label);
      if (first.size() != again.size())
        fail($sformatf("%s: %0d chunks, first pass had %0d", label, again.size(), first.size()));
      foreach (first[i]) begin
        sd_record a = first[i];
        sd_record b = again[i];
        if (a.offset != b.offset || a.length != b.length || a.digest != b.digest)
          fail($sformatf("%s: chunk %0d is %s, first pass %s", label, i, b.describe(), a.describe()));
        if (b.result != SD_RESULT_DUPLICATE || b.locator != a.locator)
          fail($sformatf("%s: chunk %0d result %0d locator %016h, first pass locator %016h", label,
                         i, b.result, b.locator, a.locator));
      end
    endfunction

    // Tests

    task single_random();
      sd_cfg c = new();
      byte unsigned data[];
      int s = $urandom_range(15, 0);
      small_chunks(c);
      c.randomize_index();
      c.exact_index = 1;
      ordered_memory();
      random_backpressure();
      bring_up(c);
      fill_with_repeats(data, scaled(256 * 1024));
      env.source.send(s, make_instance(data, sd_seg_policy::mixed()));
      env.finish();
    endtask

    task segmentation();
      sd_cfg c = new();
      byte unsigned data[];
      sd_seg_policy policies[$];
      sd_seg_policy p;
      sd_record first[$];
      sd_record again[$];
      small_chunks(c);
      c.randomize_index();
      c.exact_index = 1;
      ordered_memory();
      random_backpressure();
      env.sb.keep_log = 1;

      policies.push_back(sd_seg_policy::full());
      p = new();
      p.full_percent = 0;
      policies.push_back(p);
      p = new();
      p.full_percent = 10;
      p.sparse_percent = 100;
      policies.push_back(p);
      p = new();
      p.full_percent = 30;
      p.sparse_percent = 60;
      p.null_percent = 40;
      p.empty_last_percent = 100;
      policies.push_back(p);
      p = new();
      p.full_percent = 0;
      p.max_bytes = 2;
      p.sparse_percent = 50;
      policies.push_back(p);

      bring_up(c);
      fill_with_repeats(data, scaled(64 * 1024));
      foreach (policies[i]) begin
        int s = $urandom_range(15, 0);
        int first_index = env.sb.received[s].size();
        env.source.send(s, make_instance(data, policies[i]));
        env.wait_drained();
        if (i == 0) chunks_since(s, first_index, first);
        else begin
          chunks_since(s, first_index, again);
          check_replay(first, again, $sformatf("pass %0d on stream %0d", i, s));
        end
        note($sformatf("pass %0d on stream %0d: %0d chunks", i, s, i == 0 ? first.size() : again.size()));
      end
      env.finish();
    endtask

    // Model run of one instance on a stream the block does not use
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

    task cut_edges();
      sd_cfg c = new();
      byte unsigned data[];
      byte unsigned more[];
      sd_record list[$];
      int last_lane, first_lane;
      sd_seg_policy sparse = new();
      c.min_size = 2048;
      c.avg_size = 2048 + 8 * $urandom_range(16, 0);
      c.max_size = 65536;
      c.mask_strict = random_mask(6, 62, 40);
      c.mask_loose = random_mask(4, 62, 40);
      c.randomize_index();
      c.exact_index = 1;
      ordered_memory();
      random_backpressure();
      bring_up(c);

      // grow the data until the model puts enough cuts on both beat edges
      fill_random(data, scaled(48 * 1024));
      for (int round = 0; round < 16; round++) begin
        model_chunks(data, list);
        last_lane = 0;
        first_lane = 0;
        foreach (list[i])
          if (list[i].reason != SD_REASON_END) begin
            if ((list[i].offset + list[i].length - 1) % 8 == 7) last_lane++;
            if ((list[i].offset + list[i].length - 1) % 8 == 0) first_lane++;
          end
        if (last_lane >= 3 && first_lane >= 3) break;
        fill_random(more, 8192);
        data = {data, more};
      end
      note($sformatf("%0d bytes, model cuts on lane 7: %0d, on lane 0: %0d", data.size(), last_lane,
                     first_lane));

      env.source.send(0, make_instance(data, sd_seg_policy::full()));
      sparse.full_percent = 20;
      sparse.sparse_percent = 100;
      env.source.send(1, make_instance(data, sparse));
      env.wait_drained();
      if (env.sb.cut_lane[7] < 6 || env.sb.cut_lane[0] < 6)
        fail($sformatf("only %0d cuts on lane 7 and %0d on lane 0", env.sb.cut_lane[7],
                       env.sb.cut_lane[0]));
      env.finish();
    endtask

    task max_match();
      sd_cfg c = new();
      int rounds = 3;
      int forced = 0;
      int max_cuts = 0;
      c.min_size = 2048;
      c.avg_size = 2048 + 512 * $urandom_range(2, 0);
      c.max_size = 65536;
      c.mask_strict = random_mask(12, 62, 40);
      c.mask_loose = random_mask(11, 62, 40);
      c.randomize_index();
      c.exact_index = 1;
      ordered_memory();
      random_backpressure();
      env.sb.keep_log = 1;
      bring_up(c);

      for (int round = 0; round < rounds; round++) begin
        byte unsigned data[];
        sd_record list[$];
        sd_record got[$];
        int length = 0;
        int first_index;

        // find data whose first chunk ends on a match past AVG_SIZE
        sd_model_config(c.min_size, c.avg_size, 65536, c.mask_strict, c.mask_loose);
        for (int tries = 0; tries < 50 && length == 0; tries++) begin
          fill_random(data, scaled(40 * 1024));
          model_chunks(data, list);
          if (list.size() > 1 && list[0].reason == SD_REASON_MATCH && list[0].length >= c.avg_size)
            length = int'(list[0].length);
        end
        if (length == 0) fail("no data found whose first chunk ends on a match");

        // MAX_SIZE set to that length must still report MATCH there
        env.reconfigure(c.min_size, c.avg_size, length, c.mask_strict, c.mask_loose);
        model_chunks(data, list);
        if (list[0].reason != SD_REASON_MATCH || list[0].length != length)
          fail($sformatf("model cuts the first chunk at %0d with reason %0d under MAX_SIZE %0d",
                         list[0].length, list[0].reason, length));

        first_index = env.sb.received[0].size();
        env.source.send(0, make_instance(data, sd_seg_policy::mixed()));
        env.wait_drained();
        chunks_since(0, first_index, got);
        foreach (got[i]) begin
          if (got[i].reason == SD_REASON_MATCH && got[i].length == length) forced++;
          if (got[i].reason == SD_REASON_MAX) max_cuts++;
        end
        note($sformatf("round %0d: MAX_SIZE %0d, %0d chunks", round, length, got.size()));
      end
      if (forced < rounds || max_cuts == 0)
        fail($sformatf("%0d MATCH cuts at MAX_SIZE and %0d MAX cuts", forced, max_cuts));
      env.finish();
    endtask

    task final_lengths();
      sd_cfg c = new();
      byte unsigned data[];
      int s = $urandom_range(15, 0);
      c.min_size = 2048;
      c.avg_size = 4096;
      c.max_size = 8192;
      c.mask_strict = random_mask(12, 62, 40);
      c.mask_loose = random_mask(10, 62, 40);
      c.randomize_index();
      c.exact_index = 1;
      ordered_memory();
      random_backpressure();
      bring_up(c);

      // every final beat length, TLAST with data and on an empty beat
      for (int tail = 0; tail < 8; tail++)
        for (int placement = 0; placement < 2; placement++)
          for (int copy = 0; copy < 3; copy++) begin
            sd_seg_policy p = sd_seg_policy::full();
            p.empty_last_percent = placement == 1 ? 100 : 0;
            fill_random(data, 8 * $urandom_range(copy == 0 ? 0 : 40, 0) + tail);
            env.source.send(s, make_instance(data, p));
          end
      // short and mid-sized instances with any segmentation
      for (int i = 0; i < scaled(120); i++) begin
        int length = chance(80) ? $urandom_range(200, 0) : $urandom_range(12000, 2000);
        fill_random(data, length);
        env.source.send(s, make_instance(data, sd_seg_policy::random_policy()));
      end
      env.wait_drained();

      for (int f = 0; f <= 8; f++)
        if (env.sb.final_beat_length[f] == 0) fail($sformatf("no instance ended on a final beat of %0d bytes", f));
      if (env.sb.two_write_last == 0) fail("no TLAST beat needed two queue writes");
      note($sformatf("final beat lengths 0..8: %0d %0d %0d %0d %0d %0d %0d %0d %0d, split TLAST beats %0d",
                     env.sb.final_beat_length[0], env.sb.final_beat_length[1],
                     env.sb.final_beat_length[2], env.sb.final_beat_length[3],
                     env.sb.final_beat_length[4], env.sb.final_beat_length[5],
                     env.sb.final_beat_length[6], env.sb.final_beat_length[7],
                     env.sb.final_beat_length[8], env.sb.two_write_last));
      env.finish();
    endtask

    task second_pass();
      sd_cfg c = new();
      byte unsigned data[];
      sd_record first[$];
      sd_record again[$];
      int a = $urandom_range(15, 0);
      int b = (a + $urandom_range(15, 1)) % SD_NUM_STREAMS;
      small_chunks(c);
      c.randomize_index();
      c.exact_index = 1;
      ordered_memory();
      random_backpressure();
      env.sb.keep_log = 1;
      bring_up(c);
      fill_with_repeats(data, scaled(128 * 1024));
      env.source.send(a, make_instance(data, sd_seg_policy::random_policy()));
      env.wait_drained();
      chunks_since(a, 0, first);
      env.source.send(b, make_instance(data, sd_seg_policy::random_policy()));
      env.wait_drained();
      chunks_since(b, 0, again);
      check_replay(first, again, $sformatf("second pass on stream %0d", b));
      env.finish();
    endtask

    // Sixteen streams, random stream per beat or in bursts, with shared data
    // so equal chunks meet in the index.
    task multi_traffic(int total_bytes, int instances_max);
      byte unsigned shared[][];
      shared = new[4];
      foreach (shared[i]) fill_with_repeats(shared[i], $urandom_range(48 * 1024, 8 * 1024));
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        int count = $urandom_range(instances_max, 1);
        for (int i = 0; i < count; i++) begin
          byte unsigned data[];
          int pick = $urandom % 8;
          if (s < 8 && i == 0) data = shared[s/2];
          else if (pick < 4) data = shared[pick];
          else fill_with_repeats(data, $urandom_range(2 * total_bytes / (SD_NUM_STREAMS * count), 0));
          env.source.send(s, make_instance(data, sd_seg_policy::random_policy()));
        end
      end
    endtask

    task multi_stream();
      sd_cfg c = new();
      small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(6, 4);
      c.chain_limit = 32;
      busy_memory();
      random_backpressure();
      env.source.max_burst = chance(50) ? 1 : 8;
      bring_up(c);
      multi_traffic(scaled(640 * 1024), 3);
      env.finish();
    endtask

    // Every DUPLICATE must carry a locator that a NEW or WRITE_ERROR record of
    // the same digest announced. Returns the DUPLICATE records that found an
    // entry only a WRITE_ERROR announced, left in memory by a failed insert.
    function int check_announced_locators();
      int announced[string];
      int after_write_error = 0;
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        foreach (env.sb.received[s][i]) begin
          sd_record r = env.sb.received[s][i];
          string key = {hex256(r.digest), $sformatf(" %016h", r.locator)};
          if (r.kind != SD_KIND_CHUNK) continue;
          if (r.result == SD_RESULT_NEW) announced[key] = SD_RESULT_NEW;
          else if (r.result == SD_RESULT_WRITE_ERROR && !announced.exists(key))
            announced[key] = SD_RESULT_WRITE_ERROR;
        end
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        foreach (env.sb.received[s][i]) begin
          sd_record r = env.sb.received[s][i];
          string key = {hex256(r.digest), $sformatf(" %016h", r.locator)};
          if (r.kind != SD_KIND_CHUNK || r.result != SD_RESULT_DUPLICATE) continue;
          if (!announced.exists(key))
            fail($sformatf("stream %0d: DUPLICATE with locator %016h, which no record of its digest announced, %s",
                           s, r.locator, r.describe()));
          if (announced[key] == SD_RESULT_WRITE_ERROR) after_write_error++;
        end
      return after_write_error;
    endfunction

    task index_errors();
      sd_cfg c = new();
      bit [31:0] status;
      int found;
      small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(6, 4);
      c.chain_limit = 32;
      busy_memory();
      random_backpressure();
      env.mem.read_error_permille = 40;
      env.mem.write_error_permille = 40;
      env.mem.error_drops_write = $test$plusargs("drop_failed_writes");
      env.source.max_burst = 8;
      env.sb.keep_log = 1;
      bring_up(c);
      multi_traffic(scaled(320 * 1024), 2);
      env.wait_drained();

      // Until a lookup has found the entry of a failed insert, one more
      // instance is sent with every write failing and then sent again.
      for (int attempt = 0; attempt < 8 && !env.mem.error_drops_write &&
           check_announced_locators() == 0; attempt++) begin
        byte unsigned data[];
        int s = $urandom_range(15, 0);
        int read_errors = env.mem.read_error_permille;
        int write_errors = env.mem.write_error_permille;
        fill_random(data, $urandom_range(1500, 100));
        env.mem.read_error_permille = 0;
        env.mem.write_error_permille = 1000;
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
        env.wait_drained();
        env.mem.write_error_permille = 0;
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
        env.wait_drained();
        env.mem.read_error_permille = read_errors;
        env.mem.write_error_permille = write_errors;
      end
      found = check_announced_locators();
      note($sformatf("%0d DUPLICATE records found an entry that only a WRITE_ERROR announced", found));
      if (found == 0 && !env.mem.error_drops_write) fail("no DUPLICATE found the entry of a failed insert");
      env.wait_idle();

      // the error bits, then clear them by writing ones
      if (env.sb.read_error_records + env.sb.write_error_records == 0)
        fail($sformatf("no error results after %0d read and %0d write errors", env.mem.read_errors,
                       env.mem.write_errors));
      env.apb.read_ok(SD_REG_IRQ_STATUS, status);
      if (!status[SD_IRQ_INDEX_ERROR] || !vif.irq)
        fail($sformatf("IRQ_STATUS %08h, irq %0d after index errors", status, vif.irq));
      env.apb.write_ok(SD_REG_IRQ_STATUS, status);
      env.apb.read_ok(SD_REG_IRQ_STATUS, status);
      if (status != 0 || vif.irq) fail($sformatf("IRQ_STATUS %08h, irq %0d after clearing", status, vif.irq));
      env.irq_checks = 0;
      note($sformatf("injected %0d read and %0d write errors, %0d read and %0d write error records",
                     env.mem.read_errors, env.mem.write_errors, env.sb.read_error_records,
                     env.sb.write_error_records));
      env.finish();
    endtask

    // One home bucket and a short chain, so the index runs out of room.
    task index_chain();
      sd_cfg c = new();
      byte unsigned data[];
      int s = $urandom_range(15, 0);
      small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(1, 0);
      c.chain_limit = $urandom_range(3, 1);
      c.exact_index = 1;
      ordered_memory();
      random_backpressure();
      bring_up(c);
      fill_with_repeats(data, scaled(160 * 1024));
      env.source.send(s, make_instance(data, sd_seg_policy::mixed()));
      env.wait_drained();
      if (env.sb.chain_error_records == 0) fail("no CHAIN_ERROR with a full index");
      env.finish();
    endtask

    // Pairs of streams carry the same data in lockstep, so equal digests
    // reach the index a few cycles apart and merge.
    task collide();
      sd_cfg c = new();
      small_chunks(c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(5, 2);
      c.chain_limit = 64;
      busy_memory();
      env.mem.read_latency_min = 150;
      env.mem.read_latency_max = 300;
      env.sink.ready_percent = 100;
      env.source.round_robin = 1;
      bring_up(c);
      for (int pair = 0; pair < SD_NUM_STREAMS / 2; pair++) begin
        byte unsigned data[];
        fill_random(data, scaled($urandom_range(40 * 1024, 16 * 1024)));
        env.source.send(2 * pair, make_instance(data, sd_seg_policy::full()));
        env.source.send(2 * pair + 1, make_instance(data, sd_seg_policy::full()));
      end
      env.end_checks();
      if (env.counters[SD_CNT_MERGED] == 0) fail("no digest merged in flight");
      env.end_test();
    endtask

    // Spills find the free list empty and wait until software pushes more
    // buckets after the interrupt.
    task free_empty();
      sd_cfg c = new();
      bit [31:0] status;
      bit refused;
      int refills = 0;
      small_chunks(c);
      c.randomize_index();
      c.bucket_bits = 0;
      c.chain_limit = 64;
      c.free_initial = 2;
      c.free_refill = 0;
      busy_memory();
      random_backpressure();
      bring_up(c);
      multi_traffic(scaled(200 * 1024), 1);
      while (env.source.busy() || !env.sb.drained()) begin
        repeat (500) @(posedge vif.clk);
        if (!vif.irq) continue;
        env.apb.read_ok(SD_REG_IRQ_STATUS, status);
        if (!status[SD_IRQ_FREE_EMPTY]) fail($sformatf("irq high with IRQ_STATUS %08h", status));
        env.apb.write_ok(SD_REG_IRQ_STATUS, 32'(1) << SD_IRQ_FREE_EMPTY);
        for (int i = 0; i < 3; i++) begin
          env.push_free(refused);
          if (refused) fail("FREE_PUSH refused on a short free list");
        end
        refills++;
      end
      if (refills == 0) fail("the free list never ran empty");
      note($sformatf("%0d refills after FREE_EMPTY", refills));
      env.irq_checks = 0;
      env.finish();
    endtask

    // The index image after a reset in traffic. It must hold every digest
    // whose NEW record was delivered, under that record's locator, and it
    // holds entries whose NEW record the reset lost, so software must clear
    // or rebuild it. The digests of those entries go to `lost`.
    function void check_index_after_reset(ref string lost[$]);
      bit found[string];
      int entries = 0;
      lost.delete();
      for (int home = 0; home < (1 << env.cfg.bucket_bits); home++) begin
        longint unsigned bucket = env.cfg.index_base + 128 * longint'(home);
        for (int hop = 0; hop < 256 && bucket != 0; hop++) begin
          longint unsigned control = env.mem.read64(bucket + SD_BKT_CONTROL_OFFSET);
          for (int e = 0; e < int'(control[SD_BKT_COUNT_LSB+:SD_BKT_COUNT_W]) && e < 3; e++) begin
            bit [255:0] digest;
            longint unsigned locator = env.mem.read64(bucket + SD_BKT_LOCATOR_OFFSET + 8 * e);
            string key;
            for (int w = 0; w < 4; w++)
              digest[64*w+:64] = env.mem.read64(bucket + SD_BKT_DIGEST_BYTES * e + 8 * w);
            key = hex256(digest);
            entries++;
            found[key] = 1;
            if (env.sb.book.exists(key) && env.sb.book[key].news > 0) begin
              if (env.sb.book[key].locator != locator)
                fail($sformatf("digest %s stored with locator %016h, its NEW record gave %016h",
                               digest_text(digest), locator, env.sb.book[key].locator));
            end else lost.push_back(key);
          end
          bucket = control & 64'h0000_FFFF_FFFF_FF80;
        end
      end
      foreach (env.sb.book[key])
        if (env.sb.book[key].news > 0 && !found.exists(key))
          fail($sformatf("digest %s reported NEW before the reset is not in memory",
                         digest_text(env.sb.book[key].digest)));
      note($sformatf("index after the reset: %0d entries, %0d of them without a delivered NEW record",
                     entries, lost.size()));
      if (lost.size() == 0) fail("the reset left no entry whose NEW record was lost");
    endfunction

    // Configuring loads a fresh Gear table, so data sent again is cut as
    // before only once the old table is back.
    task restore_gear_table(longint unsigned words[SD_GEAR_ENTRIES]);
      env.apb.write_ok(SD_REG_CTRL, 0);
      env.wait_idle();
      env.apb.write_ok(SD_REG_GEAR_INDEX, 0);
      for (int i = 0; i < SD_GEAR_ENTRIES; i++) begin
        env.apb.write_ok(SD_REG_GEAR_DATA_LO, words[i][31:0]);
        env.apb.write_ok(SD_REG_GEAR_DATA_HI, words[i][63:32]);
        sd_model_gear_write(i, words[i]);
        env.gear_table[i] = words[i];
      end
      env.apb.write_ok(SD_REG_CTRL, 32'h1);
    endtask

    // Reset in mid-traffic, then a beat and a register access in the first
    // cycle after it.
    task reset_mid();
      sd_cfg c = new();
      byte unsigned data[];
      bit [31:0] id;
      int s = $urandom_range(15, 0);
      sd_instance sent[SD_NUM_STREAMS][$];
      string lost[$];
      int ready;
      longint writes;
      longint unsigned gear_before[SD_GEAR_ENTRIES];
      small_chunks(c);
      c.randomize_index();
      busy_memory();
      random_backpressure();
      env.source.max_burst = 8;
      bring_up(c);
      multi_traffic(scaled(400 * 1024), 2);
      for (int t = 0; t < SD_NUM_STREAMS; t++) sent[t] = env.source.pending[t];
      repeat ($urandom_range(20000, 3000)) @(posedge vif.clk);

      // The record port is held from before an index write until the reset,
      // so the reset loses the NEW record of at least that insert.
      ready = env.sink.ready_percent;
      env.sink.ready_percent = 0;
      writes = env.mem.write_bursts;
      for (int k = 0; env.mem.write_bursts == writes; k++) begin
        if (k == 100000) fail("no index write in 100000 cycles with the record port held");
        @(posedge vif.clk);
      end
      repeat (1000) @(posedge vif.clk);
      note($sformatf("reset after %0d records", env.sink.records_taken));
      for (int t = 0; t < SD_NUM_STREAMS; t++) begin
        int started = sent[t].size() - env.source.pending[t].size();
        if (env.source.pending[t].size() > 0 && env.source.cursor[t] > 0) begin
          sd_instance taken = new();
          taken.data = new[env.source.cursor[t]];
          foreach (taken.data[i]) taken.data[i] = env.source.pending[t][0].data[i];
          taken.policy = sd_seg_policy::random_policy();
          sent[t][started] = taken;
          started++;
        end
        while (sent[t].size() > started) void'(sent[t].pop_back());
      end

      // The block leaves reset on the second edge after rst_n rises. The beat
      // and the register read are both presented right after that edge. The
      // free-list refill is stopped first, so the reset cuts none of its reads.
      c.free_refill = 0;
      while (env.free_lock || env.apb.busy) @(posedge vif.clk);
      env.reset_block($urandom_range(20, 1));
      fill_with_repeats(data, scaled(32 * 1024));
      env.source.hold[s] = 1;
      env.source.send(s, make_instance(data, sd_seg_policy::mixed()));
      if ($test$plusargs("straddle")) begin
        bit slverr;
        note("register read set up in the last cycle of reset");
        env.apb.read(SD_REG_ID, id, slverr);
        if (!slverr) fail("read set up in reset completed without PSLVERR");
        env.source.hold[s] = 0;
        env.apb.read_ok(SD_REG_ID, id);
      end else begin
        @(posedge vif.clk);
        #2;
        env.source.hold[s] = 0;
        env.apb.read_ok(SD_REG_ID, id);
      end
      if (id[31:8] != SD_ID_VALUE[31:8]) fail($sformatf("ID reads %08h after reset", id));
      repeat ($urandom_range(100, 10)) @(posedge vif.clk);
      if (!env.source.presenting || !vif.s_axis_tvalid) fail("the first beat after reset is not at the port");
      if (vif.s_axis_tready) fail("TREADY high before CTRL.ENABLE");
      env.sink.ready_percent = ready;
      check_index_after_reset(lost);

      // Software clears the index before enabling again. The data taken
      // before the reset is sent again, and the chunks whose NEW record the
      // reset lost must now come back NEW.
      c.free_refill = 1;
      c.randomize_index();
      gear_before = env.gear_table;
      env.configure(c);
      if (env.gear_build) begin
        env.wait_drained();
        restore_gear_table(gear_before);
      end
      for (int t = 0; t < SD_NUM_STREAMS; t++) foreach (sent[t][i]) env.source.send(t, sent[t][i]);
      env.wait_drained();
      foreach (lost[i])
        if (!env.sb.book.exists(lost[i]) || env.sb.book[lost[i]].news != 1)
          fail($sformatf("digest %s, left in memory by the reset, not reported NEW after the index was cleared",
                         lost[i].substr(0, 15)));
      note($sformatf("%0d chunks left in memory by the reset were reported NEW in the cleared index",
                     lost.size()));
      multi_traffic(scaled(160 * 1024), 1);
      env.finish();
    endtask

    // Aborts at random times on busy streams, each followed by RELEASE and
    // new instances on the stream.
    task abort_once(bit [15:0] mask, bit hold_first = 1, bit refill = 1);
      bit [31:0] drop;
      int first[SD_NUM_STREAMS];
      for (int s = 0; s < SD_NUM_STREAMS; s++) if (mask[s]) env.source.hold[s] = hold_first;
      env.apb.write_ok(SD_REG_ABORT, mask);
      for (int s = 0; s < SD_NUM_STREAMS; s++) first[s] = env.sb.received[s].size();
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        if (mask[s]) begin
          env.source.hold[s] = 1;
          env.source.flush(s);
        end
      if (chance(15)) env.apb.write_ok(SD_REG_ABORT, mask);
      env.apb.read_ok(SD_REG_DROP, drop);
      if ((drop[15:0] & mask) != mask) fail($sformatf("DROP %04h after abort of %04h", drop, mask));
      for (int s = 0; s < SD_NUM_STREAMS; s++) if (mask[s]) env.wait_stream_drained(s);

      // chunks already cut and still in flight at the abort
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        if (mask[s] && env.sb.keep_log) begin
          int kept = 0;
          for (int i = first[s]; i < env.sb.received[s].size(); i++)
            if (env.sb.received[s][i].kind == SD_KIND_CHUNK) kept++;
          if (kept >= 2) aborts_behind_two_chunks++;
        end
      env.apb.write_ok(SD_REG_RELEASE, mask);
      env.apb.read_ok(SD_REG_DROP, drop);
      if ((drop[15:0] & mask) != 0) fail($sformatf("DROP %04h after release of %04h", drop, mask));
      repeat (2) @(posedge vif.clk);
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        if (mask[s]) begin
          byte unsigned data[];
          fill_with_repeats(data, $urandom_range(40000, 0));
          if (refill) env.source.send(s, make_instance(data, sd_seg_policy::random_policy()));
          env.source.hold[s] = 0;
        end
    endtask

    // One stream sends a byte per beat, so TREADY stays high and beats are
    // taken both in the access phase of the ABORT write, where they still
    // belong to the instance, and in the abort cycle, where the drop state
    // discards them. Half the rounds send one-byte files, so such a beat is a
    // whole instance.
    task abort_edge();
      sd_cfg c = new();
      sd_seg_policy trickle = new();
      int s = $urandom_range(15, 0);
      bit [15:0] mask = 16'(1) << s;
      small_chunks(c);
      c.randomize_index();
      busy_memory();
      env.sink.ready_percent = 100;
      trickle.full_percent = 0;
      trickle.max_bytes = 1;
      bring_up(c);
      for (int round = 0; round < 8; round++) begin
        byte unsigned data[];
        if (round % 2 == 0) begin
          fill_random(data, 30000);
          env.source.send(s, make_instance(data, trickle));
        end else begin
          for (int k = 0; k < 400; k++) begin
            fill_random(data, 1);
            env.source.send(s, make_instance(data, trickle));
          end
        end
        repeat ($urandom_range(3000, 200)) @(posedge vif.clk);

        // keep presenting through the abort cycle, then stop the stream
        env.apb.write_ok(SD_REG_ABORT, mask);
        repeat (2) @(posedge vif.clk);
        env.source.hold[s] = 1;
        env.source.flush(s);
        env.wait_stream_drained(s);
        env.apb.write_ok(SD_REG_RELEASE, mask);
        env.source.hold[s] = 0;
        env.wait_drained();
      end
      note($sformatf("%0d beats taken in the access phase of their ABORT write, %0d in the abort cycle",
                     env.source.beats_kept_at_abort, env.source.beats_dropped_at_abort));
      if (env.source.beats_kept_at_abort == 0) fail("no beat was taken in the access phase of an ABORT write");
      if (env.source.beats_dropped_at_abort == 0) fail("no beat was taken in an abort cycle");
      env.finish();
    endtask

    task aborts();
      sd_cfg c = new();
      int count = scaled(16);
      small_chunks(c);
      c.randomize_index();
      c.bucket_bits = 8;
      busy_memory();
      random_backpressure();
      env.source.max_burst = 8;
      env.sb.keep_log = 1;
      bring_up(c);
      for (int s = 0; s < 8; s++)
        for (int i = 0; i < 2; i++) begin
          byte unsigned data[];
          fill_with_repeats(data, $urandom_range(90000, 10000));
          env.source.send(s, make_instance(data, sd_seg_policy::random_policy()));
        end
      for (int i = 0; i < count; i++) begin
        bit [15:0] mask = 0;
        int s = $urandom % 8;
        repeat ($urandom_range(8000, 300)) @(posedge vif.clk);
        mask[s] = 1'b1;

        // Tiny files just taken are likely still queued, so one abort
        // squashes several instances.
        if (chance(40)) begin
          byte unsigned data[];
          env.source.flush(s);
          for (int k = 0; k < 4; k++) begin
            fill_random(data, k < 3 ? $urandom_range(40, 0) : 20000);
            env.source.send(s, make_instance(data, sd_seg_policy::full()));
          end
          while (env.source.pending[s].size() > 1) @(posedge vif.clk);
        end else if (chance(30)) mask[$urandom % SD_NUM_STREAMS] = 1'b1;
        abort_once(mask);
      end
      note($sformatf("%0d ABORT records, %0d with an offset, %0d squashing two or more instances, %0d beats dropped",
                     env.sb.abort_records, env.sb.nonzero_abort_offsets,
                     env.sb.multi_instance_aborts, env.source.beats_dropped));
      note($sformatf("%0d random aborts found two or more cut chunks of the stream in flight",
                     aborts_behind_two_chunks));

      // One stream alone fills its ring, so a short chunk is cut while the one
      // before it still hashes. The abort comes when the model has two cut
      // chunks of the stream whose records have not left, well behind the
      // bytes taken, and both must keep their records.
      env.wait_drained();
      begin
        byte unsigned data[];
        int s = $urandom % 8;
        int in_flight = 0;
        int earlier = aborts_behind_two_chunks;
        fill_random(data, 65536);
        env.source.send(s, make_instance(data, sd_seg_policy::full()));
        while (in_flight < 2 && env.source.stream_busy(s)) begin
          @(posedge vif.clk);
          in_flight = 0;
          foreach (env.sb.expected[s][i])
            if (env.sb.expected[s][i].kind == SD_KIND_CHUNK &&
                env.sb.expected[s][i].offset + env.sb.expected[s][i].length + 1024 <= env.sb.residue[s])
              in_flight++;
        end
        if (in_flight < 2) fail($sformatf("stream %0d never had two cut chunks in flight", s));
        abort_once(16'(1) << s, 1, 0);
        if (aborts_behind_two_chunks == earlier)
          fail($sformatf("abort of stream %0d with two cut chunks in flight kept fewer than two", s));
      end
      env.finish();
    endtask
  endclass

endpackage
