// Assertions for each write-back entry of the index
module sd_index_wb_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state_q,
    input logic       wb_posted
);

  localparam logic [2:0] WB_FREE = 3'd0;
  localparam logic [2:0] WB_POST = 3'd4;

  // An entry must hold its result until the poster has taken it, because a
  // reused entry would overwrite a result that is still queued.
  a_post_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == WB_POST && !wb_posted |=> state_q == WB_POST);

  a_post_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == WB_POST && wb_posted |=> state_q == WB_FREE);

  a_posted_only_in_post :
  assert property (@(posedge clk) disable iff (!rst_n) wb_posted |-> state_q == WB_POST);

endmodule

bind sd_index_wb sd_index_wb_checker u_sd_index_wb_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .state_q  (state_q),
    .wb_posted(wb_posted)
);
