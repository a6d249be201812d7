// Read streams of the match unit. A check command issues the two base reads of
// the candidate window, then the backward reads down to the backward limit and,
// without waiting for the outcome, the forward reads from the window end. A
// literal command reads target bytes, optionally followed by the forward reads.
// Returning data is compared lane by lane and queued, and every issue holds a
// queue slot, so data that cannot stall always finds room.
module sd_delta_match_read (
    input wire clk,
    input wire rst_n,

    // commands, each drops every read in flight and every queued entry
    input wire         cmd_kill,
    input wire         cmd_check,
    input wire         cmd_literal,
    input wire [ 16:0] cmd_tpos,
    input wire [ 15:0] cmd_bpos,
    input wire [ 16:0] cmd_cursor,
    input wire [127:0] cmd_window,
    input wire [ 16:0] cmd_start,
    input wire [ 16:0] cmd_end,
    input wire         cmd_then_forward,

    // store
    input  wire [16:0] st_base_len,
    input  wire [16:0] st_twin_wpos,
    input  wire        st_twin_done,
    output reg         mt_base_rd_valid,
    output reg  [15:0] mt_base_rd_addr,
    input  wire [63:0] st_base_rd_data,
    output reg         mt_twin_rd_valid,
    output reg  [16:0] mt_twin_rd_addr,
    input  wire [63:0] st_twin_rd_data,

    // the three oldest entries
    output wire        head_valid,
    output wire [ 2:0] head_kind,
    output wire [16:0] head_pos,
    output wire [ 3:0] head_count,
    output wire        head_term,
    output wire [ 7:0] head_event,
    output wire [63:0] head_data,
    output wire        next_valid,
    output wire [ 7:0] next_event,
    output wire        after_valid,
    output wire [ 7:0] after_event,
    input  wire        head_pop,

    output wire read_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_delta_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = SD_DELTA_POS_W;
  localparam integer BPOS_W = SD_DELTA_BPOS_W;
  localparam integer BEAT_W = SD_DELTA_BEAT_W;
  localparam integer LANES = SD_DELTA_BEAT_BYTES;
  localparam integer COUNT_W = SD_DELTA_COUNT_W;
  localparam integer WINDOW_W = SD_DELTA_WINDOW_W;
  localparam integer LAT = SD_DELTA_STORE_RD_LAT;
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer LEVEL_W = 4;

  // entry kinds
  localparam [2:0] KIND_CHECK_HI = 3'd0;
  localparam [2:0] KIND_CHECK_LO = 3'd1;
  localparam [2:0] KIND_BACK = 3'd2;
  localparam [2:0] KIND_FORWARD = 3'd3;
  localparam [2:0] KIND_LITERAL = 3'd4;

  // issue modes
  localparam [2:0] MODE_IDLE = 3'd0;
  localparam [2:0] MODE_CHECK_HI = 3'd1;
  localparam [2:0] MODE_CHECK_LO = 3'd2;
  localparam [2:0] MODE_BACK = 3'd3;
  localparam [2:0] MODE_FORWARD = 3'd4;
  localparam [2:0] MODE_LITERAL = 3'd5;

  localparam [POS_W-1:0] POS_BEAT = SD_DELTA_BEAT_BYTES[POS_W-1:0];
  localparam integer BEAT_M1 = SD_DELTA_BEAT_BYTES - 1;
  localparam [POS_W-1:0] POS_BEAT_M1 = BEAT_M1[POS_W-1:0];
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam integer WINDOW_M1 = SD_DELTA_WINDOW - 1;
  localparam [POS_W-1:0] POS_WINDOW_M1 = WINDOW_M1[POS_W-1:0];
  localparam [COUNT_W-1:0] COUNT_BEAT = SD_DELTA_BEAT_BYTES[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [LEVEL_W-1:0] LEVEL_DEPTH = DEPTH[LEVEL_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_TWO = 2;

  integer i;

  wire cmd_any = cmd_kill || cmd_check || cmd_literal;

  // bytes from pos up to limit, at most a beat
  function automatic [COUNT_W-1:0] span8(input [POS_W-1:0] limit, input [POS_W-1:0] pos);
    reg [POS_W:0] diff;
    begin
      diff = {1'b0, limit} - {1'b0, pos};
      if (diff[POS_W]) span8 = COUNT_ZERO;
      else if (diff[POS_W-1:0] >= POS_BEAT) span8 = COUNT_BEAT;
      else span8 = diff[COUNT_W-1:0];
    end
  endfunction

  function automatic [LANES-1:0] lane_mask(input [COUNT_W-1:0] count);
    begin
      lane_mask = count[COUNT_W-1] ? {LANES{1'b1}} : ~({LANES{1'b1}} << count[COUNT_W-2:0]);
    end
  endfunction

  // candidate and stream state
  reg [2:0] mode_q;
  reg [POS_W-1:0] tpos_q;
  reg [BPOS_W-1:0] bpos_q;
  reg [POS_W-1:0] cursor_q;
  reg [WINDOW_W-1:0] window_q;
  reg [POS_W-1:0] low_q;
  reg [POS_W-1:0] low_base_q;
  reg [POS_W-1:0] back_pos_q;
  reg [POS_W-1:0] back_base_q;
  reg [POS_W-1:0] back_rem_q;
  reg [POS_W-1:0] fwd_start_q;
  reg [POS_W-1:0] fwd_start_base_q;
  reg [POS_W-1:0] fwd_start_rem_q;
  reg [POS_W-1:0] fwd_pos_q;
  reg [POS_W-1:0] fwd_base_q;
  reg [POS_W-1:0] fwd_rem_q;
  reg [POS_W-1:0] lit_pos_q;
  reg [POS_W-1:0] lit_end_q;
  reg lit_then_fwd_q;

  // reads in flight, stage 0 is the request on the ports
  reg [LAT:0] tok_valid_q;
  reg [2:0] tok_kind_q[0:LAT];
  reg [POS_W-1:0] tok_pos_q[0:LAT];
  reg [COUNT_W-1:0] tok_count_q[0:LAT];
  reg tok_term_q[0:LAT];

  // entry queue
  reg [2:0] ent_kind_q[0:DEPTH-1];
  reg [POS_W-1:0] ent_pos_q[0:DEPTH-1];
  reg [COUNT_W-1:0] ent_count_q[0:DEPTH-1];
  reg ent_term_q[0:DEPTH-1];
  reg [LANES-1:0] ent_event_q[0:DEPTH-1];
  reg [BEAT_W-1:0] ent_data_q[0:DEPTH-1];
  reg [PTR_W-1:0] ent_wr_q;
  reg [PTR_W-1:0] ent_rd_q;
  reg [LEVEL_W-1:0] ent_level_q;

  // credit, every read in flight owns a slot
  reg [LEVEL_W-1:0] in_flight;
  always @* begin
    in_flight = {LEVEL_W{1'b0}};
    for (i = 0; i <= LAT; i = i + 1) begin
      in_flight = in_flight + {{(LEVEL_W - 1) {1'b0}}, tok_valid_q[i]};
    end
  end
  wire credit = ent_level_q + in_flight < LEVEL_DEPTH;

  // check setup, the backward limit is the larger of the cursor and p - q
  wire [POS_W:0] diag_back = {1'b0, tpos_q} - {2'b0, bpos_q};
  wire low_is_diag = !diag_back[POS_W] && diag_back[POS_W-1:0] > cursor_q;
  wire [POS_W-1:0] low_d = low_is_diag ? diag_back[POS_W-1:0] : cursor_q;
  wire [POS_W-1:0] window_start = tpos_q - POS_WINDOW_M1;
  wire [POS_W-1:0] base_window_start = {1'b0, bpos_q} - POS_WINDOW_M1;

  // forward limits
  wire [COUNT_W-1:0] fwd_twin_span = span8(st_twin_wpos, fwd_pos_q);
  wire [COUNT_W-1:0] fwd_base_span = fwd_rem_q >= POS_BEAT ? COUNT_BEAT : fwd_rem_q[COUNT_W-1:0];
  wire fwd_twin_short = fwd_twin_span < fwd_base_span;
  wire [COUNT_W-1:0] fwd_count = st_twin_done && fwd_twin_short ? fwd_twin_span : fwd_base_span;
  wire fwd_ready = st_twin_done || !fwd_twin_short;

  // literal limits
  wire [COUNT_W-1:0] lit_span = span8(lit_end_q, lit_pos_q);
  wire lit_last = {1'b0, lit_end_q} - {1'b0, lit_pos_q} <= {1'b0, POS_BEAT};
  wire lit_ready = span8(st_twin_wpos, lit_pos_q) >= lit_span;

  // next request
  reg gen_valid;
  reg [2:0] gen_kind;
  reg [POS_W-1:0] gen_pos;
  reg [POS_W-1:0] gen_base;
  reg [COUNT_W-1:0] gen_count;
  reg gen_term;
  reg gen_base_rd;
  reg gen_twin_rd;
  reg [2:0] mode_d;

  always @* begin
    gen_valid = 1'b0;
    gen_kind = KIND_CHECK_HI;
    gen_pos = tpos_q;
    gen_base = {1'b0, bpos_q};
    gen_count = COUNT_BEAT;
    gen_term = 1'b0;
    gen_base_rd = 1'b0;
    gen_twin_rd = 1'b0;
    mode_d = mode_q;
    case (mode_q)
      MODE_CHECK_HI: begin
        gen_valid = credit;
        gen_base = {1'b0, bpos_q} - POS_BEAT_M1;
        gen_base_rd = 1'b1;
        if (credit) mode_d = MODE_CHECK_LO;
      end
      MODE_CHECK_LO: begin
        gen_valid = credit;
        gen_kind = KIND_CHECK_LO;
        gen_base = base_window_start;
        gen_base_rd = 1'b1;
        if (credit) mode_d = MODE_BACK;
      end
      MODE_BACK: begin
        gen_valid = credit;
        gen_kind  = KIND_BACK;
        if (back_rem_q <= POS_BEAT) begin
          gen_pos   = low_q;
          gen_base  = low_base_q;
          gen_count = back_rem_q[COUNT_W-1:0];
          gen_term  = 1'b1;
          if (credit) mode_d = MODE_FORWARD;
        end else begin
          gen_pos  = back_pos_q - POS_BEAT;
          gen_base = back_base_q - POS_BEAT;
        end
        gen_base_rd = gen_count != COUNT_ZERO;
        gen_twin_rd = gen_count != COUNT_ZERO;
      end
      MODE_FORWARD: begin
        gen_valid = credit && fwd_ready;
        gen_kind = KIND_FORWARD;
        gen_pos = fwd_pos_q;
        gen_base = fwd_base_q;
        gen_count = fwd_count;
        gen_term = fwd_count != COUNT_BEAT;
        gen_base_rd = fwd_count != COUNT_ZERO;
        gen_twin_rd = fwd_count != COUNT_ZERO;
        if (gen_valid && gen_term) mode_d = MODE_IDLE;
      end
      MODE_LITERAL: begin
        gen_valid = credit && lit_ready;
        gen_kind = KIND_LITERAL;
        gen_pos = lit_pos_q;
        gen_count = lit_span;
        gen_term = lit_last;
        gen_twin_rd = 1'b1;
        if (gen_valid && lit_last) mode_d = lit_then_fwd_q ? MODE_FORWARD : MODE_IDLE;
      end
      default: ;
    endcase
  end

  // stream state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_IDLE;
    end else if (cmd_check) begin
      mode_q <= MODE_CHECK_HI;
    end else if (cmd_literal) begin
      mode_q <= MODE_LITERAL;
    end else if (cmd_kill) begin
      mode_q <= MODE_IDLE;
    end else begin
      mode_q <= mode_d;
    end
  end

  always @(posedge clk) begin
    if (cmd_check) begin
      tpos_q   <= cmd_tpos;
      bpos_q   <= cmd_bpos;
      cursor_q <= cmd_cursor;
      window_q <= cmd_window;
    end
    if (cmd_literal) begin
      lit_pos_q <= cmd_start;
      lit_end_q <= cmd_end;
      lit_then_fwd_q <= cmd_then_forward;
    end else if (!cmd_any && mode_q == MODE_LITERAL && gen_valid) begin
      lit_pos_q <= lit_pos_q + POS_BEAT;
    end

    // Setup runs while the check reads go out, so it is ready for the first
    // backward read.
    if (mode_q == MODE_CHECK_HI) begin
      low_q <= low_d;
      fwd_start_q <= tpos_q + POS_ONE;
      fwd_start_base_q <= {1'b0, bpos_q} + POS_ONE;
      fwd_start_rem_q <= st_base_len - {1'b0, bpos_q} - POS_ONE;
    end
    if (mode_q == MODE_CHECK_LO) begin
      back_pos_q  <= window_start;
      back_base_q <= base_window_start;
      back_rem_q  <= window_start - low_q;
      low_base_q  <= low_q + {1'b0, bpos_q} - tpos_q;
    end
    if (!cmd_any && mode_q == MODE_BACK && gen_valid && !gen_term) begin
      back_pos_q  <= gen_pos;
      back_base_q <= gen_base;
      back_rem_q  <= back_rem_q - POS_BEAT;
    end

    if (!cmd_any && mode_d == MODE_FORWARD && mode_q != MODE_FORWARD) begin
      fwd_pos_q  <= fwd_start_q;
      fwd_base_q <= fwd_start_base_q;
      fwd_rem_q  <= fwd_start_rem_q;
    end else if (!cmd_any && mode_q == MODE_FORWARD && gen_valid) begin
      fwd_pos_q  <= fwd_pos_q + POS_BEAT;
      fwd_base_q <= fwd_base_q + POS_BEAT;
      fwd_rem_q  <= fwd_rem_q - POS_BEAT;
    end
  end

  // requests and their tokens
  wire issue = gen_valid && !cmd_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= {(LAT + 1) {1'b0}};
      mt_base_rd_valid <= 1'b0;
      mt_twin_rd_valid <= 1'b0;
    end else if (cmd_any) begin
      tok_valid_q <= {(LAT + 1) {1'b0}};
      mt_base_rd_valid <= 1'b0;
      mt_twin_rd_valid <= 1'b0;
    end else begin
      tok_valid_q <= {tok_valid_q[LAT-1:0], issue};
      mt_base_rd_valid <= issue && gen_base_rd;
      mt_twin_rd_valid <= issue && gen_twin_rd;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      tok_kind_q[0] <= gen_kind;
      tok_pos_q[0] <= gen_pos;
      tok_count_q[0] <= gen_count;
      tok_term_q[0] <= gen_term;
      mt_base_rd_addr <= gen_base[BPOS_W-1:0];
      mt_twin_rd_addr <= gen_pos;
    end
    for (i = 1; i <= LAT; i = i + 1) begin
      tok_kind_q[i]  <= tok_kind_q[i-1];
      tok_pos_q[i]   <= tok_pos_q[i-1];
      tok_count_q[i] <= tok_count_q[i-1];
      tok_term_q[i]  <= tok_term_q[i-1];
    end
  end

  // compare at return
  wire [2:0] ret_kind = tok_kind_q[LAT];
  wire [COUNT_W-1:0] ret_count = tok_count_q[LAT];
  wire ret_term = tok_term_q[LAT];
  wire ret_push = tok_valid_q[LAT] && !cmd_any;
  wire [LANES-1:0] ret_lanes = lane_mask(ret_count);
  wire [BEAT_W-1:0] ret_target = ret_kind == KIND_CHECK_HI ? window_q[WINDOW_W-1:BEAT_W] :
      ret_kind == KIND_CHECK_LO ? window_q[BEAT_W-1:0] : st_twin_rd_data;

  reg [LANES-1:0] ret_differ;
  reg [BEAT_W-1:0] ret_data;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      ret_differ[i] = ret_target[8*i+:8] != st_base_rd_data[8*i+:8];
      ret_data[8*i+:8] = ret_kind != KIND_LITERAL || ret_lanes[i] ? ret_target[8*i+:8] : 8'd0;
    end
  end

  // A forward entry that holds the end of the compare marks its unread lanes
  // as events, so the search sees the bound as a mismatch.
  reg [LANES-1:0] ret_event;
  always @* begin
    case (ret_kind)
      KIND_CHECK_HI, KIND_CHECK_LO: ret_event = ret_differ;
      KIND_BACK: ret_event = ret_differ & ret_lanes;
      KIND_FORWARD: ret_event = (ret_differ & ret_lanes) | (ret_term ? ~ret_lanes : {LANES{1'b0}});
      default: ret_event = {LANES{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_wr_q <= {PTR_W{1'b0}};
      ent_rd_q <= {PTR_W{1'b0}};
      ent_level_q <= {LEVEL_W{1'b0}};
    end else if (cmd_any) begin
      ent_wr_q <= {PTR_W{1'b0}};
      ent_rd_q <= {PTR_W{1'b0}};
      ent_level_q <= {LEVEL_W{1'b0}};
    end else begin
      if (ret_push) begin
        ent_wr_q <= ent_wr_q + PTR_ONE;
      end
      if (head_pop) begin
        ent_rd_q <= ent_rd_q + PTR_ONE;
      end
      ent_level_q <= ent_level_q + {{(LEVEL_W - 1) {1'b0}}, ret_push} -
          {{(LEVEL_W - 1) {1'b0}}, head_pop};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (ret_push && ent_wr_q == i[PTR_W-1:0]) begin
        ent_kind_q[i]  <= ret_kind;
        ent_pos_q[i]   <= tok_pos_q[LAT];
        ent_count_q[i] <= ret_count;
        ent_term_q[i]  <= ret_term;
        ent_event_q[i] <= ret_event;
        ent_data_q[i]  <= ret_data;
      end
    end
  end

  wire [PTR_W-1:0] next_slot = ent_rd_q + PTR_ONE;
  wire [PTR_W-1:0] after_slot = ent_rd_q + PTR_TWO;

  assign head_valid = ent_level_q != {LEVEL_W{1'b0}};
  assign head_kind = ent_kind_q[ent_rd_q];
  assign head_pos = ent_pos_q[ent_rd_q];
  assign head_count = ent_count_q[ent_rd_q];
  assign head_term = ent_term_q[ent_rd_q];
  assign head_event = ent_event_q[ent_rd_q];
  assign head_data = ent_data_q[ent_rd_q];
  assign next_valid = ent_level_q > 4'd1;
  assign next_event = ent_event_q[next_slot];
  assign after_valid = ent_level_q > 4'd2;
  assign after_event = ent_event_q[after_slot];

  assign read_idle = mode_q == MODE_IDLE && tok_valid_q == {(LAT + 1) {1'b0}} &&
      ent_level_q == {LEVEL_W{1'b0}};

endmodule
