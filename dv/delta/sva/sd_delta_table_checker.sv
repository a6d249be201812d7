// Bound assertions for the delta anchor table and candidate queue
module sd_delta_table_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         anc_valid,
    input logic         anc_ready,
    input logic         anc_first,
    input logic         anc_last,
    input logic         anc_base,
    input logic         anc_delta,
    input logic         anc_hit,
    input logic         tbl_ready,
    input logic         tbl_cand_valid,
    input logic         tbl_cand_ready,
    input logic         tbl_cand_end,
    input logic [ 16:0] tbl_cand_tpos,
    input logic [ 15:0] tbl_cand_bpos,
    input logic [127:0] tbl_cand_window,
    input logic [  7:0] tbl_cand_tag,
    input logic [ 16:0] tbl_front_pos,
    input logic         tbl_clear_done,
    input logic         tbl_clearing,
    input logic         tbl_idle,
    // table access and queue state
    input logic         s1_clear_q,
    input logic         s1_insert_q,
    input logic         s1_lookup_q,
    input logic         s1_delta_q,
    input logic         s2_delta_q,
    input logic         s2_end,
    input logic [  2:0] q_wr_q,
    input logic [  2:0] q_rd_q,
    input logic [  3:0] q_level_q,
    input logic [  3:0] q_push_count
);

  `include "sd_delta_params.vh"

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  wire anc_take = anc_valid && anc_ready;
  wire cand_take = tbl_cand_valid && tbl_cand_ready;

  // the kind of a part is held from its first beat
  logic part_open_q;
  logic part_base_q;
  logic part_delta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_open_q  <= 1'b0;
      part_base_q  <= 1'b0;
      part_delta_q <= 1'b0;
    end else if (anc_take) begin
      part_open_q  <= !anc_last;
      part_base_q  <= anc_base;
      part_delta_q <= anc_delta;
    end
  end

  a_part_kind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   anc_valid && part_open_q |-> anc_base == part_base_q && anc_delta == part_delta_q);

  // candidates hold until taken
  a_cand_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tbl_cand_valid && !tbl_cand_ready |=> tbl_cand_valid && $stable(
      {tbl_cand_end, tbl_cand_tpos, tbl_cand_bpos, tbl_cand_window, tbl_cand_tag}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !tbl_cand_valid && tbl_clearing &&
                                  !tbl_clear_done);

  // queue level, pointers and no overflow
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_level_q <= 4'(SD_DELTA_CAND_DEPTH));
  a_level_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) q_wr_q - q_rd_q == q_level_q[2:0]);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   q_level_q + q_push_count <= 4'(SD_DELTA_CAND_DEPTH));
  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_cand_valid == (q_level_q != 4'd0));

  // clear after reset, 256 cycles, before any insert or lookup
  int clear_cycles_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_cycles_q <= 0;
    else if (tbl_clearing) clear_cycles_q <= clear_cycles_q + 1;
  end

  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      tbl_clearing
  ) |-> clear_cycles_q == SD_DELTA_TABLE_WORDS);
  // the input port opens in the cycle after the clear
  logic was_clearing_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) was_clearing_q <= 1'b1;
    else was_clearing_q <= tbl_clearing;
  end

  a_clear_flags :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_clear_done == !was_clearing_q);
  a_clear_before_use :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tbl_clearing |-> !tbl_ready && !anc_take && !s1_clear_q && !s1_insert_q &&
                   !s1_lookup_q);

  // one table access per cycle, and never on the clear slot of a base part
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {s1_clear_q, s1_insert_q, s1_lookup_q}
  ));
  a_first_no_anchor :
  assert property (@(posedge clk) disable iff (!rst_n) anc_valid && anc_first |-> !anc_hit);

  // a base part starts only behind the end entry of the delta target before it
  a_base_behind_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   anc_take && anc_first && anc_base |-> !s1_delta_q && !s2_delta_q);

  // end entry after the last beat of every delta target
  a_end_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   anc_take && anc_delta && anc_last |-> ##2 s2_end);

  // front rises within a delta target and restarts at the next one
  a_front_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(anc_take && anc_delta && anc_first) |=> tbl_front_pos >= $past(
      tbl_front_pos
  ));
  a_front_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   anc_take && anc_delta && anc_first |=> tbl_front_pos == 17'd0);

  // an end entry leaves with the front at the target end
  a_end_front :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cand_take && tbl_cand_end |-> tbl_front_pos == tbl_cand_tpos);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tbl_idle |-> !tbl_cand_valid && !tbl_clearing);

endmodule

bind sd_delta_table sd_delta_table_checker u_sd_delta_table_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .anc_valid      (anc_valid),
    .anc_ready      (anc_ready),
    .anc_first      (anc_first),
    .anc_last       (anc_last),
    .anc_base       (anc_base),
    .anc_delta      (anc_delta),
    .anc_hit        (anc_hit),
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
    .tbl_idle       (tbl_idle),
    .s1_clear_q     (s1_clear_q),
    .s1_insert_q    (s1_insert_q),
    .s1_lookup_q    (s1_lookup_q),
    .s1_delta_q     (s1_delta_q),
    .s2_delta_q     (s2_delta_q),
    .s2_end         (s2_end),
    .q_wr_q         (q_wr_q),
    .q_rd_q         (q_rd_q),
    .q_level_q      (q_level_q),
    .q_push_count   (q_push_count)
);
