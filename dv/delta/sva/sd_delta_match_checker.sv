// Bound assertions for the delta match unit
module sd_delta_match_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        tbl_cand_valid,
    input logic        tbl_cand_ready,
    input logic        tbl_cand_end,
    input logic        mt_base_rd_valid,
    input logic [15:0] mt_base_rd_addr,
    input logic        mt_twin_rd_valid,
    input logic [16:0] mt_twin_rd_addr,
    input logic [16:0] st_twin_wpos,
    input logic [16:0] st_base_len,
    input logic [16:0] mt_free_pos,
    input logic        mt_base_free,
    input logic        mt_idle,
    input logic        mt_ins_valid,
    input logic        mt_ins_ready,
    input logic [ 1:0] mt_ins_kind,
    input logic [15:0] mt_ins_offset,
    input logic [16:0] mt_ins_length,
    input logic [63:0] mt_ins_data,
    input logic [ 7:0] mt_ins_tag,
    // decision state
    input logic        job_q,
    input logic [16:0] cursor_q,
    input logic [ 1:0] phase_q,
    input logic        head_pop,
    input logic        cmd_kill,
    input logic [16:0] read_head_pos
);

  `include "sd_delta_params.vh"

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  wire ins_take = mt_ins_valid && mt_ins_ready;

  // instructions hold until taken
  a_ins_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mt_ins_valid && !mt_ins_ready |=> mt_ins_valid && $stable(
      {mt_ins_kind, mt_ins_offset, mt_ins_length, mt_ins_data, mt_ins_tag}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !mt_ins_valid && !mt_base_rd_valid &&
                                  !mt_twin_rd_valid);

  // cursor and free position move forward within a job
  a_cursor_forward :
  assert property (@(posedge clk) disable iff (!rst_n) job_q && $past(
      job_q
  ) |-> cursor_q >= $past(
      cursor_q
  ));
  a_free_forward :
  assert property (@(posedge clk) disable iff (!rst_n) job_q && $past(
      job_q
  ) |-> mt_free_pos >= $past(
      mt_free_pos
  ));
  // In the forward compare the free position is the first byte of the
  // oldest beat still undecided.
  a_free_frontier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   phase_q == 2'd3 && head_pop && !cmd_kill |=>
                   mt_free_pos == $past(
      read_head_pos
  ) + 17'd8);
  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mt_idle |-> mt_free_pos == 17'd0);
  a_base_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mt_idle |-> mt_base_free);

  // reads stay inside what the store holds
  a_twin_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) mt_twin_rd_valid |->
                   mt_twin_rd_addr >= mt_free_pos && mt_twin_rd_addr < st_twin_wpos);
  a_base_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) mt_base_rd_valid |->
                   {1'b0, mt_base_rd_addr} < st_base_len && !mt_base_free);

  // instruction fields
  a_copy_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mt_ins_valid && mt_ins_kind == SD_DELTA_INS_COPY |->
                   mt_ins_length >= 17'd16 && mt_ins_length <= 17'd65536 &&
                   {1'b0, mt_ins_offset} + mt_ins_length <= {1'b0, st_base_len});
  a_insert_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mt_ins_valid && mt_ins_kind == SD_DELTA_INS_INSERT |->
                   mt_ins_length >= 17'd1 && mt_ins_length <= 17'd4096);

  // LITERAL beats of an INSERT: 8 bytes each but the last, nothing else between
  logic [16:0] literal_left_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      literal_left_q <= '0;
    end else if (ins_take) begin
      if (mt_ins_kind == SD_DELTA_INS_INSERT) literal_left_q <= mt_ins_length;
      else if (mt_ins_kind == SD_DELTA_INS_LITERAL)
        literal_left_q <= literal_left_q - mt_ins_length;
    end
  end

  wire [16:0] literal_beat = literal_left_q > 17'd8 ? 17'd8 : literal_left_q;
  wire [63:0] literal_unkept = {64{1'b1}} << {mt_ins_length[3:0], 3'b000};

  a_literal_only :
  assert property (@(posedge clk) disable iff (!rst_n) mt_ins_valid && literal_left_q != 17'd0 |->
                   mt_ins_kind == SD_DELTA_INS_LITERAL && mt_ins_length == literal_beat);
  a_literal_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mt_ins_valid && mt_ins_kind == SD_DELTA_INS_LITERAL |->
                   literal_left_q != 17'd0 && (mt_ins_length == 17'd8 ||
                   (mt_ins_data & literal_unkept) == 64'd0));

  // a job is busy from its end entry to its END
  a_end_taken_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tbl_cand_valid && tbl_cand_ready && tbl_cand_end |=> !mt_idle);

endmodule

bind sd_delta_match sd_delta_match_checker u_sd_delta_match_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tbl_cand_valid  (tbl_cand_valid),
    .tbl_cand_ready  (tbl_cand_ready),
    .tbl_cand_end    (tbl_cand_end),
    .mt_base_rd_valid(mt_base_rd_valid),
    .mt_base_rd_addr (mt_base_rd_addr),
    .mt_twin_rd_valid(mt_twin_rd_valid),
    .mt_twin_rd_addr (mt_twin_rd_addr),
    .st_twin_wpos    (st_twin_wpos),
    .st_base_len     (st_base_len),
    .mt_free_pos     (mt_free_pos),
    .mt_base_free    (mt_base_free),
    .mt_idle         (mt_idle),
    .mt_ins_valid    (mt_ins_valid),
    .mt_ins_ready    (mt_ins_ready),
    .mt_ins_kind     (mt_ins_kind),
    .mt_ins_offset   (mt_ins_offset),
    .mt_ins_length   (mt_ins_length),
    .mt_ins_data     (mt_ins_data),
    .mt_ins_tag      (mt_ins_tag),
    .job_q           (job_q),
    .cursor_q        (cursor_q),
    .phase_q         (phase_q),
    .head_pop        (head_pop),
    .cmd_kill        (cmd_kill),
    .read_head_pos   (read_head_pos)
);
