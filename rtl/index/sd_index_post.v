// Result poster: retired entries in retire order, primary first, then waiters
//
// Retiring entries are queued in the order they retire, at most one probe
// and one write-back entry per cycle. The poster takes the oldest, posts its
// primary result in the next cycle and then each waiter one per cycle through
// the per-tag link RAM, with NEW turned into DUPLICATE for waiters. The entry
// is free again when it is taken, because the poster keeps what it needs.
module sd_index_post #(
    parameter integer PROBES  = 24,
    parameter integer PROBE_W = 5,
    parameter integer WBS     = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // retirements
    input  wire                       post_probe_retire,
    input  wire [        PROBE_W-1:0] post_probe_index,
    input  wire                       post_wb_retire,
    input  wire [                3:0] post_wb_index,
    // retired entries, probes first
    input  wire [ (PROBES+WBS)*6-1:0] post_tag,
    input  wire [ (PROBES+WBS)*3-1:0] post_result,
    input  wire [(PROBES+WBS)*64-1:0] post_locator,
    input  wire [   (PROBES+WBS)-1:0] post_waiters,
    input  wire [ (PROBES+WBS)*6-1:0] post_head,
    input  wire [ (PROBES+WBS)*6-1:0] post_tail,
    output wire [   (PROBES+WBS)-1:0] post_grant,
    // waiter links, written on merge
    input  wire                       post_link_write,
    input  wire [                5:0] post_link_tag,
    input  wire [                5:0] post_link_next,
    // results
    output wire                       idx_res_valid,
    output wire [                5:0] idx_res_tag,
    output wire [                2:0] idx_res_result,
    output wire [               63:0] idx_res_locator,
    output wire                       post_evt_index_error,
    output wire                       post_evt_chain_error,
    output wire                       post_busy
);

  `include "sd_params.vh"

  localparam integer ENTRIES = PROBES + WBS;
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam integer QUEUE_DEPTH = 1 << ENTRY_W;
  localparam [ENTRY_W-1:0] FIRST_WB = PROBES[ENTRY_W-1:0];

  integer               e;

  // retire order queue
  // Every entry can be waiting here at once, and the table may fill the
  // queue exactly, so the pointers carry an extra bit to tell full from empty.
  reg     [ENTRY_W-1:0] queue_q       [0:QUEUE_DEPTH-1];
  reg     [  ENTRY_W:0] queue_write_q;
  reg     [  ENTRY_W:0] queue_read_q;
  wire    [ENTRY_W-1:0] queue_second;
  wire                  queue_empty;

  wire                  pick;

  assign queue_second = queue_write_q[ENTRY_W-1:0] + 1'b1;
  assign queue_empty  = queue_write_q == queue_read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= {(ENTRY_W + 1) {1'b0}};
      queue_read_q  <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      if (post_probe_retire && post_wb_retire) begin
        queue_write_q <= queue_write_q + {{(ENTRY_W - 1) {1'b0}}, 2'd2};
      end else if (post_probe_retire || post_wb_retire) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (pick) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (post_probe_retire) begin
      queue_q[queue_write_q[ENTRY_W-1:0]] <= {{(ENTRY_W - PROBE_W) {1'b0}}, post_probe_index};
    end
    if (post_wb_retire) begin
      queue_q[post_probe_retire?queue_second : queue_write_q[ENTRY_W-1:0]] <=
          FIRST_WB + {{(ENTRY_W - 4) {1'b0}}, post_wb_index};
    end
  end

  // oldest retired entry
  wire [ENTRY_W-1:0] pick_entry;
  wire [ENTRIES-1:0] grant;
  reg  [        5:0] pick_tag;
  reg  [        2:0] pick_result;
  reg  [       63:0] pick_locator;
  reg                pick_waiters;
  reg  [        5:0] pick_head;
  reg  [        5:0] pick_tail;

  reg                walk_q;
  reg                from_ram_q;
  reg  [        5:0] cur_q;
  reg  [        5:0] tail_q;
  reg  [        2:0] result_q;
  reg  [       63:0] locator_q;
  wire [        5:0] link_rdata;
  wire [        5:0] cur;
  wire               walk_end;

  assign pick       = !walk_q && !queue_empty;
  assign pick_entry = queue_q[queue_read_q[ENTRY_W-1:0]];
  assign grant      = {{(ENTRIES - 1) {1'b0}}, pick} << pick_entry;
  assign cur        = from_ram_q ? link_rdata : cur_q;
  assign walk_end   = cur == tail_q;

  always @(*) begin
    pick_tag     = 6'd0;
    pick_result  = 3'd0;
    pick_locator = 64'd0;
    pick_waiters = 1'b0;
    pick_head    = 6'd0;
    pick_tail    = 6'd0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (pick_entry == e[ENTRY_W-1:0]) begin
        pick_tag     = post_tag[e*6+:6];
        pick_result  = post_result[e*3+:3];
        pick_locator = post_locator[e*64+:64];
        pick_waiters = post_waiters[e];
        pick_head    = post_head[e*6+:6];
        pick_tail    = post_tail[e*6+:6];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q     <= 1'b0;
      from_ram_q <= 1'b0;
    end else if (pick) begin
      walk_q     <= pick_waiters;
      from_ram_q <= 1'b0;
    end else if (walk_q) begin
      walk_q     <= !walk_end;
      from_ram_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      cur_q     <= pick_head;
      tail_q    <= pick_tail;
      result_q  <= pick_result;
      locator_q <= pick_locator;
    end
  end

  // The link of a waiter is read while that waiter is posted, so its
  // successor arrives in time for the next cycle.
  sd_ram_1r1w #(
      .WIDTH (SD_TAG_W),
      .DEPTH (SD_NUM_TAGS),
      .ADDR_W(SD_TAG_W)
  ) u_links (
      .clk      (clk),
      .ram_ren  (walk_q),
      .ram_raddr(cur),
      .ram_rdata(link_rdata),
      .ram_wen  (post_link_write),
      .ram_waddr(post_link_tag),
      .ram_wdata(post_link_next)
  );

  // result register
  reg        res_valid_q;
  reg [ 5:0] res_tag_q;
  reg [ 2:0] res_result_q;
  reg [63:0] res_locator_q;
  reg        evt_index_error_q;
  reg        evt_chain_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q       <= 1'b0;
      evt_index_error_q <= 1'b0;
      evt_chain_error_q <= 1'b0;
    end else begin
      res_valid_q <= pick || walk_q;
      evt_index_error_q <= pick && (pick_result == SD_RESULT_READ_ERROR ||
                                    pick_result == SD_RESULT_WRITE_ERROR);
      evt_chain_error_q <= pick && pick_result == SD_RESULT_CHAIN_ERROR;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      res_tag_q     <= pick_tag;
      res_result_q  <= pick_result;
      res_locator_q <= pick_locator;
    end else if (walk_q) begin
      res_tag_q     <= cur;
      res_result_q  <= result_q == SD_RESULT_NEW ? SD_RESULT_DUPLICATE : result_q;
      res_locator_q <= locator_q;
    end
  end

  assign post_grant           = grant;
  assign idx_res_valid        = res_valid_q;
  assign idx_res_tag          = res_tag_q;
  assign idx_res_result       = res_result_q;
  assign idx_res_locator      = res_locator_q;
  assign post_evt_index_error = evt_index_error_q;
  assign post_evt_chain_error = evt_chain_error_q;
  assign post_busy            = walk_q || res_valid_q || !queue_empty;

endmodule
