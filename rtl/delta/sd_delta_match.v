// Match unit. We keep the cursor, take candidates from the table in target
// order and decide every instruction of a delta job. A candidate goes through
// a window check and a backward compare, the pending literals go out as an
// INSERT, and a forward compare ends in a COPY, resuming on the same diagonal
// after a lone differing byte. The compares run 8 bytes per cycle on the
// store's read ports in sd_delta_match_read, and sd_delta_match_out queues the
// instructions for the emit unit.
module sd_delta_match (
    input wire clk,
    input wire rst_n,

    // candidates
    input  wire         tbl_cand_valid,
    output wire         tbl_cand_ready,
    input  wire         tbl_cand_end,
    input  wire [ 16:0] tbl_cand_tpos,
    input  wire [ 15:0] tbl_cand_bpos,
    input  wire [127:0] tbl_cand_window,
    input  wire [  7:0] tbl_cand_tag,
    input  wire [ 16:0] tbl_front_pos,

    // store
    output wire        mt_base_rd_valid,
    output wire [15:0] mt_base_rd_addr,
    input  wire [63:0] st_base_rd_data,
    output wire        mt_twin_rd_valid,
    output wire [16:0] mt_twin_rd_addr,
    input  wire [63:0] st_twin_rd_data,
    input  wire [16:0] st_twin_wpos,
    input  wire        st_twin_done,
    input  wire [16:0] st_base_len,
    output wire [16:0] mt_free_pos,
    output wire        mt_base_free,
    output wire        mt_idle,

    // instructions
    output wire        mt_ins_valid,
    input  wire        mt_ins_ready,
    output wire [ 1:0] mt_ins_kind,
    output wire [15:0] mt_ins_offset,
    output wire [16:0] mt_ins_length,
    output wire [63:0] mt_ins_data,
    output wire [ 7:0] mt_ins_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_delta_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = SD_DELTA_POS_W;
  localparam integer BPOS_W = SD_DELTA_BPOS_W;
  localparam integer BEAT_W = SD_DELTA_BEAT_W;
  localparam integer LANES = SD_DELTA_BEAT_BYTES;
  localparam integer COUNT_W = SD_DELTA_COUNT_W;
  localparam integer TAG_W = SD_DELTA_TAG_W;
  localparam integer WINDOW_W = SD_DELTA_WINDOW_W;

  // phases of the decision stage
  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_BACK = 2'd1;
  localparam [1:0] PHASE_LITERAL = 2'd2;
  localparam [1:0] PHASE_FORWARD = 2'd3;

  // literal runs
  localparam [1:0] RUN_FLUSH = 2'd0;
  localparam [1:0] RUN_MATCH = 2'd1;
  localparam [1:0] RUN_END = 2'd2;

  // entry kinds, as sd_delta_match_read
  localparam [2:0] KIND_CHECK_HI = 3'd0;
  localparam [2:0] KIND_CHECK_LO = 3'd1;

  // action codes, as sd_delta_match_out
  localparam [2:0] ACT_NONE = 3'd0;
  localparam [2:0] ACT_INSERT = 3'd1;
  localparam [2:0] ACT_LITERAL = 3'd2;
  localparam [2:0] ACT_LITERAL_END = 3'd3;
  localparam [2:0] ACT_END = 3'd4;
  localparam [2:0] ACT_COPY = 3'd5;
  localparam [2:0] ACT_COPY_RESUME = 3'd6;

  localparam [POS_W-1:0] POS_ZERO = 0;
  localparam [POS_W-1:0] POS_BEAT = SD_DELTA_BEAT_BYTES[POS_W-1:0];
  localparam integer WINDOW_M1 = SD_DELTA_WINDOW - 1;
  localparam [POS_W-1:0] POS_WINDOW_M1 = WINDOW_M1[POS_W-1:0];
  localparam [POS_W-1:0] POS_INSERT_MAX = SD_DELTA_INSERT_MAX[POS_W-1:0];
  localparam [POS_W:0] REACH_FLUSH = SD_DELTA_FLUSH_REACH[POS_W:0];
  localparam [POS_W:0] REACH_INSERT = SD_DELTA_INSERT_MAX[POS_W:0];

  function automatic [2:0] lowest_lane(input [LANES-1:0] lanes);
    integer k;
    begin
      lowest_lane = 3'd0;
      for (k = LANES - 1; k >= 0; k = k - 1) begin
        if (lanes[k]) lowest_lane = k[2:0];
      end
    end
  endfunction

  function automatic [2:0] highest_lane(input [LANES-1:0] lanes);
    integer k;
    begin
      highest_lane = 3'd0;
      for (k = 0; k < LANES; k = k + 1) begin
        if (lanes[k]) highest_lane = k[2:0];
      end
    end
  endfunction

  // job state
  reg job_q;
  reg stale_front_q;
  reg end_taken_q;
  reg [TAG_W-1:0] tag_q;
  reg [1:0] phase_q;
  reg [1:0] run_q;
  reg [POS_W-1:0] cursor_q;
  reg [POS_W-1:0] start_q;
  reg [BPOS_W-1:0] diag_q;
  reg [POS_W-1:0] free_q;

  // candidate slot
  reg cand_valid_q;
  reg cand_end_q;
  reg [POS_W-1:0] cand_tpos_q;
  reg [POS_W-1:0] cand_ws_q;
  reg [BPOS_W-1:0] cand_bpos_q;
  reg [WINDOW_W-1:0] cand_window_q;

  // read streams
  wire read_head_valid;
  wire [2:0] read_head_kind;
  wire [POS_W-1:0] read_head_pos;
  wire [COUNT_W-1:0] read_head_count;
  wire read_head_term;
  wire [LANES-1:0] read_head_event;
  wire [BEAT_W-1:0] read_head_data;
  wire read_next_valid;
  wire [LANES-1:0] read_next_event;
  wire read_after_valid;
  wire [LANES-1:0] read_after_event;
  wire read_idle;

  wire out_room;
  wire out_empty;

  // decisions
  reg cand_pop;
  reg head_pop;
  reg cmd_kill;
  reg cmd_check;
  reg cmd_literal;
  reg [POS_W-1:0] cmd_start;
  reg [POS_W-1:0] cmd_end;
  reg cmd_then_forward;
  reg act_valid;
  reg [2:0] act_code;
  reg [POS_W-1:0] act_first;
  reg [POS_W-1:0] act_last;
  reg [BEAT_W-1:0] act_data;
  reg [7:0] act_byte;
  reg job_start;
  reg job_finish;
  reg [1:0] phase_d;
  reg [1:0] run_d;
  reg [POS_W-1:0] cursor_d;
  reg [POS_W-1:0] start_d;
  reg [POS_W-1:0] free_d;
  reg end_taken_d;

  // position tests of the idle phase
  wire [POS_W:0] ws_ahead = {1'b0, cand_ws_q} - {1'b0, cursor_q};
  wire cand_behind = ws_ahead[POS_W];
  wire cand_far = !ws_ahead[POS_W] && ws_ahead >= REACH_INSERT;
  wire [POS_W:0] end_ahead = {1'b0, cand_tpos_q} - {1'b0, cursor_q};
  wire end_far = !end_ahead[POS_W] && end_ahead >= REACH_INSERT;
  wire end_near = !end_ahead[POS_W] && end_ahead != {(POS_W + 1) {1'b0}};
  wire [POS_W:0] front_ahead = {1'b0, tbl_front_pos} - {1'b0, cursor_q};
  wire front_far = !front_ahead[POS_W] && front_ahead >= REACH_FLUSH;
  wire front_known = job_q || !stale_front_q;
  wire cand_written = cand_tpos_q < st_twin_wpos;
  wire [POS_W-1:0] flush_end = cursor_q + POS_INSERT_MAX;

  // forward search over the three oldest entries
  wire [2:0] fwd_lane = lowest_lane(read_head_event);
  wire [LANES-1:0] fwd_lane_bit = {{(LANES - 1) {1'b0}}, 1'b1} << fwd_lane;
  wire fwd_event = read_head_event != {LANES{1'b0}};
  wire fwd_single = (read_head_event & ~fwd_lane_bit) == {LANES{1'b0}};
  wire [LANES-1:0] fwd_upto = (fwd_lane_bit << 1) - {{(LANES - 1) {1'b0}}, 1'b1};
  wire fwd_next_clear = read_next_event == {LANES{1'b0}};
  wire fwd_after_clear = (read_after_event & fwd_upto) == {LANES{1'b0}};
  wire [POS_W-1:0] fwd_pos = read_head_pos + {{(POS_W - 3) {1'b0}}, fwd_lane};
  wire [POS_W-1:0] fwd_after = read_head_pos + {{(POS_W - 4) {1'b0}}, {1'b0, fwd_lane} + 4'd1};
  wire [POS_W-1:0] fwd_next_pos = read_head_pos + POS_BEAT;

  // backward search, the match starts above the highest differing byte
  wire [2:0] back_lane = highest_lane(read_head_event);
  wire back_event = read_head_event != {LANES{1'b0}};
  wire [POS_W-1:0] back_start = read_head_pos + {{(POS_W - 4) {1'b0}}, {1'b0, back_lane} + 4'd1};
  wire back_check = read_head_kind == KIND_CHECK_HI || read_head_kind == KIND_CHECK_LO;

  always @* begin
    cand_pop = 1'b0;
    head_pop = 1'b0;
    cmd_kill = 1'b0;
    cmd_check = 1'b0;
    cmd_literal = 1'b0;
    cmd_start = cursor_q;
    cmd_end = flush_end;
    cmd_then_forward = 1'b0;
    act_valid = 1'b0;
    act_code = ACT_NONE;
    act_first = cursor_q;
    act_last = flush_end;
    act_data = read_head_data;
    act_byte = read_head_data[{fwd_lane, 3'b000}+:8];
    job_start = 1'b0;
    job_finish = 1'b0;
    phase_d = phase_q;
    run_d = run_q;
    cursor_d = cursor_q;
    start_d = start_q;
    free_d = free_q;
    end_taken_d = end_taken_q;

    case (phase_q)
      PHASE_IDLE: begin
        if (cand_valid_q && cand_end_q) begin
          // target end, the rest goes out as INSERTs of at most 4,096
          if (end_far) begin
            if (out_room) begin
              act_valid = 1'b1;
              act_code = ACT_INSERT;
              cmd_literal = 1'b1;
              cursor_d = flush_end;
              run_d = RUN_FLUSH;
              phase_d = PHASE_LITERAL;
            end
          end else if (end_near) begin
            if (out_room) begin
              cand_pop = 1'b1;
              end_taken_d = 1'b1;
              act_valid = 1'b1;
              act_code = ACT_INSERT;
              act_last = cand_tpos_q;
              cmd_literal = 1'b1;
              cmd_end = cand_tpos_q;
              cursor_d = cand_tpos_q;
              run_d = RUN_END;
              phase_d = PHASE_LITERAL;
            end
          end else if (out_room) begin
            cand_pop   = 1'b1;
            act_valid  = 1'b1;
            act_code   = ACT_END;
            job_finish = 1'b1;
          end
        end else if (cand_valid_q) begin
          if (cand_behind) begin
            cand_pop = 1'b1;
          end else if (cand_far) begin
            if (out_room) begin
              act_valid = 1'b1;
              act_code = ACT_INSERT;
              cmd_literal = 1'b1;
              cursor_d = flush_end;
              run_d = RUN_FLUSH;
              phase_d = PHASE_LITERAL;
            end
          end else if (cand_written) begin
            cand_pop  = 1'b1;
            cmd_check = 1'b1;
            phase_d   = PHASE_BACK;
          end
        end else if (front_known && !tbl_cand_valid && front_far && out_room) begin
          // no candidate can start before cursor + 4,096 any more
          job_start = !job_q;
          act_valid = 1'b1;
          act_code = ACT_INSERT;
          cmd_literal = 1'b1;
          cursor_d = flush_end;
          run_d = RUN_FLUSH;
          phase_d = PHASE_LITERAL;
        end
      end

      PHASE_BACK: begin
        if (read_head_valid) begin
          if (back_check) begin
            if (back_event) begin
              cmd_kill = 1'b1;
              phase_d  = PHASE_IDLE;
            end else begin
              head_pop = 1'b1;
            end
          end else if (!back_event && !read_head_term) begin
            head_pop = 1'b1;
          end else if (!back_event && read_head_pos == cursor_q) begin
            // The match reaches the cursor, so the forward reads already
            // issued behind the backward ones stay valid.
            head_pop = 1'b1;
            start_d  = cursor_q;
            phase_d  = PHASE_FORWARD;
          end else if (out_room) begin
            act_valid = 1'b1;
            act_code = ACT_INSERT;
            act_last = back_event ? back_start : read_head_pos;
            cmd_literal = 1'b1;
            cmd_end = act_last;
            cmd_then_forward = 1'b1;
            cursor_d = act_last;
            start_d = act_last;
            run_d = RUN_MATCH;
            phase_d = PHASE_LITERAL;
          end
        end
      end

      PHASE_LITERAL: begin
        if (read_head_valid && out_room) begin
          head_pop = 1'b1;
          act_valid = 1'b1;
          act_code = read_head_term && run_q == RUN_END ? ACT_LITERAL_END : ACT_LITERAL;
          free_d = read_head_pos + {{(POS_W - COUNT_W) {1'b0}}, read_head_count};
          if (read_head_term) begin
            case (run_q)
              RUN_MATCH: phase_d = PHASE_FORWARD;
              RUN_END:   job_finish = 1'b1;
              default:   phase_d = PHASE_IDLE;
            endcase
          end
        end
      end

      default: begin
        // forward compare
        if (read_head_valid) begin
          if (!fwd_event) begin
            head_pop = 1'b1;
            free_d   = fwd_next_pos;
          end else if (!fwd_single || read_head_term ||
                       (read_next_valid && !fwd_next_clear) ||
                       (read_next_valid && read_after_valid && !fwd_after_clear)) begin
            if (out_room) begin
              act_valid = 1'b1;
              act_code = ACT_COPY;
              act_first = start_q;
              act_last = fwd_pos;
              cmd_kill = 1'b1;
              cursor_d = fwd_pos;
              free_d = fwd_pos;
              phase_d = PHASE_IDLE;
            end
          end else if (read_next_valid && read_after_valid) begin
            // a lone differing byte with 16 equal bytes behind it
            if (out_room) begin
              head_pop = 1'b1;
              act_valid = 1'b1;
              act_code = ACT_COPY_RESUME;
              act_first = start_q;
              act_last = fwd_pos;
              start_d = fwd_after;
              free_d = fwd_next_pos;
            end
          end
        end

        // candidates behind the frontier could only be dropped
        if (cand_valid_q && !cand_end_q && cand_ws_q < free_q) begin
          cand_pop = 1'b1;
        end
      end
    endcase

    if (job_finish) begin
      phase_d = PHASE_IDLE;
      cursor_d = POS_ZERO;
      free_d = POS_ZERO;
      end_taken_d = 1'b0;
    end
  end

  // decision state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= 1'b0;
      stale_front_q <= 1'b0;
      end_taken_q <= 1'b0;
      tag_q <= {TAG_W{1'b0}};
      phase_q <= PHASE_IDLE;
      run_q <= RUN_FLUSH;
      cursor_q <= POS_ZERO;
      start_q <= POS_ZERO;
      free_q <= POS_ZERO;
    end else begin
      if (job_finish) begin
        job_q <= 1'b0;
      end else if (job_start || (tbl_cand_valid && tbl_cand_ready)) begin
        job_q <= 1'b1;
      end
      if (!job_q && (job_start || (tbl_cand_valid && tbl_cand_ready))) begin
        tag_q <= tbl_cand_tag;
      end

      // The front position stays at the last job's value until the next
      // delta target starts, so it counts only once it has dropped below the
      // flush reach or the job has shown an entry.
      if (job_finish) begin
        stale_front_q <= 1'b1;
      end else if ({1'b0, tbl_front_pos} < REACH_FLUSH || (tbl_cand_valid && tbl_cand_ready)) begin
        stale_front_q <= 1'b0;
      end

      end_taken_q <= end_taken_d;
      phase_q <= phase_d;
      run_q <= run_d;
      cursor_q <= cursor_d;
      start_q <= start_d;
      free_q <= free_d;
    end
  end

  // candidate slot
  assign tbl_cand_ready = !cand_valid_q || cand_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (tbl_cand_ready) begin
      cand_valid_q <= tbl_cand_valid;
    end
  end

  always @(posedge clk) begin
    if (tbl_cand_valid && tbl_cand_ready) begin
      cand_end_q <= tbl_cand_end;
      cand_tpos_q <= tbl_cand_tpos;
      cand_ws_q <= tbl_cand_tpos - POS_WINDOW_M1;
      cand_bpos_q <= tbl_cand_bpos;
      cand_window_q <= tbl_cand_window;
    end
    if (cmd_check) begin
      diag_q <= cand_bpos_q - cand_tpos_q[BPOS_W-1:0];
    end
  end

  sd_delta_match_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_kill        (cmd_kill),
      .cmd_check       (cmd_check),
      .cmd_literal     (cmd_literal),
      .cmd_tpos        (cand_tpos_q),
      .cmd_bpos        (cand_bpos_q),
      .cmd_cursor      (cursor_q),
      .cmd_window      (cand_window_q),
      .cmd_start       (cmd_start),
      .cmd_end         (cmd_end),
      .cmd_then_forward(cmd_then_forward),
      .st_base_len     (st_base_len),
      .st_twin_wpos    (st_twin_wpos),
      .st_twin_done    (st_twin_done),
      .mt_base_rd_valid(mt_base_rd_valid),
      .mt_base_rd_addr (mt_base_rd_addr),
      .st_base_rd_data (st_base_rd_data),
      .mt_twin_rd_valid(mt_twin_rd_valid),
      .mt_twin_rd_addr (mt_twin_rd_addr),
      .st_twin_rd_data (st_twin_rd_data),
      .head_valid      (read_head_valid),
      .head_kind       (read_head_kind),
      .head_pos        (read_head_pos),
      .head_count      (read_head_count),
      .head_term       (read_head_term),
      .head_event      (read_head_event),
      .head_data       (read_head_data),
      .next_valid      (read_next_valid),
      .next_event      (read_next_event),
      .after_valid     (read_after_valid),
      .after_event     (read_after_event),
      .head_pop        (head_pop),
      .read_idle       (read_idle)
  );

  sd_delta_match_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .act_valid    (act_valid),
      .act_code     (act_code),
      .act_first    (act_first),
      .act_last     (act_last),
      .act_diag     (diag_q),
      .act_count    (read_head_count),
      .act_data     (act_data),
      .act_byte     (act_byte),
      .out_room     (out_room),
      .out_empty    (out_empty),
      .mt_ins_valid (mt_ins_valid),
      .mt_ins_ready (mt_ins_ready),
      .mt_ins_kind  (mt_ins_kind),
      .mt_ins_offset(mt_ins_offset),
      .mt_ins_length(mt_ins_length),
      .mt_ins_data  (mt_ins_data)
  );

  assign mt_ins_tag = tag_q;
  assign mt_free_pos = free_q;
  assign mt_base_free = (!job_q && !tbl_cand_valid) || end_taken_q;
  assign mt_idle = !job_q && !tbl_cand_valid && out_empty && read_idle;

endmodule
