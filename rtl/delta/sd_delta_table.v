// Anchor table and candidate queue. Base anchors are written into a
// direct-mapped table of 4,096 entries in sixteen one-port banks, and delta
// target anchors read it back, one access per cycle in stage 1, with the hit
// test and the queue write in stage 2. Every entry carries the epoch of the base
// that wrote it. The epoch advances at the first beat of every base part, which
// also clears that epoch's word in every bank, so an entry is always rewritten
// before its epoch comes round again.
module sd_delta_table (
    input wire clk,
    input wire rst_n,

    // anchor beats
    input  wire         anc_valid,
    input  wire         anc_ready,
    input  wire [  3:0] anc_count,
    input  wire [ 16:0] anc_pos,
    input  wire         anc_first,
    input  wire         anc_last,
    input  wire         anc_base,
    input  wire         anc_delta,
    input  wire [  7:0] anc_tag,
    input  wire         anc_hit,
    input  wire [ 15:0] anc_hit_pos,
    // Bits 7:0 are the anchor test and bits 31:28 are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 31:0] anc_hit_hash,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [127:0] anc_hit_window,
    output wire         tbl_ready,

    // candidates
    output wire         tbl_cand_valid,
    input  wire         tbl_cand_ready,
    output wire         tbl_cand_end,
    output wire [ 16:0] tbl_cand_tpos,
    output wire [ 15:0] tbl_cand_bpos,
    output wire [127:0] tbl_cand_window,
    output wire [  7:0] tbl_cand_tag,
    output wire [ 16:0] tbl_front_pos,

    output wire tbl_clear_done,
    output wire tbl_clearing,
    output wire tbl_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_delta_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = SD_DELTA_TABLE_BANKS;
  localparam integer BANK_W = SD_DELTA_TABLE_BANK_W;
  localparam integer WORD_AW = SD_DELTA_TABLE_WORD_AW;
  localparam integer EPOCH_W = SD_DELTA_EPOCH_W;
  localparam integer CHECK_W = SD_DELTA_CHECK_W;
  localparam integer BPOS_W = SD_DELTA_BPOS_W;
  localparam integer POS_W = SD_DELTA_POS_W;
  localparam integer TAG_W = SD_DELTA_TAG_W;
  localparam integer WINDOW_W = SD_DELTA_WINDOW_W;
  localparam integer DEPTH = SD_DELTA_CAND_DEPTH;
  localparam integer PTR_W = 3;
  localparam integer LEVEL_W = PTR_W + 1;

  // table word: spare, valid, epoch, check, base position
  localparam integer ENTRY_W = 34;
  localparam integer VALID_BIT = 32;
  localparam integer EPOCH_LSB = 24;
  localparam integer CHECK_LSB = 16;

  localparam [WORD_AW-1:0] WORD_LAST = {WORD_AW{1'b1}};
  localparam integer ROOM = DEPTH - 2;
  localparam [LEVEL_W-1:0] LEVEL_ROOM = ROOM[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;

  integer i;

  wire anc_take = anc_valid && anc_ready;

  // reset clear of every bank
  reg clearing_q;
  reg [WORD_AW-1:0] clear_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q   <= 1'b1;
      clear_word_q <= {WORD_AW{1'b0}};
    end else if (clearing_q) begin
      clear_word_q <= clear_word_q + 1'b1;
      if (clear_word_q == WORD_LAST) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // stage 1, table access. The first beat of a part never holds an anchor, so
  // its access slot takes the epoch clear and a base start costs no cycle.
  reg s1_clear_q;
  reg s1_insert_q;
  reg s1_lookup_q;
  reg s1_delta_q;
  reg s1_last_q;
  reg [POS_W-1:0] s1_pos_q;
  reg [3:0] s1_count_q;
  reg [BANK_W-1:0] s1_bank_q;
  reg [WORD_AW-1:0] s1_word_q;
  reg [CHECK_W-1:0] s1_check_q;
  reg [BPOS_W-1:0] s1_hit_pos_q;
  reg [WINDOW_W-1:0] s1_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_clear_q  <= 1'b0;
      s1_insert_q <= 1'b0;
      s1_lookup_q <= 1'b0;
      s1_delta_q  <= 1'b0;
      s1_last_q   <= 1'b0;
    end else begin
      s1_clear_q  <= anc_take && anc_base && anc_first;
      s1_insert_q <= anc_take && anc_base && anc_hit;
      s1_lookup_q <= anc_take && anc_delta && anc_hit;
      s1_delta_q  <= anc_take && anc_delta;
      s1_last_q   <= anc_last;
    end
  end

  always @(posedge clk) begin
    if (anc_take) begin
      s1_pos_q <= anc_pos;
      s1_count_q <= anc_count;
      s1_bank_q <= anc_hit_hash[SD_DELTA_INDEX_LSB+:BANK_W];
      s1_word_q <= anc_hit_hash[SD_DELTA_INDEX_LSB+BANK_W+:WORD_AW];
      s1_check_q <= anc_hit_hash[SD_DELTA_CHECK_LSB+:CHECK_W];
      s1_hit_pos_q <= anc_hit_pos;
      s1_window_q <= anc_hit_window;
    end
  end

  // epoch of the current base
  reg  [EPOCH_W-1:0] epoch_q;
  wire [EPOCH_W-1:0] epoch_next = epoch_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= {EPOCH_W{1'b0}};
    end else if (s1_clear_q) begin
      epoch_q <= epoch_next;
    end
  end

  // bank ports, a wipe clears the valid bit of one word in every bank
  wire wipe = clearing_q || s1_clear_q;
  wire table_we = wipe || s1_insert_q;
  wire [WORD_AW-1:0] table_addr = clearing_q ? clear_word_q : s1_clear_q ? epoch_next : s1_word_q;
  wire [ENTRY_W-1:0] table_wdata = {1'b0, !wipe, epoch_q, s1_check_q, s1_hit_pos_q};
  wire [ENTRY_W-1:0] bank_rdata[0:BANKS-1];

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire bank_en = wipe || ((s1_insert_q || s1_lookup_q) && s1_bank_q == b[BANK_W-1:0]);

      sd_ram_1p #(
          .WIDTH (ENTRY_W),
          .DEPTH (SD_DELTA_TABLE_WORDS),
          .ADDR_W(WORD_AW)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_en),
          .ram_we   (table_we),
          .ram_addr (table_addr),
          .ram_wdata(table_wdata),
          .ram_rdata(bank_rdata[b])
      );
    end
  endgenerate

  // stage 2, hit test
  reg s2_lookup_q;
  reg s2_delta_q;
  reg s2_last_q;
  reg [POS_W-1:0] s2_front_q;
  reg [BANK_W-1:0] s2_bank_q;
  reg [CHECK_W-1:0] s2_check_q;
  reg [BPOS_W-1:0] s2_hit_pos_q;
  reg [WINDOW_W-1:0] s2_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_lookup_q <= 1'b0;
      s2_delta_q  <= 1'b0;
      s2_last_q   <= 1'b0;
    end else begin
      s2_lookup_q <= s1_lookup_q;
      s2_delta_q  <= s1_delta_q;
      s2_last_q   <= s1_last_q;
    end
  end

  always @(posedge clk) begin
    if (s1_delta_q) begin
      s2_front_q <= s1_pos_q + {{(POS_W - 4) {1'b0}}, s1_count_q};
      s2_bank_q <= s1_bank_q;
      s2_check_q <= s1_check_q;
      s2_hit_pos_q <= s1_hit_pos_q;
      s2_window_q <= s1_window_q;
    end
  end

  // The epoch cannot move between a lookup and its hit test, because a base
  // part never starts inside a delta target.
  wire [ENTRY_W-1:0] s2_entry = bank_rdata[s2_bank_q];
  wire s2_hit = s2_lookup_q && s2_entry[VALID_BIT] &&
      s2_entry[EPOCH_LSB+:EPOCH_W] == epoch_q &&
      s2_entry[CHECK_LSB+:CHECK_W] == s2_check_q;
  wire s2_end = s2_delta_q && s2_last_q;

  // candidate queue, a candidate and an end entry can enter together
  reg [DEPTH-1:0] q_end_q;
  reg [POS_W-1:0] q_tpos_q[0:DEPTH-1];
  reg [BPOS_W-1:0] q_bpos_q[0:DEPTH-1];
  reg [WINDOW_W-1:0] q_window_q[0:DEPTH-1];
  reg [PTR_W-1:0] q_wr_q;
  reg [PTR_W-1:0] q_rd_q;
  reg [LEVEL_W-1:0] q_level_q;

  wire q_pop = tbl_cand_valid && tbl_cand_ready;
  wire [PTR_W-1:0] q_end_slot = s2_hit ? q_wr_q + PTR_ONE : q_wr_q;
  wire [LEVEL_W-1:0] q_push_count = {{(LEVEL_W - 1) {1'b0}}, s2_hit} + {{(LEVEL_W - 1) {1'b0}}, s2_end};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr_q <= {PTR_W{1'b0}};
      q_rd_q <= {PTR_W{1'b0}};
      q_level_q <= {LEVEL_W{1'b0}};
      q_end_q <= {DEPTH{1'b0}};
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (s2_hit && q_wr_q == i[PTR_W-1:0]) begin
          q_end_q[i] <= 1'b0;
        end
        if (s2_end && q_end_slot == i[PTR_W-1:0]) begin
          q_end_q[i] <= 1'b1;
        end
      end
      q_wr_q <= q_wr_q + q_push_count[PTR_W-1:0];
      if (q_pop) begin
        q_rd_q <= q_rd_q + PTR_ONE;
      end
      q_level_q <= q_level_q + q_push_count - (q_pop ? LEVEL_ONE : {LEVEL_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (s2_hit && q_wr_q == i[PTR_W-1:0]) begin
        q_tpos_q[i]   <= {1'b0, s2_hit_pos_q};
        q_bpos_q[i]   <= s2_entry[BPOS_W-1:0];
        q_window_q[i] <= s2_window_q;
      end
      if (s2_end && q_end_slot == i[PTR_W-1:0]) begin
        q_tpos_q[i]   <= s2_front_q;
        q_bpos_q[i]   <= {BPOS_W{1'b0}};
        q_window_q[i] <= {WINDOW_W{1'b0}};
      end
    end
  end

  assign tbl_cand_valid = q_level_q != {LEVEL_W{1'b0}};
  assign tbl_cand_end = q_end_q[q_rd_q];
  assign tbl_cand_tpos = q_tpos_q[q_rd_q];
  assign tbl_cand_bpos = q_bpos_q[q_rd_q];
  assign tbl_cand_window = q_window_q[q_rd_q];

  // Only one delta target is in the queue at a time, and its tag also goes
  // out while the queue is empty, for a literal flush ahead of any entry.
  reg [TAG_W-1:0] target_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_tag_q <= {TAG_W{1'b0}};
    end else if (anc_take && anc_delta && anc_first) begin
      target_tag_q <= anc_tag;
    end
  end

  assign tbl_cand_tag = target_tag_q;

  // lookup front, cleared when the next delta target starts
  reg [POS_W-1:0] front_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q <= {POS_W{1'b0}};
    end else if (anc_take && anc_delta && anc_first) begin
      front_q <= {POS_W{1'b0}};
    end else if (s2_delta_q) begin
      front_q <= s2_front_q;
    end
  end

  assign tbl_front_pos = front_q;

  // Every beat in flight may still add a candidate and an end entry, so a
  // delta target beat is taken only with room for two more behind them.
  wire [LEVEL_W-1:0] s1_claim = {{(LEVEL_W - 1) {1'b0}}, s1_lookup_q} +
      {{(LEVEL_W - 1) {1'b0}}, s1_delta_q && s1_last_q};
  wire [LEVEL_W-1:0] s2_claim = {{(LEVEL_W - 1) {1'b0}}, s2_lookup_q} +
      {{(LEVEL_W - 1) {1'b0}}, s2_end};
  wire q_room = q_level_q + s1_claim + s2_claim <= LEVEL_ROOM;

  // The input port opens a cycle after the clear ends, together with the
  // registered STATUS, so no beat is taken while STATUS still reads CLEARING.
  reg clear_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_done_q <= 1'b0;
    end else begin
      clear_done_q <= !clearing_q;
    end
  end

  assign tbl_ready = !clearing_q && (q_room || !anc_delta);
  assign tbl_clear_done = clear_done_q;
  assign tbl_clearing = clearing_q;
  assign tbl_idle = !clearing_q && !tbl_cand_valid && !s1_clear_q && !s1_insert_q &&
      !s1_delta_q && !s2_delta_q;

endmodule
