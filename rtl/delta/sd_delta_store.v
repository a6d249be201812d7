// Base buffer and target window of the delta engine. The base buffer holds
// 64 KiB in words of 32 bytes, split into even and odd banks so that an
// unaligned 8-byte read takes one word from each in the same cycle. Base beats
// are gathered four at a time because the macros have no write mask. The
// target window keeps the last 8 KiB of a delta target as even and odd 8-byte
// words in 1R1W register files, written one beat per cycle while the match unit
// reads it.
module sd_delta_store (
    input wire clk,
    input wire rst_n,

    // anchor beats
    input  wire        anc_valid,
    input  wire        anc_ready,
    input  wire [63:0] anc_data,
    input  wire [ 3:0] anc_count,
    input  wire [16:0] anc_pos,
    input  wire        anc_first,
    input  wire        anc_last,
    input  wire        anc_base,
    input  wire        anc_delta,
    output wire        st_ready,

    // match unit reads
    input  wire        mt_base_rd_valid,
    input  wire [15:0] mt_base_rd_addr,
    output reg  [63:0] st_base_rd_data,
    input  wire        mt_twin_rd_valid,
    // The window is addressed modulo its size.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [16:0] mt_twin_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [63:0] st_twin_rd_data,
    output reg  [16:0] st_twin_wpos,
    output reg         st_twin_done,
    output reg  [16:0] st_base_len,
    input  wire [16:0] mt_free_pos,
    input  wire        mt_base_free,
    input  wire        mt_idle,
    input  wire        tbl_end_taken,

    output wire st_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_delta_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = SD_DELTA_POS_W;
  localparam integer BEAT_W = SD_DELTA_BEAT_W;
  localparam integer COUNT_W = SD_DELTA_COUNT_W;

  // base buffer: 2,048 words of 32 bytes, even and odd banks of four macros
  localparam integer BASE_WORD_W = 256;
  localparam integer BASE_WORD_AW = 11;
  localparam integer BASE_HALF_AW = BASE_WORD_AW - 1;
  localparam integer BASE_MACROS = 4;
  localparam integer BASE_MACRO_AW = 8;
  localparam integer BASE_MACRO_SEL_W = 2;

  // target window: 1,024 words of 8 bytes, even and odd banks of four macros
  localparam integer TWIN_WORD_AW = SD_DELTA_TWIN_AW - 3;
  localparam integer TWIN_HALF_AW = TWIN_WORD_AW - 1;
  localparam integer TWIN_MACROS = 4;
  localparam integer TWIN_MACRO_AW = 7;
  localparam integer TWIN_MACRO_SEL_W = 2;

  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [POS_W:0] BEAT_SPAN = SD_DELTA_BEAT_BYTES[POS_W:0];
  localparam [POS_W:0] TWIN_SPAN = SD_DELTA_TWIN_BYTES[POS_W:0];

  integer i;

  wire anc_take = anc_valid && anc_ready;
  wire base_take = anc_take && anc_base;
  wire twin_take = anc_take && anc_delta;

  // Delta targets taken whose end entry the match unit has not taken. The
  // match unit sees a job only from its first queue entry, so mt_base_free
  // alone would let the next base in behind a target still in the lookup.
  reg [1:0] targets_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      targets_open_q <= 2'd0;
    end else if (twin_take && anc_first && !tbl_end_taken) begin
      targets_open_q <= targets_open_q + 2'd1;
    end else if (tbl_end_taken && !(twin_take && anc_first)) begin
      targets_open_q <= targets_open_q - 2'd1;
    end
  end

  // input holds
  wire hold_base = anc_first && anc_base && (!mt_base_free || targets_open_q != 2'd0);
  wire hold_twin_first = anc_first && anc_delta && !mt_idle;
  wire hold_twin_room = anc_delta &&
      ({1'b0, anc_pos} + BEAT_SPAN > {1'b0, mt_free_pos} + TWIN_SPAN);

  assign st_ready = !(hold_base || hold_twin_first || hold_twin_room);

  // base gather, one word write per four beats or at the part end
  wire [1:0] base_lane = anc_pos[4:3];
  wire base_lane_top = base_lane == 2'd3;
  wire base_beat_full = anc_count != COUNT_ZERO;
  wire base_flush = (base_lane_top && base_beat_full) ||
      (anc_last && (base_beat_full || base_lane != 2'd0));

  reg [BASE_WORD_W-1:0] gather_q;
  reg gather_open_q;
  reg base_wr_q;
  reg [BASE_WORD_AW-1:0] base_wr_word_q;
  reg [POS_W-1:0] base_len_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_open_q <= 1'b0;
      base_wr_q <= 1'b0;
      base_len_next_q <= {POS_W{1'b0}};
      st_base_len <= {POS_W{1'b0}};
    end else begin
      base_wr_q <= base_take && base_flush;
      if (base_take) begin
        gather_open_q <= !base_flush && !anc_last;
      end
      if (base_take && anc_last) begin
        base_len_next_q <= anc_pos + {{(POS_W - COUNT_W) {1'b0}}, anc_count};
      end

      // The match unit may still finish the last job after it frees the
      // base, so the length changes only when the next delta target starts.
      if (twin_take && anc_first) begin
        st_base_len <= base_len_next_q;
      end
    end
  end

  always @(posedge clk) begin
    if (base_take) begin
      for (i = 0; i < 4; i = i + 1) begin
        if (base_lane == i[1:0]) begin
          gather_q[i*BEAT_W+:BEAT_W] <= anc_data;
        end
      end
      base_wr_word_q <= anc_pos[15:5];
    end
  end

  // base read request stage
  reg base_rd1_q;
  reg [15:0] base_rd1_addr_q;
  reg base_rd2_q;
  reg [5:0] base_rd2_offset_q;
  reg [BASE_MACRO_SEL_W-1:0] base_rd2_even_sel_q;
  reg [BASE_MACRO_SEL_W-1:0] base_rd2_odd_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_rd1_q <= 1'b0;
      base_rd2_q <= 1'b0;
    end else begin
      base_rd1_q <= mt_base_rd_valid;
      base_rd2_q <= base_rd1_q;
    end
  end

  // The word after an odd word is the next even word, one index up.
  wire [BASE_HALF_AW-1:0] base_rd_odd_index = base_rd1_addr_q[15:6];
  wire [BASE_HALF_AW-1:0] base_rd_even_index = base_rd1_addr_q[15:6] +
      {{(BASE_HALF_AW - 1) {1'b0}}, base_rd1_addr_q[5]};

  always @(posedge clk) begin
    if (mt_base_rd_valid) begin
      base_rd1_addr_q <= mt_base_rd_addr;
    end
    if (base_rd1_q) begin
      base_rd2_offset_q   <= base_rd1_addr_q[5:0];
      base_rd2_even_sel_q <= base_rd_even_index[BASE_HALF_AW-1-:BASE_MACRO_SEL_W];
      base_rd2_odd_sel_q  <= base_rd_odd_index[BASE_HALF_AW-1-:BASE_MACRO_SEL_W];
    end
  end

  // base macros
  wire [BASE_HALF_AW-1:0] base_wr_index = base_wr_word_q[BASE_WORD_AW-1:1];
  wire [BASE_WORD_W-1:0] base_rdata[0:2*BASE_MACROS-1];

  genvar g;
  genvar m;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_base_bank
      wire [BASE_HALF_AW-1:0] rd_index = g == 0 ? base_rd_even_index : base_rd_odd_index;
      for (m = 0; m < BASE_MACROS; m = m + 1) begin : g_macro
        wire wr_sel = base_wr_q && base_wr_word_q[0] == g[0] &&
            base_wr_index[BASE_HALF_AW-1-:BASE_MACRO_SEL_W] == m[BASE_MACRO_SEL_W-1:0];
        wire rd_sel = base_rd1_q &&
            rd_index[BASE_HALF_AW-1-:BASE_MACRO_SEL_W] == m[BASE_MACRO_SEL_W-1:0];

        sd_ram_1p #(
            .WIDTH (BASE_WORD_W),
            .DEPTH (256),
            .ADDR_W(BASE_MACRO_AW)
        ) u_ram (
            .clk      (clk),
            .ram_en   (wr_sel || rd_sel),
            .ram_we   (wr_sel),
            .ram_addr (wr_sel ? base_wr_index[BASE_MACRO_AW-1:0] : rd_index[BASE_MACRO_AW-1:0]),
            .ram_wdata(gather_q),
            .ram_rdata(base_rdata[g*BASE_MACROS+m])
        );
      end
    end
  endgenerate

  // base read alignment
  wire [BASE_WORD_W-1:0] base_even_word = base_rdata[{1'b0, base_rd2_even_sel_q}];
  wire [BASE_WORD_W-1:0] base_odd_word = base_rdata[{1'b1, base_rd2_odd_sel_q}];
  wire [2*BASE_WORD_W-1:0] base_pair = base_rd2_offset_q[5] ?
      {base_even_word, base_odd_word} : {base_odd_word, base_even_word};

  always @(posedge clk) begin
    if (base_rd2_q) begin
      st_base_rd_data <= base_pair[{1'b0, base_rd2_offset_q[4:0], 3'b000}+:BEAT_W];
    end
  end

  // target window write stage
  reg twin_wr1_q;
  reg twin_wr1_last_q;
  reg [POS_W-1:0] twin_wr1_pos_q;
  reg [COUNT_W-1:0] twin_wr1_count_q;
  reg [BEAT_W-1:0] twin_wr1_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_wr1_q <= 1'b0;
      twin_wr1_last_q <= 1'b0;
    end else begin
      twin_wr1_q <= twin_take;
      twin_wr1_last_q <= anc_last;
    end
  end

  always @(posedge clk) begin
    if (twin_take) begin
      twin_wr1_pos_q   <= anc_pos;
      twin_wr1_count_q <= anc_count;
      twin_wr1_data_q  <= anc_data;
    end
  end

  // A beat counts as readable from the cycle after its write, so a read never
  // meets the write of its own word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_twin_wpos <= {POS_W{1'b0}};
      st_twin_done <= 1'b0;
    end else if (twin_wr1_q) begin
      st_twin_wpos <= twin_wr1_pos_q + {{(POS_W - COUNT_W) {1'b0}}, twin_wr1_count_q};
      st_twin_done <= twin_wr1_last_q;
    end else if (twin_take && anc_first) begin
      st_twin_wpos <= {POS_W{1'b0}};
      st_twin_done <= 1'b0;
    end
  end

  wire twin_wr = twin_wr1_q && twin_wr1_count_q != COUNT_ZERO;
  wire [TWIN_WORD_AW-1:0] twin_wr_word = twin_wr1_pos_q[SD_DELTA_TWIN_AW-1:3];
  wire [TWIN_HALF_AW-1:0] twin_wr_index = twin_wr_word[TWIN_WORD_AW-1:1];

  // target window read request stage
  reg twin_rd1_q;
  reg [SD_DELTA_TWIN_AW-1:0] twin_rd1_addr_q;
  reg twin_rd2_q;
  reg [3:0] twin_rd2_offset_q;
  reg [TWIN_MACRO_SEL_W-1:0] twin_rd2_even_sel_q;
  reg [TWIN_MACRO_SEL_W-1:0] twin_rd2_odd_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_rd1_q <= 1'b0;
      twin_rd2_q <= 1'b0;
    end else begin
      twin_rd1_q <= mt_twin_rd_valid;
      twin_rd2_q <= twin_rd1_q;
    end
  end

  wire [TWIN_HALF_AW-1:0] twin_rd_odd_index = twin_rd1_addr_q[SD_DELTA_TWIN_AW-1:4];
  wire [TWIN_HALF_AW-1:0] twin_rd_even_index = twin_rd1_addr_q[SD_DELTA_TWIN_AW-1:4] +
      {{(TWIN_HALF_AW - 1) {1'b0}}, twin_rd1_addr_q[3]};

  always @(posedge clk) begin
    if (mt_twin_rd_valid) begin
      twin_rd1_addr_q <= mt_twin_rd_addr[SD_DELTA_TWIN_AW-1:0];
    end
    if (twin_rd1_q) begin
      twin_rd2_offset_q   <= twin_rd1_addr_q[3:0];
      twin_rd2_even_sel_q <= twin_rd_even_index[TWIN_HALF_AW-1-:TWIN_MACRO_SEL_W];
      twin_rd2_odd_sel_q  <= twin_rd_odd_index[TWIN_HALF_AW-1-:TWIN_MACRO_SEL_W];
    end
  end

  // target window macros
  wire [BEAT_W-1:0] twin_rdata[0:2*TWIN_MACROS-1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_twin_bank
      wire [TWIN_HALF_AW-1:0] rd_index = g == 0 ? twin_rd_even_index : twin_rd_odd_index;
      for (m = 0; m < TWIN_MACROS; m = m + 1) begin : g_macro
        wire wr_sel = twin_wr && twin_wr_word[0] == g[0] &&
            twin_wr_index[TWIN_HALF_AW-1-:TWIN_MACRO_SEL_W] == m[TWIN_MACRO_SEL_W-1:0];
        wire rd_sel = twin_rd1_q &&
            rd_index[TWIN_HALF_AW-1-:TWIN_MACRO_SEL_W] == m[TWIN_MACRO_SEL_W-1:0];

        sd_ram_1r1w #(
            .WIDTH (BEAT_W),
            .DEPTH (128),
            .ADDR_W(TWIN_MACRO_AW)
        ) u_ram (
            .clk      (clk),
            .ram_ren  (rd_sel),
            .ram_raddr(rd_index[TWIN_MACRO_AW-1:0]),
            .ram_rdata(twin_rdata[g*TWIN_MACROS+m]),
            .ram_wen  (wr_sel),
            .ram_waddr(twin_wr_index[TWIN_MACRO_AW-1:0]),
            .ram_wdata(twin_wr1_data_q)
        );
      end
    end
  endgenerate

  // target window read alignment
  wire [BEAT_W-1:0] twin_even_word = twin_rdata[{1'b0, twin_rd2_even_sel_q}];
  wire [BEAT_W-1:0] twin_odd_word = twin_rdata[{1'b1, twin_rd2_odd_sel_q}];
  wire [2*BEAT_W-1:0] twin_pair = twin_rd2_offset_q[3] ?
      {twin_even_word, twin_odd_word} : {twin_odd_word, twin_even_word};

  always @(posedge clk) begin
    if (twin_rd2_q) begin
      st_twin_rd_data <= twin_pair[{1'b0, twin_rd2_offset_q[2:0], 3'b000}+:BEAT_W];
    end
  end

  assign st_idle = !gather_open_q && !base_wr_q && !twin_wr1_q && targets_open_q == 2'd0;

endmodule
