// Ring space and loop exit checks for sd_staging
module sd_staging_checker (
    input logic clk,
    input logic rst_n,
    input logic lp_out_valid,
    input logic [3:0] lp_out_stream,
    input logic iss_rsv_valid,
    input logic [3:0] iss_rsv_stream,
    input logic iss_rsv_empty,
    input logic [15:0] stg_room,
    input logic [15:0] dsp_hold,
    input logic s1_valid_q,
    input logic [3:0] s1_stream_q,
    input logic s1_write,
    input logic tok_valid_q,
    input logic [15:0] tok_mask_q,
    input logic [9:0] wr_q[16],
    input logic [9:0] rsv_q[16],
    input logic [8:0] rel_q[16],
    input logic stg_idle
);
  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WORD_W = SD_RING_PTR_W - 4;
  localparam int HALF_W = SD_RING_PTR_W - 3;
  localparam int MAX_AHEAD = 8;

  string test_name;
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sd_staging_checker";
  end

  task automatic fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s sd_staging_checker: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // words held per stream, from the release word up to the last reserved word
  logic [WORD_W-1:0] used[SD_NUM_STREAMS];
  logic [HALF_W-1:0] ahead[SD_NUM_STREAMS];
  logic [WORD_W-1:0] write_off;
  always_comb begin
    for (int s = 0; s < SD_NUM_STREAMS; s++) begin
      used[s]  = WORD_W'(rsv_q[s][HALF_W-1:1] + WORD_W'(rsv_q[s][0])) - rel_q[s];
      ahead[s] = rsv_q[s] - wr_q[s];
    end
    write_off = wr_q[s1_stream_q][HALF_W-1:1] - rel_q[s1_stream_q];
  end

  logic [WORD_W-1:0] rel_prev[SD_NUM_STREAMS];
  logic [WORD_W-1:0] wr_word_prev[SD_NUM_STREAMS];
  logic [SD_NUM_STREAMS-1:0] tok_prev;
  logic out_of_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      tok_prev <= '0;
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        rel_prev[s] <= '0;
        wr_word_prev[s] <= '0;
      end
    end else begin
      out_of_reset_q <= 1'b1;
      tok_prev <= tok_valid_q ? tok_mask_q : '0;
      for (int s = 0; s < SD_NUM_STREAMS; s++) begin
        rel_prev[s] <= rel_q[s];
        wr_word_prev[s] <= wr_q[s][HALF_W-1:1];
      end
    end
  end

  // reservations fit the ring, and only a few beats run ahead of the writes
  generate
    for (genvar s = 0; s < SD_NUM_STREAMS; s++) begin : g_stream
      a_ring_fits :
      assert property (@(posedge clk) disable iff (!rst_n) used[s] <= WORD_W'(SD_RING_WORDS))
      else fail($sformatf("stream %0d reserves %0d words", s, used[s]));

      a_write_behind_reservation :
      assert property (@(posedge clk) disable iff (!rst_n) ahead[s] <= HALF_W'(MAX_AHEAD))
      else fail($sformatf("stream %0d write pointer passed its reservation", s));

      // Outside a rewind the release word moves forward and never passes the
      // write word. It can step a whole ring onto the write word, which a
      // half-range compare would read as a step back.
      a_release_forward :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_of_reset_q && !tok_prev[s] |->
          WORD_W'(rel_q[s] - rel_prev[s]) <= WORD_W'(wr_word_prev[s] - rel_prev[s]))
      else
        fail($sformatf(
             "stream %0d release word moved from %0d to %0d with the write word at %0d",
             s,
             rel_prev[s],
             rel_q[s],
             wr_word_prev[s]
             ));
    end
  endgenerate

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) s1_write |-> write_off < used[s1_stream_q])
  else fail("ring write outside the stream's reserved words");

  a_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_rsv_valid && !iss_rsv_empty |-> stg_room[iss_rsv_stream])
  else fail("reservation without ring room");

  a_beat_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) lp_out_valid |-> !dsp_hold[lp_out_stream])
  else fail("beat left the loop for a held stream");

  a_beat_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q && tok_valid_q |-> !tok_mask_q[s1_stream_q])
  else fail("beat of an aborted stream behind the abort");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stg_idle |-> !s1_valid_q)
  else fail("stg_idle with a beat in the loop exit stage");

endmodule

bind sd_staging sd_staging_checker u_sd_staging_checker (.*);
