// Data path and chunk boundary tests of sd_top

`timescale 1ns / 1ps

package sd_data_tests_pkg;

  import sd_tb_pkg::*;
  import sd_top_tests_pkg::*;

  `include "sd_params.vh"
  `include "sd_regs.vh"

  class sd_data_tests;
    sd_vif_t           vif;
    sd_top_tests       top;
    sd_env             env;
    int                mark        [SD_NUM_STREAMS];

    // what the run reached, checked at the end of each test
    int                forced_max;
    int                checked_matches;
    int                end_on_cut;
    int                target_lanes[8];

    function new(sd_vif_t vif);
      this.vif = vif;
    endfunction

    function bit has(string name);
      case (name)
        "flat_data", "cut_phases", "size_limits", "byte_interleave", "record_stall", "cut_storm":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // The bench classes are built here and not in new(), because the hook
    // objects of every test file are created before the test is chosen.
    task run(string name);
      top = new(vif);
      env = top.env;
      env.sb.keep_log = 1;
      case (name)
        "flat_data":       flat_data();
        "cut_phases":      cut_phases();
        "size_limits":     size_limits();
        "byte_interleave": byte_interleave();
        "record_stall":    record_stall();
        "cut_storm":       cut_storm();
        default:           fail({"unknown test ", name});
      endcase
    endtask

    // Stimulus

    function sd_seg_policy scatter();
      sd_seg_policy p = new();
      p.full_percent = 40;
      p.sparse_percent = 100;
      p.null_percent = 5;
      p.empty_last_percent = 50;
      p.max_bytes = $urandom_range(8, 4);
      return p;
    endfunction

    function sd_seg_policy full_beats();
      sd_seg_policy p = sd_seg_policy::full();
      p.empty_last_percent = chance(50) ? 100 : 0;
      return p;
    endfunction

    function void repeat_pattern(ref byte unsigned data[], ref byte unsigned pattern[], input int size);
      data = new[size];
      for (int i = 0; i < size; i++) data[i] = pattern[i%pattern.size()];
    endfunction

    function void random_pattern(ref byte unsigned pattern[], input int period);
      pattern = new[period];
      foreach (pattern[i]) pattern[i] = 8'($urandom);
    endfunction

    function void index_setup(sd_cfg c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(8, 4);
      c.chain_limit = 64;
    endfunction

    // Window hashes of periodic data

    // Hash at a byte n >= 63 of data that repeats the pattern, where phase
    // is n modulo the period. Taken from the model's direct window sum.
    function longint unsigned phase_hash(ref byte unsigned pattern[], input int phase);
      longint unsigned w[8];
      int period = pattern.size();
      int n = 64 * period + phase;
      for (int i = 0; i < 8; i++) w[i] = 0;
      for (int i = 0; i < 64; i++) w[i/8][8*(i%8)+:8] = pattern[(n-63+i)%period];
      if (env.gear_build)
        return sd_model_gear_window(w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7]);
      return sd_model_rabin_window(w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7]);
    endfunction

    // A mask that matches the hash at exactly the phases of the set. It
    // fails when another phase's hash has no bit outside the set's hashes.
    function bit mask_for(ref byte unsigned pattern[], input bit [63:0] phases,
                          output longint unsigned mask);
      longint unsigned covered = 0;
      for (int k = 0; k < pattern.size(); k++)
        if (phases[k]) covered |= phase_hash(pattern, k);
      mask = ~covered;
      for (int k = 0; k < pattern.size(); k++)
        if (((phase_hash(pattern, k) & mask) == 0) != phases[k]) return 0;
      return 1;
    endfunction

    // 1 when no phase matches the mask, 2 when every phase does, else 0
    function int pattern_outcome(ref byte unsigned pattern[], input longint unsigned mask);
      int hits = 0;
      for (int k = 0; k < pattern.size(); k++)
        if ((phase_hash(pattern, k) & mask) == 0) hits++;
      if (hits == 0) return 1;
      if (hits == pattern.size()) return 2;
      return 0;
    endfunction

    // Records

    function void set_mark();
      for (int s = 0; s < SD_NUM_STREAMS; s++) mark[s] = env.sb.received[s].size();
    endfunction

    // Every non-END chunk since the mark must have this length and reason,
    // or either reason for SD_REASON_NONE.
    function void expect_chunks(int s, int length, int reason, string label);
      for (int i = mark[s]; i < env.sb.received[s].size(); i++) begin
        sd_record r = env.sb.received[s][i];
        if (r.kind != SD_KIND_CHUNK || r.reason == SD_REASON_END) continue;
        if (r.length != length || (reason != SD_REASON_NONE && r.reason != reason))
          fail($sformatf("%s: stream %0d chunk at %0d has length %0d reason %0d, every chunk must be %0d with reason %0d",
                         label, s, r.offset, r.length, r.reason, length, reason));
        if (r.reason == SD_REASON_MAX) forced_max++;
        else checked_matches++;
      end
    endfunction

    // Instances that ended exactly on a cut: END marker right after a
    // MATCH or MAX chunk.
    function void count_end_on_cut(int s);
      for (int i = mark[s] + 1; i < env.sb.received[s].size(); i++)
        if (env.sb.received[s][i].kind == SD_KIND_END &&
            env.sb.received[s][i-1].kind == SD_KIND_CHUNK &&
            env.sb.received[s][i-1].reason != SD_REASON_END)
          end_on_cut++;
    endfunction

    function int chunk_count(int s);
      int total = 0;
      for (int i = mark[s]; i < env.sb.received[s].size(); i++)
        if (env.sb.received[s][i].kind == SD_KIND_CHUNK) total++;
      return total;
    endfunction

    // Configuration

    task write_gear_table(string label);
      env.apb.write_ok(SD_REG_CTRL, 0);
      env.wait_idle();
      env.apb.write_ok(SD_REG_GEAR_INDEX, 0);
      for (int i = 0; i < SD_GEAR_ENTRIES; i++) begin
        env.apb.write_ok(SD_REG_GEAR_DATA_LO, env.gear_table[i][31:0]);
        env.apb.write_ok(SD_REG_GEAR_DATA_HI, env.gear_table[i][63:32]);
        sd_model_gear_write(i, env.gear_table[i]);
      end
      env.apb.write_ok(SD_REG_CTRL, 32'h1);
      note({"Gear table: ", label});
    endtask

    task start(sd_cfg c);
      index_setup(c);
      top.busy_memory();
      env.sink.ready_percent = $urandom_range(100, 60);
      top.bring_up(c);
    endtask

    // ------------------------------------------------------------------
    // flat_data

    // Constant and short-period data whose window hash never matches, so
    // every chunk is forced at MAX_SIZE, and data that always matches, so
    // every chunk ends at MIN_SIZE. Instances of 0 to 9 bytes and of MAX_SIZE
    // and its neighbours and multiples end on and next to a forced cut.
    task flat_round(string label, int min_size, int avg_size, int max_size, int streams,
                    bit largest = 0);
      int outcome[SD_NUM_STREAMS];
      int lengths[$];
      int never_streams = 0;
      longint unsigned mask = '1;

      env.reconfigure(min_size, avg_size, max_size, mask, mask);
      set_mark();
      if (largest) begin
        lengths.push_back(max_size);
        lengths.push_back(max_size);
        lengths.push_back(max_size + 1);
        lengths.push_back(max_size - 1);
      end else begin
        for (int n = 0; n < 10; n++) if (n < 2 || n > 6) lengths.push_back(n);
        lengths.push_back(min_size - 1);
        lengths.push_back(max_size - 1);
        lengths.push_back(max_size);
        lengths.push_back(max_size + 1);
        lengths.push_back(2 * max_size);
        lengths.push_back(3 * max_size + $urandom_range(100, 1));
      end

      for (int s = 0; s < streams; s++) begin
        byte unsigned pattern[];
        case (s % 4)
          0, 1: begin
            pattern = new[1];
            pattern[0] = s % 4 == 0 ? 8'h00 : 8'hFF;
          end
          2: random_pattern(pattern, $urandom_range(8, 2));
          default: random_pattern(pattern, $urandom_range(24, 9));
        endcase
        outcome[s] = pattern_outcome(pattern, mask);
        if (outcome[s] == 1) never_streams++;
        for (int i = 0; i < (largest ? 1 : 3); i++) begin
          byte unsigned data[];
          int pick = largest ? s % lengths.size() : (3 * (s / 4) + i) % lengths.size();
          repeat_pattern(data, pattern, lengths[pick]);
          env.source.send(s, top.make_instance(data, chance(50) ? full_beats() : scatter()));
        end
      end
      env.wait_drained();

      for (int s = 0; s < streams; s++) begin
        if (outcome[s] == 1) expect_chunks(s, max_size, SD_REASON_MAX, label);
        if (outcome[s] == 2) expect_chunks(s, min_size, SD_REASON_MATCH, label);
        count_end_on_cut(s);
      end
      if (never_streams == 0) fail($sformatf("%s: no stream carried data that never matches", label));
      note($sformatf("%s: %0d streams never match, %0d forced MAX chunks, %0d MIN chunks, %0d instances ended on a cut so far",
                     label, never_streams, forced_max, checked_matches, end_on_cut));
    endtask

    task flat_data();
      sd_cfg c = new();
      int min_size = 2048 + $urandom_range(1500, 0);
      int avg_size = min_size + $urandom_range(1500, 0);
      int max_size = avg_size + $urandom_range(2500, 1);
      int wide = 2048 + $urandom_range(4000, 100);
      start(c);
      flat_round("MIN equal to MAX at 2048", 2048, 2048, 2048, 16);
      flat_round("odd sizes", min_size, avg_size, max_size, 16);
      flat_round("AVG equal to MAX", 2048, wide, wide, 16);
      flat_round("sizes at 65536", 65536, 65536, 65536, 6, 1);
      if (forced_max < 40) fail($sformatf("only %0d chunks forced at MAX_SIZE", forced_max));
      if (end_on_cut < 4) fail($sformatf("only %0d instances ended exactly on a cut", end_on_cut));
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // cut_phases

    // Periodic data with masks that match at chosen phases only, so the
    // first cut of an instance falls at a chosen length. Eight streams send
    // a lead beat of 1 to 8 bytes and then full beats, which puts the cut
    // byte in every lane, and four more send the same data with scattered
    // lanes. The first chunk of every stream must have the target length.
    task phase_case(string label, int min_size, int avg_size, int max_size, int period,
                    int strict_phase, int loose_phase, int target, int reason,
                    int streams = 12);
      byte unsigned pattern[];
      byte unsigned data[];
      longint unsigned strict_mask, loose_mask;
      bit [63:0] strict_set = 0;
      bit [63:0] loose_set = 0;
      int length;
      int tries = 0;

      if (strict_phase >= 0) strict_set[strict_phase%period] = 1'b1;
      if (loose_phase >= 0) loose_set[loose_phase%period] = 1'b1;
      do begin
        if (++tries > 50) fail($sformatf("%s: no pattern of period %0d gives the masks", label, period));
        random_pattern(pattern, period);
      end while (!mask_for(pattern, strict_set, strict_mask) || !mask_for(pattern, loose_set, loose_mask));
      env.reconfigure(min_size, avg_size, max_size, strict_mask, loose_mask);
      set_mark();

      // end on the cut byte, a few bytes after it, or further on
      case ($urandom_range(3, 0))
        0: length = target;
        1: length = target + $urandom_range(7, 1);
        default: length = target + $urandom_range(period + 300, 8);
      endcase
      repeat_pattern(data, pattern, length);
      for (int s = 0; s < streams; s++) begin
        if (s < 8) begin
          byte unsigned lead[];
          byte unsigned rest[];
          lead = new[s+1];
          rest = new[length-s-1];
          foreach (lead[i]) lead[i] = data[i];
          foreach (rest[i]) rest[i] = data[s+1+i];
          env.source.send(s, top.make_instance(lead, sd_seg_policy::full(), 0));
          env.source.send(s, top.make_instance(rest, full_beats()));
        end else env.source.send(s, top.make_instance(data, scatter()));
      end
      env.wait_drained();

      for (int s = 0; s < streams; s++) begin
        sd_record first = null;
        for (int i = mark[s]; i < env.sb.received[s].size() && first == null; i++)
          if (env.sb.received[s][i].kind == SD_KIND_CHUNK) first = env.sb.received[s][i];
        if (first == null) fail($sformatf("%s: no chunk on stream %0d", label, s));
        if (first.length != target || first.reason != reason)
          fail($sformatf("%s: first chunk of stream %0d is %0d bytes with reason %0d, built for %0d with reason %0d",
                         label, s, first.length, first.reason, target, reason));
        if (s < 8) target_lanes[(target-2-s)%8]++;
      end
      note($sformatf("%s: sizes %0d/%0d/%0d, period %0d, first cut at %0d, instance %0d bytes",
                     label, min_size, avg_size, max_size, period, target, length));
    endtask

    task cut_phases();
      sd_cfg c = new();
      int periods[5] = '{5, 7, 9, 11, 13};
      start(c);
      for (int round = 0; round < 2; round++) begin
        int p = periods[$urandom%5];
        int min_size = 2048 + $urandom_range(2000, 0);
        int avg_size, max_size, d;

        // MIN_SIZE: a candidate exactly at MIN_SIZE cuts, one at MIN_SIZE-1 does not
        avg_size = min_size + $urandom_range(1500, 0);
        max_size = avg_size + $urandom_range(1500, 0);
        phase_case("match at MIN_SIZE", min_size, avg_size, max_size, p, min_size - 1,
                   min_size - 1, min_size, SD_REASON_MATCH);
        avg_size = min_size + p + $urandom_range(1500, 0);
        max_size = avg_size + $urandom_range(1500, 0);
        phase_case("match at MIN_SIZE-1 skipped", min_size, avg_size, max_size, p,
                   min_size - 2, min_size - 2, min_size - 1 + p, SD_REASON_MATCH);

        // strict mask up to AVG_SIZE-1, loose mask from AVG_SIZE on
        d = $urandom_range(p - 1, 1);
        avg_size = min_size + d;
        max_size = avg_size + $urandom_range(1500, p);
        phase_case("strict match at AVG_SIZE-1", min_size, avg_size, max_size, p, avg_size - 2,
                   avg_size - 1, avg_size - 1, SD_REASON_MATCH);
        d = $urandom_range(p - 1, 0);
        avg_size = min_size + d;
        phase_case("strict mask off at AVG_SIZE", min_size, avg_size, max_size, p, avg_size - 1,
                   avg_size, avg_size + 1, SD_REASON_MATCH);
        avg_size = min_size + $urandom_range(1500, 1);
        max_size = avg_size + $urandom_range(1500, p);
        phase_case("loose match at AVG_SIZE", min_size, avg_size, max_size, p, -1, avg_size - 1,
                   avg_size, SD_REASON_MATCH);
        phase_case("loose mask off at AVG_SIZE-1", min_size, avg_size, max_size, p, -1,
                   avg_size - 2, avg_size - 1 + p, SD_REASON_MATCH);

        // MAX_SIZE: a match at MAX_SIZE-1 and at MAX_SIZE, and a forced cut
        // one byte before the next match
        avg_size = min_size + $urandom_range(1500, 0);
        max_size = avg_size + $urandom_range(p - 1, 1);
        phase_case("match at MAX_SIZE-1", min_size, avg_size, max_size, p, -1, max_size - 2,
                   max_size - 1, SD_REASON_MATCH);
        max_size = avg_size + $urandom_range(p - 1, 0);
        phase_case("match at MAX_SIZE", min_size, avg_size, max_size, p, -1, max_size - 1,
                   max_size, SD_REASON_MATCH);
        max_size = avg_size + $urandom_range(p - 2, 0);
        phase_case("forced cut at MAX_SIZE", min_size, avg_size, max_size, p, -1, max_size,
                   max_size, SD_REASON_MAX);

        // MIN_SIZE equal to MAX_SIZE
        phase_case("MIN_SIZE equal to MAX_SIZE, match", min_size, min_size, min_size, p,
                   min_size - 1, min_size - 1, min_size, SD_REASON_MATCH);
        phase_case("MIN_SIZE equal to MAX_SIZE, forced", min_size, min_size, min_size, p, -1,
                   min_size, min_size, SD_REASON_MAX);

        // AVG_SIZE at either end: the strict mask never applies, or only
        // the last byte before MAX_SIZE sees the loose mask
        phase_case("AVG_SIZE equal to MIN_SIZE", min_size, min_size, min_size + 2 * p, p,
                   min_size - 1, min_size, min_size + 1, SD_REASON_MATCH);
        max_size = min_size + $urandom_range(p - 1, 1);
        phase_case("AVG_SIZE equal to MAX_SIZE", min_size, max_size, max_size, p, max_size - 1,
                   max_size - 2, max_size, SD_REASON_MAX);
      end

      // a match on the last byte of a 65536-byte chunk, on four streams
      begin
        int p = periods[$urandom%5];
        int avg_size = 65536 - $urandom_range(p - 1, 0);
        phase_case("match at MAX_SIZE 65536", 2048, avg_size, 65536, p, -1, 65535, 65536,
                   SD_REASON_MATCH, 4);
      end
      for (int lane = 0; lane < 8; lane++)
        if (target_lanes[lane] == 0) fail($sformatf("no target cut in lane %0d", lane));
      env.finish();
    endtask


    // ------------------------------------------------------------------
    // size_limits

    // Random data on eight streams under one setting. A nonzero length means
    // every chunk that is not an END chunk must have it.
    task limit_round(string label, int min_size, int avg_size, int max_size,
                     longint unsigned strict_mask, longint unsigned loose_mask,
                     int length = 0, int reason = SD_REASON_NONE);
      int chunks = 0;
      int base = $urandom_range(15, 0);
      env.reconfigure(min_size, avg_size, max_size, strict_mask, loose_mask);
      set_mark();
      for (int s = 0; s < 8; s++) begin
        byte unsigned data[];
        top.fill_with_repeats(data, $urandom_range(12000, 7000));
        env.source.send((base + s) % SD_NUM_STREAMS,
                        top.make_instance(data, chance(50) ? full_beats() : scatter()));
      end
      env.wait_drained();
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        if (length != 0) expect_chunks(s, length, reason, label);
        chunks += chunk_count(s);
      end
      if (chunks < 8) fail($sformatf("%s: only %0d chunks", label, chunks));
      note($sformatf("%s: %0d chunks", label, chunks));
    endtask

    function longint unsigned one_bit();
      return longint'(1) << $urandom_range(62, 0);
    endfunction

    task size_limits();
      sd_cfg c = new();
      int min_size = 2048 + $urandom_range(2000, 0);
      int avg_size = min_size + $urandom_range(2000, 0);
      int max_size = avg_size + $urandom_range(3000, 1);
      int forced_before;
      int matched_before;
      start(c);

      // One-bit masks match about every second byte, so with all three sizes
      // at 2048 both reasons meet at the same length.
      forced_before = forced_max;
      matched_before = checked_matches;
      limit_round("sizes at 2048, one-bit masks", 2048, 2048, 2048, one_bit(), one_bit(), 2048);
      if (forced_max == forced_before || checked_matches == matched_before)
        fail($sformatf("sizes at 2048: %0d forced and %0d matching chunks, both are needed",
                       forced_max - forced_before, checked_matches - matched_before));

      limit_round("AVG_SIZE at MIN_SIZE, one-bit loose mask", 2048, 2048, 65536,
                  random_mask(14, 62, 40), one_bit());
      limit_round("zero masks", min_size, avg_size, max_size, 0, 0, min_size, SD_REASON_MATCH);
      limit_round("all-ones masks", 2048, avg_size, max_size, '1, '1, max_size, SD_REASON_MAX);
      limit_round("AVG_SIZE and MAX_SIZE at 65536", 2048, 65536, 65536, random_mask(10, 63, 0),
                  random_mask(9, 63, 0));
      limit_round("low mask bits", min_size, avg_size, max_size, random_mask(9, 15, 0),
                  random_mask(7, 15, 0));

      if (env.gear_build) begin
        byte unsigned zero[];
        longint unsigned constant_hash;
        longint unsigned strict_mask;
        int strict_bit;

        zero = new[1];
        zero[0] = 8'h00;

        // a zero table hashes every window to 0, so every chunk ends at MIN_SIZE
        foreach (env.gear_table[i]) env.gear_table[i] = 0;
        write_gear_table("all zero");
        limit_round("zero Gear table", min_size, avg_size, max_size, random_mask(12, 63, 0),
                    random_mask(8, 63, 0), min_size, SD_REASON_MATCH);

        // One word in every entry makes the hash of any full window the same
        // value. A strict mask on one of its set bits and a loose mask of its
        // clear bits put every cut exactly at AVG_SIZE.
        do begin
          longint unsigned word = random64();
          foreach (env.gear_table[i]) env.gear_table[i] = word;
          sd_model_gear_write(0, word);
          for (int i = 1; i < SD_GEAR_ENTRIES; i++) sd_model_gear_write(i, word);
          constant_hash = phase_hash(zero, 0);
        end while (constant_hash == 0 || constant_hash == '1);
        write_gear_table("one word in every entry");
        do strict_bit = $urandom_range(63, 0); while (!constant_hash[strict_bit]);
        strict_mask = random_mask(6, 63, 0) | (longint'(1) << strict_bit);
        limit_round("constant Gear table", min_size, avg_size, max_size, strict_mask,
                    ~constant_hash & random_mask(20, 63, 0), avg_size, SD_REASON_MATCH);

        foreach (env.gear_table[i]) env.gear_table[i] = 0;
        env.gear_table[$urandom_range(255, 0)] = random64();
        write_gear_table("one nonzero entry");
        limit_round("one nonzero Gear entry", 2048, avg_size, max_size, random_mask(11, 63, 0),
                    random_mask(9, 63, 0));

        foreach (env.gear_table[i]) env.gear_table[i] = longint'(i % 2);
        write_gear_table("entry parity");
        limit_round("parity Gear table", 2048, avg_size, max_size, random_mask(11, 63, 0),
                    random_mask(9, 63, 0));

        foreach (env.gear_table[i]) env.gear_table[i] = random64();
        write_gear_table("random");
        limit_round("random Gear table", min_size, avg_size, max_size, random_mask(11, 62, 40),
                    random_mask(9, 62, 40));
      end
      note($sformatf("%0d chunks forced at MAX_SIZE, %0d checked matches", forced_max, checked_matches));
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // byte_interleave

    // Every accepted beat carries one byte, and the stream changes on every
    // beat while sixteen streams have data.
    bit     watch_beats;
    longint beats_seen;
    longint single_byte_beats;
    longint stream_switches;
    longint beats_of[SD_NUM_STREAMS];

    task watch_input();
      int last_tid = -1;
      forever begin
        @(negedge vif.clk);
        if (!watch_beats || !vif.rst_n || !vif.s_axis_tvalid || !vif.s_axis_tready) continue;
        beats_seen++;
        beats_of[vif.s_axis_tid]++;
        if ($countones(vif.s_axis_tkeep) == 1) single_byte_beats++;
        if (int'(vif.s_axis_tid) != last_tid) stream_switches++;
        last_tid = int'(vif.s_axis_tid);
      end
    endtask

    task byte_interleave();
      sd_cfg c = new();
      byte unsigned shared[];
      sd_seg_policy single = new();
      single.full_percent = 0;
      single.max_bytes = 1;
      single.sparse_percent = 100;
      c.min_size = 2048;
      c.avg_size = 2048 + $urandom_range(512, 0);
      c.max_size = c.avg_size + $urandom_range(2048, 512);
      c.mask_strict = random_mask(9, 62, 40);
      c.mask_loose = random_mask(7, 62, 40);
      env.source.round_robin = 1;
      start(c);
      fork
        watch_input();
      join_none
      watch_beats = 1;

      // streams 0 to 7 carry the same bytes in lockstep
      top.fill_random(shared, $urandom_range(7000, 5000));
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        byte unsigned data[];
        if (s < 8) data = shared;
        else top.fill_random(data, $urandom_range(7000, 5000));
        env.source.send(s, top.make_instance(data, single));
      end
      env.wait_drained();
      watch_beats = 0;

      for (int s = 0; s < SD_NUM_STREAMS; s++)
        if (beats_of[s] == 0) fail($sformatf("no beat of stream %0d", s));
      if (single_byte_beats != beats_seen)
        fail($sformatf("%0d of %0d beats carried one byte", single_byte_beats, beats_seen));
      if (stream_switches < beats_seen * 9 / 10)
        fail($sformatf("the stream changed on only %0d of %0d beats", stream_switches, beats_seen));
      note($sformatf("%0d one-byte beats, the stream changed on %0d", beats_seen, stream_switches));
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // record_stall

    // m_axis_tready is held low for thousands of cycles at a time while a
    // record is waiting, and sixteen streams keep cutting behind it.
    task record_stall();
      sd_cfg c = new();
      int stalls = 0;
      int longest_block = 0;
      top.small_chunks(c);
      env.sink.stall_percent = 0;
      start(c);
      env.sink.ready_percent = 100;
      env.source.max_burst = 8;
      top.multi_traffic(top.scaled(192 * 1024), 2);

      while (env.source.busy() || !env.sb.drained()) begin
        int blocked = 0;
        int wait_cycles = 0;
        int length = $urandom_range(8000, 2000);
        repeat ($urandom_range(3000, 500)) @(posedge vif.clk);
        while (!vif.m_axis_tvalid && wait_cycles < 2000) begin
          @(posedge vif.clk);
          wait_cycles++;
        end
        if (!vif.m_axis_tvalid) continue;
        #2;
        env.sink.stall_left = length;
        stalls++;
        repeat (length - 1) begin
          @(posedge vif.clk);
          #2;
          if (vif.s_axis_tvalid && !vif.s_axis_tready) blocked++;
          if (vif.m_axis_tready) fail("m_axis_tready high during a stall");
        end
        if (blocked > longest_block) longest_block = blocked;
      end
      note($sformatf("%0d stalls of 2000 to 8000 cycles, input held off for up to %0d cycles of one stall",
                     stalls, longest_block));
      if (stalls < 4) fail($sformatf("only %0d stalls with a record waiting", stalls));
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // cut_storm

    // Zero masks cut every stream at exactly MIN_SIZE. Two groups of eight
    // streams carry the same bytes and take turns beat by beat, so eight
    // equal digests reach the index close together at every cut.
    task cut_storm();
      sd_cfg c = new();
      byte unsigned group[2][];
      c.min_size = 2048 + $urandom_range(64, 1);
      c.avg_size = c.min_size + $urandom_range(4000, 0);
      c.max_size = c.avg_size + $urandom_range(4000, 0);
      c.mask_strict = 0;
      c.mask_loose = 0;
      env.source.round_robin = 1;
      start(c);
      env.sink.ready_percent = 100;
      set_mark();
      for (int g = 0; g < 2; g++) top.fill_random(group[g], 16 * c.min_size + $urandom_range(2000, 0));
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        env.source.send(s, top.make_instance(group[s/8], s % 2 == 0 ? full_beats() : scatter()));
      env.wait_drained();
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        expect_chunks(s, c.min_size, SD_REASON_MATCH, "cut storm");
        if (chunk_count(s) < 16) fail($sformatf("only %0d chunks on stream %0d", chunk_count(s), s));
      end
      env.end_checks();
      if (env.counters[SD_CNT_MERGED] == 0) fail("no digest merged in flight");
      note($sformatf("%0d digests merged in flight", env.counters[SD_CNT_MERGED]));
      env.end_test();
    endtask

  endclass

endpackage
