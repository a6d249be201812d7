// Assertions on the context write-back and the history RAM
module sd_context_checker #(
    parameter bit HISTORY = 1'b1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] abort_hit,
    input logic        iss_la_valid,
    input logic [ 3:0] iss_stream_f3,
    input logic [ 2:0] history_ptr_f3,
    input logic        iss_valid,
    input logic [ 3:0] iss_stream,
    input logic [ 2:0] history_ptr_s0,
    input logic [63:0] hash_q        [16],
    input logic [16:0] count_q       [16],
    input logic [47:0] offset_q      [16]
);

  if (HISTORY) begin : g_history
    a_history_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
        iss_la_valid && iss_valid |-> {iss_stream_f3, history_ptr_f3} != {iss_stream, history_ptr_s0})
    else $error("history RAM read and write of one address");
  end

  for (genvar s = 0; s < 16; s++) begin : g_stream
    a_abort_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_hit[s] |=> hash_q[s] == 64'h0 && count_q[s] == 17'h0 && offset_q[s] == 48'h0)
    else $error("stream %0d context not cleared by abort", s);
  end

endmodule

`ifdef SD_BUILD_RABIN
bind sd_context sd_context_checker u_sd_context_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort_hit     (abort_hit),
    .iss_la_valid  (iss_la_valid),
    .iss_stream_f3 (iss_stream_f3),
    .history_ptr_f3(history_ptr_f3),
    .history_ptr_s0(history_ptr_s0),
    .iss_valid     (iss_valid),
    .iss_stream    (iss_stream),
    .hash_q        (hash_q),
    .count_q       (count_q),
    .offset_q      (offset_q)
);
`else
bind sd_context sd_context_checker #(
    .HISTORY(1'b0)
) u_sd_context_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort_hit     (abort_hit),
    .iss_la_valid  (iss_la_valid),
    .iss_stream_f3 (iss_stream_f3),
    .history_ptr_f3(3'd0),
    .history_ptr_s0(3'd0),
    .iss_valid     (iss_valid),
    .iss_stream    (iss_stream),
    .hash_q        (hash_q),
    .count_q       (count_q),
    .offset_q      (offset_q)
);
`endif
