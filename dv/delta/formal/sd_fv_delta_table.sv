// Anchor table and candidate queue against a shadow of one table entry,
// followed for one target anchor and one target end chosen by the solver
module sd_fv_delta_table (
    input wire        clk,
    input wire        rst_n,
    input wire        anc_valid,
    input wire        other_ready,
    input wire [ 3:0] anc_count,
    input wire [16:0] anc_pos,
    input wire        anc_first,
    input wire        anc_last,
    input wire        anc_base,
    input wire        anc_delta,
    input wire [ 7:0] anc_tag,
    input wire        anc_hit,
    input wire [15:0] anc_hit_pos,
    input wire [31:0] anc_hit_hash,
    input wire [15:0] window_bits,
    input wire        tbl_cand_ready,
    input wire        mark,
    input wire        mark_end
);

  `include "sd_delta_params.vh"

  // Only bit 0 of every window byte is free, as the unit only moves the window.
  reg [127:0] anc_hit_window;
  always @* begin : b_window
    integer i;
    anc_hit_window = 128'd0;
    for (i = 0; i < 16; i = i + 1) anc_hit_window[8*i] = window_bits[i];
  end

  wire         tbl_ready;
  wire         tbl_cand_valid;
  wire         tbl_cand_end;
  wire [ 16:0] tbl_cand_tpos;
  wire [ 15:0] tbl_cand_bpos;
  wire [127:0] tbl_cand_window;
  wire [  7:0] tbl_cand_tag;
  wire [ 16:0] tbl_front_pos;
  wire         tbl_clear_done;
  wire         tbl_clearing;
  wire         tbl_idle;

  // The top forms the anchor ready from all three receivers.
  wire         anc_ready = tbl_ready && other_ready;

  sd_delta_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .anc_valid      (anc_valid),
      .anc_ready      (anc_ready),
      .anc_count      (anc_count),
      .anc_pos        (anc_pos),
      .anc_first      (anc_first),
      .anc_last       (anc_last),
      .anc_base       (anc_base),
      .anc_delta      (anc_delta),
      .anc_tag        (anc_tag),
      .anc_hit        (anc_hit),
      .anc_hit_pos    (anc_hit_pos),
      .anc_hit_hash   (anc_hit_hash),
      .anc_hit_window (anc_hit_window),
      .tbl_ready      (tbl_ready),
      .tbl_cand_valid (tbl_cand_valid),
      .tbl_cand_ready (tbl_cand_ready),
      .tbl_cand_end   (tbl_cand_end),
      .tbl_cand_tpos  (tbl_cand_tpos),
      .tbl_cand_bpos  (tbl_cand_bpos),
      .tbl_cand_window(tbl_cand_window),
      .tbl_cand_tag   (tbl_cand_tag),
      .tbl_front_pos  (tbl_front_pos),
      .tbl_clear_done (tbl_clear_done),
      .tbl_clearing   (tbl_clearing),
      .tbl_idle       (tbl_idle)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end
  wire live = started_q && rst_n;

  wire take = anc_valid && anc_ready;
  wire pop = tbl_cand_valid && tbl_cand_ready;
  wire end_pop = pop && tbl_cand_end;
  wire [3:0] hit_bank = anc_hit_hash[SD_DELTA_INDEX_LSB+:4];
  wire [7:0] hit_word = anc_hit_hash[SD_DELTA_INDEX_LSB+4+:8];
  wire [7:0] hit_check = anc_hit_hash[SD_DELTA_CHECK_LSB+:8];

  // The watched table index is a free constant.
  reg [3:0] watch_bank_q;
  reg [7:0] watch_word_q;
  always @(posedge clk) begin
    watch_bank_q <= watch_bank_q;
    watch_word_q <= watch_word_q;
  end
  wire watched_index = hit_bank == watch_bank_q && hit_word == watch_word_q;

  // Parts at the port, and the delta targets whose end entry is still owed
  reg in_part_q;
  reg part_base_q;
  reg part_delta_q;
  reg [16:0] next_pos_q;
  reg [7:0] target_tag_q;
  reg [1:0] ends_owed_q;
  reg [8:0] since_reset_q;
  reg was_clearing_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_part_q     <= 1'b0;
      part_base_q   <= 1'b0;
      part_delta_q  <= 1'b0;
      next_pos_q    <= 17'd0;
      target_tag_q  <= 8'd0;
      ends_owed_q   <= 2'd0;
      since_reset_q <= 9'd0;
      was_clearing_q <= 1'b1;
    end else begin
      was_clearing_q <= tbl_clearing;
      if (take) begin
        in_part_q    <= !anc_last;
        part_base_q  <= anc_base;
        part_delta_q <= anc_delta;
        next_pos_q   <= anc_pos + 17'd8;
      end
      if (take && anc_delta && anc_first) target_tag_q <= anc_tag;
      ends_owed_q <= ends_owed_q + {1'b0, take && anc_delta && anc_last} - {1'b0, end_pop};
      if (since_reset_q != 9'd256) since_reset_q <= since_reset_q + 9'd1;
    end
  end

  // Anchor unit and store rules. Parts are framed by first and last, with
  // positions in steps of 8 from 0, at most one anchor in a beat and none in
  // its first. A base part starts only behind the end entry of the delta
  // target before it, and a delta target only once that end entry is taken.
  always @* begin
    if (live && anc_valid) begin
      assume (anc_first == !in_part_q);
      assume (!(anc_base && anc_delta));
      assume (anc_count <= 4'd8 && (anc_last || anc_count == 4'd8));
      assume ({1'b0, anc_pos} + {14'd0, anc_count} <= 18'h10000);
      if (anc_first) assume (anc_pos == 17'd0 && !anc_hit);
      else assume (anc_pos == next_pos_q && anc_base == part_base_q && anc_delta == part_delta_q);
      if (anc_hit) begin
        assume ({1'b0, anc_hit_pos} >= anc_pos &&
                {1'b0, anc_hit_pos} < anc_pos + {13'd0, anc_count});
      end
    end
    if (live && take && anc_first && anc_base) assume (!u_table.s1_delta_q && !u_table.s2_delta_q);
    if (live && take && anc_first && anc_delta) assume (ends_owed_q == 2'd0 || end_pop);
  end

  // Shadow of the watched entry as the current base wrote it. It follows the
  // table writes, which happen one cycle after the beat is taken.
  reg clear_pending_q;
  reg insert_pending_q;
  reg [7:0] insert_check_q;
  reg [15:0] insert_pos_q;
  reg shadow_valid_q;
  reg [7:0] shadow_check_q;
  reg [15:0] shadow_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q  <= 1'b0;
      insert_pending_q <= 1'b0;
      insert_check_q   <= 8'd0;
      insert_pos_q     <= 16'd0;
      shadow_valid_q   <= 1'b0;
      shadow_check_q   <= 8'd0;
      shadow_pos_q     <= 16'd0;
    end else begin
      clear_pending_q  <= take && anc_base && anc_first;
      insert_pending_q <= take && anc_base && anc_hit && watched_index;
      insert_check_q   <= hit_check;
      insert_pos_q     <= anc_hit_pos;
      if (clear_pending_q) shadow_valid_q <= 1'b0;
      if (insert_pending_q) begin
        shadow_valid_q <= 1'b1;
        shadow_check_q <= insert_check_q;
        shadow_pos_q   <= insert_pos_q;
      end
    end
  end

  // The watched lookup, one target anchor at the watched index. It reads the
  // table in stage 1 and is tested in stage 2, and a hit is queued with the
  // number of entries ahead of it.
  reg look1_q;
  reg look2_q;
  reg look_hit_q;
  reg queued_q;
  reg [3:0] ahead_q;
  reg [15:0] look_pos_q;
  reg [7:0] look_check_q;
  reg [15:0] look_bpos_q;
  reg [15:0] look_window_q;
  reg [7:0] look_tag_q;

  wire take_look = mark && take && anc_delta && anc_hit && watched_index &&
      !look1_q && !look2_q && !queued_q;
  wire look_hit = shadow_valid_q && shadow_check_q == look_check_q;
  wire look_out = queued_q && pop && ahead_q == 4'd0;
  wire [3:0] level = u_table.q_level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look1_q    <= 1'b0;
      look2_q    <= 1'b0;
      look_hit_q <= 1'b0;
      queued_q   <= 1'b0;
      ahead_q    <= 4'd0;
    end else begin
      look1_q <= take_look;
      look2_q <= look1_q;
      if (look1_q) look_hit_q <= look_hit;
      if (look2_q && look_hit_q) begin
        queued_q <= 1'b1;
        ahead_q  <= level - {3'd0, pop};
      end else if (look_out) begin
        queued_q <= 1'b0;
      end else if (queued_q && pop) begin
        ahead_q <= ahead_q - 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_look) begin
      look_pos_q    <= anc_hit_pos;
      look_check_q  <= hit_check;
      look_window_q <= window_bits;
      look_tag_q    <= target_tag_q;
    end
    if (look1_q) look_bpos_q <= shadow_pos_q;
  end

  // the watched target end, queued behind any candidate of its last beat
  reg end1_q;
  reg end2_q;
  reg end_queued_q;
  reg [3:0] end_ahead_q;
  reg [16:0] end_pos_q;
  reg [7:0] end_tag_q;

  wire take_end = mark_end && take && anc_delta && anc_last && !end1_q && !end2_q && !end_queued_q;
  wire end_out = end_queued_q && pop && end_ahead_q == 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end1_q       <= 1'b0;
      end2_q       <= 1'b0;
      end_queued_q <= 1'b0;
      end_ahead_q  <= 4'd0;
    end else begin
      end1_q <= take_end;
      end2_q <= end1_q;
      if (end2_q) begin
        end_queued_q <= 1'b1;
        end_ahead_q  <= level - {3'd0, pop} + {3'd0, u_table.s2_hit};
      end else if (end_out) begin
        end_queued_q <= 1'b0;
      end else if (end_queued_q && pop) begin
        end_ahead_q <= end_ahead_q - 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_end) begin
      end_pos_q <= anc_pos + {13'd0, anc_count};
      end_tag_q <= anc_first ? anc_tag : target_tag_q;
    end
  end

  // positions of the delta beats in the two stages
  reg [16:0] stage1_pos_q;
  reg [16:0] stage2_pos_q;
  reg [3:0] stage2_count_q;
  reg stage2_last_q;

  always @(posedge clk) begin
    stage1_pos_q   <= anc_pos;
    stage2_pos_q   <= stage1_pos_q;
    stage2_count_q <= u_table.s1_count_q;
    stage2_last_q  <= u_table.s1_last_q;
  end

  // candidate hold and front history
  reg stalled_q;
  reg [169:0] cand_q;
  reg [16:0] front_q;
  reg restart_q;
  wire [169:0] cand = {tbl_cand_end, tbl_cand_tpos, tbl_cand_bpos, tbl_cand_window, tbl_cand_tag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      cand_q    <= 170'd0;
      front_q   <= 17'd0;
      restart_q <= 1'b0;
    end else begin
      stalled_q <= tbl_cand_valid && !tbl_cand_ready;
      cand_q    <= cand;
      front_q   <= tbl_front_pos;
      restart_q <= take && anc_delta && anc_first;
    end
  end

  always @* begin
    if (live) begin
      // clear after reset, exactly 256 cycles, with the port held
      assert (tbl_clearing == (since_reset_q != 9'd256));
      assert (tbl_clear_done == !was_clearing_q);
      if (tbl_clearing) assert (!tbl_ready && !tbl_cand_valid);

      // candidates hold until taken, with the tag of the current target
      if (stalled_q) assert (tbl_cand_valid && cand == cand_q);
      assert (tbl_cand_tag == target_tag_q);

      // one end entry per delta target
      if (end_pop) assert (ends_owed_q != 2'd0);

      // The front rises within a target and restarts at the next. The watched
      // anchor stays at or above it until its lookup is done.
      if (restart_q) assert (tbl_front_pos == 17'd0);
      else assert (tbl_front_pos >= front_q);
      if (look1_q || look2_q) assert (tbl_front_pos <= {1'b0, look_pos_q});

      // The watched lookup hits exactly when the current base wrote the entry
      // with the same check field, and its candidate leaves in its turn with
      // the base position of the base anchor written last. No end entry
      // leaves while it is pending.
      if (look2_q) assert (u_table.s2_hit == look_hit_q);
      if (look_out) begin
        assert (!tbl_cand_end && tbl_cand_tpos == {1'b0, look_pos_q});
        assert (tbl_cand_bpos == look_bpos_q && tbl_cand_tag == look_tag_q);
        assert (tbl_cand_window == tbl_window(look_window_q));
      end
      if (look1_q || look2_q || queued_q) assert (!end_pop);

      // the watched end entry leaves in its turn with the target length
      if (end2_q) assert (u_table.s2_end);
      if (end_out) assert (tbl_cand_end && tbl_cand_tpos == end_pos_q && tbl_cand_tag == end_tag_q);
    end
  end

  // Induction. The stage registers hold the watched beats, the queue holds
  // its entries in order, and the watched table word agrees with the shadow
  // once the reset clear has passed it. An entry of an older base survives
  // only while its word has not been cleared by a later base start.
  wire [33:0] bank_word[0:15];
  wire [33:0] bank_read[0:15];
  genvar b;
  generate
    for (b = 0; b < 16; b = b + 1) begin : g_peek
      assign bank_word[b] = u_table.g_bank[b].u_ram.u_model.mem_q[watch_word_q];
      assign bank_read[b] = u_table.g_bank[b].u_ram.u_model.ram_rdata;
    end
  endgenerate

  wire [33:0] word = bank_word[watch_bank_q];
  wire word_valid = word[32];
  wire [7:0] word_epoch = word[31:24];
  wire [7:0] epoch = u_table.epoch_q;
  wire [7:0] word_age = epoch - word_epoch;
  wire [7:0] word_distance = watch_word_q - word_epoch;
  wire word_cleared = !u_table.clearing_q || u_table.clear_word_q > watch_word_q;
  wire [2:0] look_slot = u_table.q_rd_q + ahead_q[2:0];
  wire [2:0] end_slot = u_table.q_rd_q + end_ahead_q[2:0];
  wire [3:0] s1_claim = {3'd0, u_table.s1_lookup_q} + {3'd0, u_table.s1_delta_q && u_table.s1_last_q};
  wire [3:0] s2_claim = {3'd0, u_table.s2_lookup_q} + {3'd0, u_table.s2_end};
  reg [3:0] ends_queued;
  reg end_ahead_of_look;
  reg end_inside;
  integer k;

  always @* begin
    ends_queued = 4'd0;
    end_ahead_of_look = 1'b0;
    end_inside = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      if (k < level && u_table.q_end_q[u_table.q_rd_q+k[2:0]]) begin
        ends_queued = ends_queued + 4'd1;
        if (k + 1 < level) end_inside = 1'b1;
        if (!queued_q || k < ahead_q) end_ahead_of_look = 1'b1;
      end
    end
  end

  always @* begin
    if (live) begin
      // clear and epoch
      if (u_table.clearing_q) begin
        assert ({1'b0, u_table.clear_word_q} == since_reset_q[8:0]);
        assert (epoch == 8'd0 && !shadow_valid_q && !in_part_q);
        assert (!u_table.s1_clear_q && !u_table.s1_insert_q && !u_table.s1_delta_q);
        assert (!u_table.s2_delta_q && !u_table.s2_lookup_q && level == 4'd0);
      end
      if (word_cleared) begin
        if (shadow_valid_q) begin
          assert (word_valid && word_epoch == epoch);
          assert (word[23:16] == shadow_check_q && word[15:0] == shadow_pos_q);
        end else begin
          assert (!(word_valid && word_epoch == epoch));
        end
        if (word_valid && word_age != 8'd0) assert (word_distance == 8'd0 || word_distance > word_age);
      end

      // stage registers
      assert (u_table.s1_clear_q == clear_pending_q);
      if (insert_pending_q) begin
        assert (u_table.s1_insert_q && u_table.s1_bank_q == watch_bank_q);
        assert (u_table.s1_word_q == watch_word_q && u_table.s1_check_q == insert_check_q);
        assert (u_table.s1_hit_pos_q == insert_pos_q);
      end else if (u_table.s1_insert_q) begin
        assert (u_table.s1_bank_q != watch_bank_q || u_table.s1_word_q != watch_word_q);
      end
      if (u_table.s1_clear_q || u_table.s1_insert_q) assert (!u_table.s1_delta_q);
      assert (!(u_table.s1_clear_q && u_table.s1_insert_q));
      if (u_table.s1_lookup_q) assert (u_table.s1_delta_q);
      if (u_table.s2_lookup_q) assert (u_table.s2_delta_q);
      if (u_table.s1_delta_q && !u_table.s1_last_q) assert (in_part_q && part_delta_q);
      if (in_part_q && part_base_q) assert (!u_table.s1_delta_q && !u_table.s2_delta_q);
      if (look1_q) begin
        assert (u_table.s1_lookup_q && u_table.s1_bank_q == watch_bank_q);
        assert (u_table.s1_word_q == watch_word_q && u_table.s1_check_q == look_check_q);
        assert (u_table.s1_hit_pos_q == look_pos_q && u_table.s1_window_q == tbl_window(look_window_q));
        assert (u_table.s1_pos_q + {13'd0, u_table.s1_count_q} > {1'b0, look_pos_q});
        assert (look_tag_q == target_tag_q && part_delta_q);
        assert (u_table.s1_pos_q == next_pos_q - 17'd8 && u_table.s1_pos_q <= {1'b0, look_pos_q});
      end
      if (look2_q) begin
        assert (u_table.s2_lookup_q && u_table.s2_bank_q == watch_bank_q);
        assert (u_table.s2_check_q == look_check_q && u_table.s2_hit_pos_q == look_pos_q);
        assert (u_table.s2_window_q == tbl_window(look_window_q));
        assert (u_table.s2_front_q > {1'b0, look_pos_q});
        assert (look_tag_q == target_tag_q);
        assert (bank_read[watch_bank_q] == word && look_bpos_q == shadow_pos_q);
        assert (look_hit_q == (shadow_valid_q && shadow_check_q == look_check_q));
      end
      if (look1_q || look2_q) assert (!u_table.s1_clear_q && !u_table.s1_insert_q && ends_queued == 4'd0);
      if (look1_q) assert (!u_table.s2_delta_q || u_table.s2_front_q <= u_table.s1_pos_q);
      if (look1_q) assert (tbl_front_pos <= u_table.s1_pos_q);
      if (u_table.s1_delta_q && u_table.s2_delta_q) begin
        assert (u_table.s2_front_q == u_table.s1_pos_q && !stage2_last_q && stage2_pos_q + 17'd8 == stage1_pos_q);
      end
      if (u_table.s1_delta_q) begin
        assert (u_table.s1_pos_q == stage1_pos_q && stage1_pos_q[2:0] == 3'd0);
        assert (u_table.s1_count_q <= 4'd8 && (u_table.s1_last_q || u_table.s1_count_q == 4'd8));
      end
      if (u_table.s2_delta_q) begin
        assert (u_table.s2_front_q == stage2_pos_q + {13'd0, stage2_count_q} && stage2_pos_q[2:0] == 3'd0);
        assert (u_table.s2_last_q == stage2_last_q && stage2_count_q <= 4'd8);
        assert ({1'b0, stage2_pos_q} + {14'd0, stage2_count_q} <= 18'h10000);
        assert (tbl_front_pos <= stage2_pos_q);
        if (!u_table.s1_delta_q && !stage2_last_q) begin
          assert (in_part_q && part_delta_q && next_pos_q == stage2_pos_q + 17'd8);
        end
      end
      if (u_table.s1_delta_q && !u_table.s1_last_q) assert (next_pos_q == stage1_pos_q + 17'd8);
      if (in_part_q) assert (next_pos_q[2:0] == 3'd0 && next_pos_q <= 17'h10000);
      if (in_part_q && part_delta_q) assert (tbl_front_pos <= next_pos_q);
      if (restart_q) assert (!u_table.s2_delta_q && u_table.s1_delta_q && u_table.s1_pos_q == 17'd0);
      if (u_table.s1_delta_q) begin
        assert (tbl_front_pos <= u_table.s1_pos_q);
        assert ({1'b0, u_table.s1_pos_q} + {14'd0, u_table.s1_count_q} <= 18'h10000);
      end
      if (u_table.s2_delta_q) assert (tbl_front_pos <= u_table.s2_front_q);
      if (end1_q) begin
        assert (u_table.s1_delta_q && u_table.s1_last_q);
        assert (u_table.s1_pos_q + {13'd0, u_table.s1_count_q} == end_pos_q);
        assert (end_tag_q == target_tag_q);
      end
      if (end2_q) assert (u_table.s2_delta_q && u_table.s2_last_q && u_table.s2_front_q == end_pos_q);
      if (end2_q || end_queued_q) assert (end_tag_q == target_tag_q);
      if (end1_q || end2_q || end_queued_q) assert (ends_owed_q == 2'd1);

      // queue
      assert (level <= 4'd8 && u_table.q_wr_q == u_table.q_rd_q + level[2:0]);
      assert (level + s1_claim + s2_claim <= 4'd8);
      assert (ends_owed_q == {1'b0, ends_queued[1:0]} + {1'b0, u_table.s1_delta_q && u_table.s1_last_q} +
              {1'b0, u_table.s2_end});
      assert (ends_queued <= 4'd1 && ends_owed_q <= 2'd1);
      if (ends_owed_q != 2'd0) assert (!(in_part_q && part_delta_q));
      if (ends_queued != 4'd0) assert (!end_inside && !u_table.s1_delta_q && !u_table.s2_delta_q);
      if (u_table.s2_end) assert (!u_table.s1_delta_q);
      if (level != 4'd0 || u_table.s1_delta_q || u_table.s2_delta_q) begin
        assert (ends_owed_q == 2'd1 || (in_part_q && part_delta_q));
      end
      assert ({1'b0, look1_q} + {1'b0, look2_q} + {1'b0, queued_q} <= 2'd1);
      assert ({1'b0, end1_q} + {1'b0, end2_q} + {1'b0, end_queued_q} <= 2'd1);
      if (queued_q) begin
        assert (ahead_q < level && !end_ahead_of_look);
        assert (!u_table.q_end_q[look_slot] && u_table.q_tpos_q[look_slot] == {1'b0, look_pos_q});
        assert (u_table.q_bpos_q[look_slot] == look_bpos_q);
        assert (u_table.q_window_q[look_slot] == tbl_window(look_window_q));
        assert (look_tag_q == target_tag_q);
      end
      if (end_queued_q) begin
        assert (end_ahead_q < level);
        assert (u_table.q_end_q[end_slot] && u_table.q_tpos_q[end_slot] == end_pos_q);
      end
    end
  end

  function automatic [127:0] tbl_window(input [15:0] bits);
    integer i;
    begin
      tbl_window = 128'd0;
      for (i = 0; i < 16; i = i + 1) tbl_window[8*i] = bits[i];
    end
  endfunction

endmodule
