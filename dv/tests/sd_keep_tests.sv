// TKEEP pattern tests of sd_top

`timescale 1ns / 1ps

package sd_keep_tests_pkg;

  import sd_tb_pkg::*;
  import sd_top_tests_pkg::*;

  `include "sd_params.vh"
  `include "sd_regs.vh"

  class sd_keep_tests;
    sd_vif_t     vif;
    sd_top_tests top;
    sd_env       env;

    // beats taken at the port
    bit          watch_beats;
    bit    [7:0] beat_keep    [SD_NUM_STREAMS][$];
    longint      beat_start   [SD_NUM_STREAMS][$];
    int          beat_instance[SD_NUM_STREAMS][$];
    longint      offset_now   [SD_NUM_STREAMS];
    int          instance_now [SD_NUM_STREAMS];
    int          keep_beats   [256];
    int          last_beats   [256];
    int          empty_open_beats;
    int          empty_first_beats;
    int          empty_instances;
    int          empty_last_after_bytes;

    // cuts found at kept position j of a beat with TKEEP k
    int          cut_hits     [256][8];
    int          cut_reasons  [4];
    int          strict_matches;

    function new(sd_vif_t vif);
      this.vif = vif;
    endfunction

    function bit has(string name);
      case (name)
        "keep_cuts", "keep_last": return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    task run(string name);
      top = new(vif);
      env = top.env;
      env.sb.keep_log = 1;
      case (name)
        "keep_cuts": keep_cuts();
        "keep_last": keep_last();
        default:     fail({"unknown test ", name});
      endcase
    endtask

    // Port monitor

    task watch_input();
      forever begin
        @(negedge vif.clk);
        if (!watch_beats || !vif.rst_n || !vif.s_axis_tvalid || !vif.s_axis_tready) continue;
        begin
          int s = int'(vif.s_axis_tid);
          bit [7:0] keep = vif.s_axis_tkeep;
          beat_keep[s].push_back(keep);
          beat_start[s].push_back(offset_now[s]);
          beat_instance[s].push_back(instance_now[s]);
          keep_beats[keep]++;
          if (keep == 0 && !vif.s_axis_tlast) empty_open_beats++;
          if (keep == 0 && !vif.s_axis_tlast && offset_now[s] == 0) empty_first_beats++;
          offset_now[s] += $countones(keep);
          if (vif.s_axis_tlast) begin
            last_beats[keep]++;
            if (offset_now[s] == 0) empty_instances++;
            else if (keep == 0) empty_last_after_bytes++;
            offset_now[s] = 0;
            instance_now[s]++;
          end
        end
      end
    endtask

    // Find the beat that carried the last byte of every MATCH and MAX chunk
    // received so far. Records and beats are both in stream order, and END
    // records separate the instances.
    function void find_cuts();
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        int inst = 0;
        int b = 0;
        for (int i = 0; i < env.sb.received[s].size(); i++) begin
          sd_record r = env.sb.received[s][i];
          longint cut;
          if (r.kind == SD_KIND_END) inst++;
          if (r.kind != SD_KIND_CHUNK || r.reason == SD_REASON_END) continue;
          cut = longint'(r.offset + r.length) - 1;
          while (b < beat_keep[s].size() &&
                 (beat_instance[s][b] < inst ||
                  (beat_instance[s][b] == inst &&
                   beat_start[s][b] + $countones(beat_keep[s][b]) <= cut)))
            b++;
          if (b == beat_keep[s].size() || beat_instance[s][b] != inst || beat_start[s][b] > cut)
            fail($sformatf("stream %0d: cut after byte %0d of instance %0d lies in no beat taken at the port",
                           s, cut, inst));
          cut_hits[beat_keep[s][b]][cut-beat_start[s][b]]++;
          cut_reasons[r.reason]++;
          if (r.reason == SD_REASON_MATCH && r.length < env.cfg.avg_size) strict_matches++;
        end
      end
    endfunction

    // Stimulus

    function void start(sd_cfg c);
      c.randomize_index();
      c.bucket_bits = $urandom_range(11, 8);
      c.chain_limit = 64;
      top.busy_memory();
      env.sink.ready_percent = $urandom_range(100, 60);
    endfunction

    // Beats for count bytes: full beats, then a few random TKEEP patterns
    // that end exactly on the count. Zero beats are mixed in among them.
    function void fill_beats(sd_instance item, int count);
      int sparse = $urandom_range(6, 1);
      while (count > 0) begin
        bit [7:0] keep = 8'hFF;
        if (count <= 8 * sparse) begin
          if (chance(8)) item.keeps.push_back(8'h00);
          do keep = 8'($urandom); while ($countones(keep) > count);
        end
        item.keeps.push_back(keep);
        count -= $countones(keep);
      end
    endfunction

    // ------------------------------------------------------------------
    // keep_cuts

    // One instance of random data whose n-th cut, as the model places it,
    // falls on the kept position given by the n-th target. A target is
    // 8 * TKEEP + position. The instance may start with a zero beat, and it
    // ends on the last cut beat, after a short tail, or on an extra zero beat.
    function sd_instance plan_instance(int share[$], int ending);
      sd_instance item = new();
      byte unsigned data[];
      sd_record cuts[$];
      int at = 0;

      // no chunk is longer than MAX_SIZE, so the first cuts are all MATCH or MAX
      top.fill_random(data, share.size() * env.cfg.max_size + 64);
      top.model_chunks(data, cuts);
      if (chance(50)) item.keeps.push_back(8'h00);
      foreach (share[n]) begin
        bit [7:0] keep = 8'(share[n] / 8);
        int position = share[n] % 8;
        int cut = int'(cuts[n].offset + cuts[n].length) - 1;
        if (cuts[n].reason == SD_REASON_END) fail("the model ended a planned instance early");
        fill_beats(item, cut - position - at);
        if (n == 0 || chance(10)) item.keeps.push_back(8'h00);
        item.keeps.push_back(keep);
        at = cut - position + $countones(keep);
      end

      case (ending)
        0: ;
        1: begin
          int tail = $urandom_range(40, 1);
          fill_beats(item, tail);
          at += tail;
        end
        default: begin
          int tail = $urandom_range(40, 0);
          fill_beats(item, tail);
          item.keeps.push_back(8'h00);
          at += tail;
        end
      endcase

      item.data = new[at];
      foreach (item.data[i]) item.data[i] = data[i];
      item.policy = sd_seg_policy::full();
      item.last = 1;
      return item;
    endfunction

    task keep_cuts();
      sd_cfg c = new();
      int targets[$];
      sd_instance plans[SD_NUM_STREAMS][$];
      int missed = 0;
      int planned = 0;

      // Sizes and masks that cut a few bytes past MIN_SIZE, by either mask
      // or by force at MAX_SIZE.
      c.min_size = 2048;
      c.avg_size = 2048 + $urandom_range(32, 0);
      c.max_size = c.avg_size + $urandom_range(12, 2);
      c.mask_strict = random_mask(6, 62, 40);
      c.mask_loose = random_mask(3, 62, 40);
      start(c);
      top.bring_up(c);
      fork
        watch_input();
      join_none
      watch_beats = 1;

      // 1024 targets, 64 per stream in four instances, and one empty instance
      for (int keep = 1; keep < 256; keep++)
        for (int position = 0; position < $countones(keep); position++)
          targets.push_back(8 * keep + position);
      targets.shuffle();
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        for (int n = 0; n < 4; n++) begin
          int share[$];
          repeat (16) share.push_back(targets.pop_front());
          plans[s].push_back(plan_instance(share, (s + n) % 3));
          planned += share.size();
        end
        begin
          sd_instance empty = new();
          empty.keeps.push_back(8'h00);
          plans[s].insert($urandom_range(4, 0), empty);
        end
      end
      if (targets.size() != 0 || planned != 1024) fail($sformatf("%0d targets planned", planned));

      // The model's stream 15 plans the cuts, so every plan is made before
      // the first beat is sent.
      for (int s = 0; s < SD_NUM_STREAMS; s++)
        foreach (plans[s][n]) env.source.send(s, plans[s][n]);
      env.wait_drained();
      watch_beats = 0;

      find_cuts();
      for (int keep = 0; keep < 256; keep++) begin
        if (keep_beats[keep] == 0) fail($sformatf("no beat with TKEEP %08b", keep));
        for (int position = 0; position < $countones(keep); position++)
          if (cut_hits[keep][position] == 0) missed++;
      end
      if (missed != 0) fail($sformatf("%0d of the 1024 kept positions saw no cut", missed));
      if (strict_matches == 0 || cut_reasons[SD_REASON_MATCH] == strict_matches ||
          cut_reasons[SD_REASON_MAX] == 0)
        fail($sformatf("%0d strict and %0d loose matches and %0d forced cuts, each kind is needed",
                       strict_matches, cut_reasons[SD_REASON_MATCH] - strict_matches,
                       cut_reasons[SD_REASON_MAX]));
      if (empty_open_beats == 0 || empty_first_beats == 0 || empty_instances == 0 ||
          empty_last_after_bytes == 0)
        fail($sformatf("zero TKEEP: %0d beats without TLAST (%0d before the first byte), %0d empty instances, %0d after bytes",
                       empty_open_beats, empty_first_beats, empty_instances, empty_last_after_bytes));
      note($sformatf("every kept position of every TKEEP saw a cut: %0d strict and %0d loose matches and %0d MAX cuts, zero TKEEP on %0d beats without TLAST, %0d empty instances, %0d instances ended by a zero beat",
                     strict_matches, cut_reasons[SD_REASON_MATCH] - strict_matches,
                     cut_reasons[SD_REASON_MAX], empty_open_beats,
                     empty_instances, empty_last_after_bytes));
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // keep_last

    // Instances of 0 to 16 bytes in beats of random TKEEP, each ending on a
    // beat of a chosen TKEEP so that TLAST comes with every pattern, eight
    // times over, and 32 empty instances. The instances go to random streams
    // in random order.
    task keep_last();
      sd_cfg c = new();
      int endings[$];
      top.small_chunks(c);
      start(c);
      top.bring_up(c);
      fork
        watch_input();
      join_none
      watch_beats = 1;

      // 256 stands for an empty instance
      for (int round = 0; round < 8; round++)
        for (int keep = 0; keep < 256; keep++) endings.push_back(keep);
      repeat (32) endings.push_back(256);
      endings.shuffle();
      foreach (endings[i]) begin
        sd_instance item = new();
        bit [7:0] last_keep = 8'(endings[i]);
        int lead = endings[i] == 256 ? 0 : $urandom_range(16 - $countones(last_keep), 0);
        int count = lead;
        if (chance(10)) item.keeps.push_back(8'h00);
        while (count > 0) begin
          bit [7:0] keep;
          do keep = 8'($urandom); while ($countones(keep) > count);
          item.keeps.push_back(keep);
          count -= $countones(keep);
        end
        item.keeps.push_back(last_keep);
        top.fill_random(item.data, lead + $countones(last_keep));
        item.policy = sd_seg_policy::full();
        env.source.send($urandom_range(SD_NUM_STREAMS - 1, 0), item);
      end
      env.wait_drained();
      watch_beats = 0;

      for (int keep = 0; keep < 256; keep++)
        if (last_beats[keep] < 8)
          fail($sformatf("TLAST came with TKEEP %08b on %0d beats", keep, last_beats[keep]));
      if (empty_instances < 32) fail($sformatf("%0d empty instances", empty_instances));
      note($sformatf("%0d instances, %0d of them empty, %0d ended by a zero beat after bytes",
                     endings.size(), empty_instances, empty_last_after_bytes));
      env.finish();
    endtask

  endclass

endpackage
