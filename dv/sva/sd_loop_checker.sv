// Assertions on the boundary loop, bound to every sd_loop instance
module sd_loop_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        iss_la_valid,
    input logic [63:0] iss_la_data,
    input logic        iss_valid,
    input logic [ 3:0] iss_stream,
    input logic [63:0] iss_data,
    input logic [ 3:0] iss_nbytes,
    input logic        iss_final,
    input logic [16:0] reg_min_size,
    input logic [16:0] reg_max_size,
    input logic        reg_gear_we,
    input logic        reg_abort_valid,
    input logic [15:0] reg_abort_mask,
    input logic        lp_out_valid,
    input logic [ 3:0] lp_out_stream,
    input logic [ 3:0] lp_out_nbytes,
    input logic        lp_out_final,
    input logic [47:0] lp_out_base,
    input logic [63:0] lp_out_hash,
    input logic [16:0] lp_out_count,
    input logic [47:0] lp_out_offset,
    input logic        lp_out_open,
    input logic [ 2:0] lp_out_open_pos,
    input logic        lp_out_cut,
    input logic [ 2:0] lp_out_cut_pos,
    input logic [ 1:0] lp_out_cut_reason,
    input logic [16:0] lp_out_cut_len,
    input logic        lp_out_end,
    input logic [16:0] lp_out_end_len,
    input logic        lp_idle,
    input logic [15:0] lp_busy,
    input logic [ 7:0] stage_valid_q,
    input logic [31:0] stage_stream_q
);

  `include "sd_params.vh"

  localparam int STAGES = SD_LOOP_STAGES;
  localparam int LAST = STAGES - 1;

  // streams held by stages 0 to 6, and any stream held twice
  logic [SD_NUM_STREAMS-1:0] inner_busy;
  logic                      doubled;

  always_comb begin
    logic [SD_NUM_STREAMS-1:0] seen;
    seen = '0;
    doubled = 1'b0;
    inner_busy = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage_valid_q[stage]) begin
        if (seen[stage_stream_q[stage*4+:4]]) doubled = 1'b1;
        seen[stage_stream_q[stage*4+:4]] = 1'b1;
        if (stage < LAST) inner_busy[stage_stream_q[stage*4+:4]] = 1'b1;
      end
    end
  end

  wire               lp_out_same = lp_out_valid && lp_out_stream == iss_stream;
  wire               abort_iss = reg_abort_valid && reg_abort_mask[iss_stream];

  // expected occupancy, a beat enters with iss_valid and leaves after 8 cycles
  logic [STAGES-1:0] shadow_valid;
  logic [       3:0] shadow_stream                                             [STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid[0]  <= iss_valid && !abort_iss;
      shadow_stream[0] <= iss_stream;
      for (int stage = 1; stage < STAGES; stage++) begin
        shadow_valid[stage] <= shadow_valid[stage-1]
            && !(reg_abort_valid && reg_abort_mask[shadow_stream[stage-1]]);
        shadow_stream[stage] <= shadow_stream[stage-1];
      end
    end
  end

  // front end contract
  issue_nbytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> iss_nbytes <= 4'd8 && (iss_final || iss_nbytes == 4'd8));

  issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> !inner_busy[iss_stream]);

  issue_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> $past(
      iss_la_valid, 2
  ) && iss_data == $past(
      iss_la_data, 2
  ));

  gear_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_gear_we |-> lp_idle && !iss_valid && !iss_la_valid && !$past(
      iss_la_valid
  ));

  // occupancy
  one_beat_per_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !doubled);

  occupancy_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q == shadow_valid
      && (!lp_out_valid || lp_out_stream == shadow_stream[LAST]));

  idle_matches_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_idle == (lp_busy == '0) && lp_idle == (stage_valid_q == '0));

  abort_clears :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort_valid |=> (lp_busy & $past(
      reg_abort_mask
  )) == '0);

  // loop output fields
  out_cut_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_cut |-> lp_out_cut_len >= reg_min_size
      && lp_out_cut_len <= reg_max_size
      && lp_out_cut_pos < lp_out_nbytes
      && (lp_out_cut_reason == SD_REASON_MATCH || lp_out_cut_reason == SD_REASON_MAX));

  out_max_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_cut && lp_out_cut_reason == SD_REASON_MAX
      |-> lp_out_cut_len == reg_max_size);

  out_open_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_open |-> lp_out_open_pos < lp_out_nbytes
      && (lp_out_cut ? lp_out_open_pos == lp_out_cut_pos + 3'd1 : lp_out_open_pos == 3'd0));

  out_count_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_cut && !lp_out_final
      |-> lp_out_count == 17'(lp_out_nbytes - 4'd1 - lp_out_cut_pos));

  out_count_after_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_open && !lp_out_cut && !lp_out_final
      |-> lp_out_count == 17'(lp_out_nbytes));

  out_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_end |-> lp_out_final && lp_out_end_len != '0
      && lp_out_end_len <= reg_max_size
      && (!lp_out_cut || lp_out_end_len == 17'(lp_out_nbytes - 4'd1 - lp_out_cut_pos)));

  out_final_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_final |-> lp_out_hash == '0 && lp_out_count == '0
      && lp_out_offset == '0);

  out_running_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && !lp_out_final |-> lp_out_nbytes == 4'd8
      && lp_out_count < reg_max_size
      && lp_out_offset == lp_out_base + 48'(lp_out_nbytes));

  // nothing leaves the loop in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_quiet : assert (!lp_out_valid && lp_idle);
    end
  end

  // corners the tests should reach
  cover_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) iss_valid && lp_out_same && !abort_iss);

  cover_match_at_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_cut && lp_out_cut_reason == SD_REASON_MATCH
      && lp_out_cut_len == reg_max_size);

  cover_cut_last_byte :
  cover property (@(posedge clk) disable iff (!rst_n)
      lp_out_valid && lp_out_cut && lp_out_cut_pos == 3'd7);

  cover_cut_and_end :
  cover property (@(posedge clk) disable iff (!rst_n) lp_out_valid && lp_out_cut && lp_out_end);

  cover_abort_in_loop :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_abort_valid && (lp_busy & reg_abort_mask) != '0);

endmodule

bind sd_loop sd_loop_checker u_sd_loop_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .iss_la_valid     (iss_la_valid),
    .iss_la_data      (iss_la_data),
    .iss_valid        (iss_valid),
    .iss_stream       (iss_stream),
    .iss_data         (iss_data),
    .iss_nbytes       (iss_nbytes),
    .iss_final        (iss_final),
    .reg_min_size     (reg_min_size),
    .reg_max_size     (reg_max_size),
    .reg_gear_we      (reg_gear_we),
    .reg_abort_valid  (reg_abort_valid),
    .reg_abort_mask   (reg_abort_mask),
    .lp_out_valid     (lp_out_valid),
    .lp_out_stream    (lp_out_stream),
    .lp_out_nbytes    (lp_out_nbytes),
    .lp_out_final     (lp_out_final),
    .lp_out_base      (lp_out_base),
    .lp_out_hash      (lp_out_hash),
    .lp_out_count     (lp_out_count),
    .lp_out_offset    (lp_out_offset),
    .lp_out_open      (lp_out_open),
    .lp_out_open_pos  (lp_out_open_pos),
    .lp_out_cut       (lp_out_cut),
    .lp_out_cut_pos   (lp_out_cut_pos),
    .lp_out_cut_reason(lp_out_cut_reason),
    .lp_out_cut_len   (lp_out_cut_len),
    .lp_out_end       (lp_out_end),
    .lp_out_end_len   (lp_out_end_len),
    .lp_idle          (lp_idle),
    .lp_busy          (lp_busy),
    .stage_valid_q    (stage_valid_q),
    .stage_stream_q   (stage_stream_q)
);
