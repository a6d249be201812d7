// Layout harness: result poster with the retired entry fields loaded from a shift register
module sd_pnr_index_post (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] load_in,
    input  wire        post_probe_retire,
    input  wire [ 4:0] post_probe_index,
    input  wire        post_wb_retire,
    input  wire [ 3:0] post_wb_index,
    input  wire [39:0] post_waiters,
    output wire [39:0] post_grant,
    input  wire        post_link_write,
    input  wire [ 5:0] post_link_tag,
    input  wire [ 5:0] post_link_next,
    output wire        idx_res_valid,
    output wire [ 5:0] idx_res_tag,
    output wire [ 2:0] idx_res_result,
    output wire [63:0] idx_res_locator,
    output wire        post_evt_index_error,
    output wire        post_evt_chain_error,
    output wire        post_busy
);

  `include "sd_params.vh"

  localparam integer ENTRIES = SD_PROBE_ENTRIES + SD_WB_ENTRIES;

  wire [ ENTRIES*6-1:0] tag;
  wire [ ENTRIES*3-1:0] result;
  wire [ENTRIES*64-1:0] locator;
  wire [ ENTRIES*6-1:0] head;
  wire [ ENTRIES*6-1:0] tail;

  sd_pnr_load #(
      .WIDTH(ENTRIES * (6 + 3 + 64 + 6 + 6)),
      .LANES(8)
  ) u_load (
      .clk    (clk),
      .load_in(load_in),
      .load_q ({tail, head, locator, result, tag})
  );

  sd_index_post #(
      .PROBES (SD_PROBE_ENTRIES),
      .PROBE_W(SD_PROBE_W),
      .WBS    (SD_WB_ENTRIES)
  ) u_post (
      .clk                 (clk),
      .rst_n               (rst_n),
      .post_probe_retire   (post_probe_retire),
      .post_probe_index    (post_probe_index),
      .post_wb_retire      (post_wb_retire),
      .post_wb_index       (post_wb_index),
      .post_tag            (tag),
      .post_result         (result),
      .post_locator        (locator),
      .post_waiters        (post_waiters),
      .post_head           (head),
      .post_tail           (tail),
      .post_grant          (post_grant),
      .post_link_write     (post_link_write),
      .post_link_tag       (post_link_tag),
      .post_link_next      (post_link_next),
      .idx_res_valid       (idx_res_valid),
      .idx_res_tag         (idx_res_tag),
      .idx_res_result      (idx_res_result),
      .idx_res_locator     (idx_res_locator),
      .post_evt_index_error(post_evt_index_error),
      .post_evt_chain_error(post_evt_chain_error),
      .post_busy           (post_busy)
  );

endmodule
