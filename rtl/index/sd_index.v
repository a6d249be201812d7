// Index engine: in-flight table, merge, bucket order, bucket walk and insert
//
// Every digest is compared with all live probe and write-back entries. An
// equal digest joins that entry's waiters, a digest of a busy bucket takes a
// probe that waits for the bucket's youngest entry to hand it on, and any
// other digest takes a probe that reads at once. Probes read and follow the
// chain, misses move to write-back entries for the insert or spill, and every
// retired entry posts its result and then its waiters' results.
module sd_index (
    input  wire         clk,
    input  wire         rst_n,
    // digests from the SHA-256 bank
    input  wire         sha_dig_valid,
    input  wire [  5:0] sha_dig_tag,
    input  wire [255:0] sha_dig_data,
    output wire         idx_dig_ready,
    // results to the record unit
    output wire         idx_res_valid,
    output wire [  5:0] idx_res_tag,
    output wire [  2:0] idx_res_result,
    output wire [ 63:0] idx_res_locator,
    // index memory
    output wire [ 47:0] m_axi_araddr,
    output wire [  3:0] m_axi_arid,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [127:0] m_axi_rdata,
    input  wire [  3:0] m_axi_rid,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  3:0] m_axi_awid,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    // registers
    input  wire [ 47:0] reg_index_base,
    input  wire [  5:0] reg_bucket_bits,
    input  wire [  7:0] reg_chain_limit,
    input  wire         reg_locator_we,
    input  wire [ 63:0] reg_locator_wdata,
    output wire [ 63:0] idx_locator_next,
    input  wire         reg_free_push,
    // Bits 6:0 are zero, the register refuses anything else.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 47:0] reg_free_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         idx_free_full,
    output wire [  5:0] idx_free_level,
    // events
    output wire         idx_evt_probe,
    output wire         idx_evt_merged,
    output wire         idx_evt_read,
    output wire         idx_evt_chain_read,
    output wire         idx_evt_spill,
    output wire         idx_evt_free_empty,
    output wire         idx_evt_index_error,
    output wire         idx_evt_chain_error,
    output wire         idx_idle
);

  `include "sd_params.vh"

  localparam integer PROBES = SD_PROBE_ENTRIES;
  localparam integer PROBE_W = SD_PROBE_W;
  localparam integer WBS = SD_WB_ENTRIES;
  localparam integer ENTRIES = PROBES + WBS;
  localparam integer ID_W = SD_AXI_ID_W;
  localparam integer BUCKET_W = SD_AXI_ADDR_W - 7;
  localparam [PROBE_W-1:0] CREDITS = PROBES[PROBE_W-1:0];
  localparam [PROBES-1:0] PROBE_ONE = {{(PROBES - 1) {1'b0}}, 1'b1};
  localparam [WBS-1:0] WB_ONE = {{(WBS - 1) {1'b0}}, 1'b1};

  integer p;
  integer w;
  genvar i;

  // probe entry state
  wire [         PROBES-1:0] probe_free;
  wire [         PROBES-1:0] probe_live;
  wire [         PROBES-1:0] probe_retire;
  wire [         PROBES-1:0] probe_read_request;
  wire [         PROBES-1:0] probe_handoff_request;
  wire [     PROBES*256-1:0] probe_digest;
  wire [       PROBES*6-1:0] probe_tag;
  wire [PROBES*BUCKET_W-1:0] probe_bucket;
  wire [         PROBES-1:0] probe_chain;
  wire [         PROBES-1:0] probe_spill;
  wire [       PROBES*2-1:0] probe_slot;
  wire [       PROBES*3-1:0] probe_result;
  wire [      PROBES*64-1:0] probe_locator;
  wire [         PROBES-1:0] probe_waiters;
  wire [       PROBES*6-1:0] probe_head;
  wire [       PROBES*6-1:0] probe_tail;
  wire [         PROBES-1:0] probe_follower;
  wire [ PROBES*PROBE_W-1:0] probe_follower_probe;

  // write-back entry state
  wire [            WBS-1:0] wb_free;
  wire [            WBS-1:0] wb_live;
  wire [            WBS-1:0] wb_retire;
  wire [            WBS-1:0] wb_pop_request;
  wire [            WBS-1:0] wb_empty_request;
  wire [            WBS-1:0] wb_write_request;
  wire [          WBS*2-1:0] wb_step;
  wire [        WBS*256-1:0] wb_digest;
  wire [          WBS*6-1:0] wb_tag;
  wire [   WBS*BUCKET_W-1:0] wb_bucket;
  wire [   WBS*BUCKET_W-1:0] wb_new_bucket;
  wire [          WBS*2-1:0] wb_slot;
  wire [          WBS*3-1:0] wb_result;
  wire [         WBS*64-1:0] wb_locator;
  wire [            WBS-1:0] wb_waiters;
  wire [          WBS*6-1:0] wb_head;
  wire [          WBS*6-1:0] wb_tail;
  wire [            WBS-1:0] wb_follower;
  wire [    WBS*PROBE_W-1:0] wb_follower_probe;

  // whole table, probes first
  wire [        ENTRIES-1:0] entry_live;
  wire [        ENTRIES-1:0] entry_retire;
  wire [        ENTRIES-1:0] entry_follower;
  wire [ENTRIES*PROBE_W-1:0] entry_follower_probe;
  wire [      ENTRIES*6-1:0] entry_tail;
  wire [        ENTRIES-1:0] entry_waiters;

  assign entry_live           = {wb_live, probe_live};
  assign entry_retire         = {wb_retire, probe_retire};
  assign entry_follower       = {wb_follower, probe_follower};
  assign entry_follower_probe = {wb_follower_probe, probe_follower_probe};
  assign entry_tail           = {wb_tail, probe_tail};
  assign entry_waiters        = {wb_waiters, probe_waiters};

  // digest intake
  reg  [PROBE_W-1:0] credit_q;
  reg                ready_q;
  wire               accept;

  assign accept        = sha_dig_valid && ready_q;
  assign idx_dig_ready = ready_q;

  wire                valid_b;
  wire [         5:0] tag_b;
  wire [       255:0] digest_b;
  wire [BUCKET_W-1:0] bucket_b;
  wire [ ENTRIES-1:0] equal_raw_b;
  wire [ ENTRIES-1:0] same_raw_b;
  wire                ahead_equal_b;
  wire                ahead_same_b;
  wire                match_busy;

  sd_index_match #(
      .ENTRIES(ENTRIES)
  ) u_match (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_bucket_bits    (reg_bucket_bits),
      .cfg_index_base     (reg_index_base),
      .match_in_valid     (accept),
      .match_in_tag       (sha_dig_tag),
      .match_in_digest    (sha_dig_data),
      .match_entry_digest ({wb_digest, probe_digest}),
      .match_valid_b      (valid_b),
      .match_tag_b        (tag_b),
      .match_digest_b     (digest_b),
      .match_bucket_b     (bucket_b),
      .match_equal_b      (equal_raw_b),
      .match_same_b       (same_raw_b),
      .match_ahead_equal_b(ahead_equal_b),
      .match_ahead_same_b (ahead_same_b),
      .match_busy         (match_busy)
  );

  // Stage A compared against the table as it was one cycle before stage B.
  // The probe allocated in that cycle takes the direct compare with the
  // digest ahead, and the write-back entry loaded in that cycle takes the
  // compare of the probe it came from, which stage A still saw.
  reg               alloc_last_q;
  reg [PROBE_W-1:0] alloc_last_probe_q;
  reg               handoff_last_q;
  reg [PROBE_W-1:0] handoff_last_probe_q;
  reg [   ID_W-1:0] handoff_last_wb_q;
  reg [ENTRIES-1:0] equal_b;
  reg [ENTRIES-1:0] same_b;

  always @(*) begin
    equal_b = equal_raw_b;
    same_b  = same_raw_b;
    for (p = 0; p < PROBES; p = p + 1) begin
      if (alloc_last_q && alloc_last_probe_q == p[PROBE_W-1:0]) begin
        equal_b[p] = ahead_equal_b;
        same_b[p]  = ahead_same_b;
      end
    end
    for (w = 0; w < WBS; w = w + 1) begin
      if (handoff_last_q && handoff_last_wb_q == w[ID_W-1:0]) begin
        equal_b[PROBES+w] = equal_raw_b[{1'b0, handoff_last_probe_q}];
        same_b[PROBES+w]  = same_raw_b[{1'b0, handoff_last_probe_q}];
      end
    end
  end

  // merge, follow or read at once; entries retiring now are left out
  wire [ENTRIES-1:0] candidate;
  wire [ENTRIES-1:0] merge_into;
  wire [ENTRIES-1:0] follow_after;
  wire               merge;
  wire               alloc;
  wire               alloc_wait;
  wire [ PROBES-1:0] alloc_probe;
  reg  [PROBE_W-1:0] alloc_index;
  reg  [        5:0] merge_tail;
  reg                merge_waiters;

  assign candidate    = entry_live & ~entry_retire;
  assign merge_into   = {ENTRIES{valid_b}} & candidate & equal_b;
  assign merge        = |merge_into;
  assign follow_after = {ENTRIES{valid_b && !merge}} & candidate & same_b & ~entry_follower;
  assign alloc        = valid_b && !merge;
  assign alloc_wait   = |follow_after;
  assign alloc_probe  = {PROBES{alloc}} & probe_free & (~probe_free + PROBE_ONE);

  always @(*) begin
    alloc_index = {PROBE_W{1'b0}};
    for (p = 0; p < PROBES; p = p + 1) begin
      if (probe_free[p] && !(|(probe_free & ((PROBE_ONE << p) - PROBE_ONE)))) begin
        alloc_index = p[PROBE_W-1:0];
      end
    end
  end

  always @(*) begin
    merge_tail    = 6'd0;
    merge_waiters = 1'b0;
    for (p = 0; p < ENTRIES; p = p + 1) begin
      if (merge_into[p]) begin
        merge_tail    = merge_tail | entry_tail[p*6+:6];
        merge_waiters = merge_waiters | entry_waiters[p];
      end
    end
  end

  // hand-off to the follower of every retiring entry
  reg [PROBES-1:0] release_probe;

  always @(*) begin
    release_probe = {PROBES{1'b0}};
    for (p = 0; p < ENTRIES; p = p + 1) begin
      if (entry_retire[p] && entry_follower[p]) begin
        release_probe = release_probe | (PROBE_ONE << entry_follower_probe[p*PROBE_W+:PROBE_W]);
      end
    end
  end

  // probe to write-back hand-off, one per cycle
  wire [  PROBES-1:0] handoff_grant;
  wire                handoff;
  wire [     WBS-1:0] handoff_wb;
  reg  [ PROBE_W-1:0] handoff_probe_index;
  reg  [    ID_W-1:0] handoff_wb_index;
  reg  [       255:0] handoff_digest;
  reg  [         5:0] handoff_tag;
  reg  [BUCKET_W-1:0] handoff_bucket;
  reg                 handoff_spill;
  reg  [         1:0] handoff_slot;
  reg                 handoff_waiters;
  reg  [         5:0] handoff_head;
  reg  [         5:0] handoff_tail;
  reg                 handoff_follower;
  reg  [ PROBE_W-1:0] handoff_follower_probe;
  reg                 handoff_append;
  reg                 handoff_follow;

  assign handoff    = |probe_handoff_request && |wb_free;
  assign handoff_wb = {WBS{handoff}} & wb_free & (~wb_free + WB_ONE);

  sd_index_rr #(
      .WIDTH(PROBES)
  ) u_handoff_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .rr_request(probe_handoff_request),
      .rr_take   (handoff),
      .rr_grant  (handoff_grant)
  );

  // The hand-off carries any merge or follower that lands on the probe in
  // the same cycle.
  always @(*) begin
    handoff_probe_index    = {PROBE_W{1'b0}};
    handoff_digest         = 256'd0;
    handoff_tag            = 6'd0;
    handoff_bucket         = {BUCKET_W{1'b0}};
    handoff_spill          = 1'b0;
    handoff_slot           = 2'd0;
    handoff_waiters        = 1'b0;
    handoff_head           = 6'd0;
    handoff_tail           = 6'd0;
    handoff_follower       = 1'b0;
    handoff_follower_probe = {PROBE_W{1'b0}};
    handoff_append         = 1'b0;
    handoff_follow         = 1'b0;
    for (p = 0; p < PROBES; p = p + 1) begin
      if (handoff_grant[p]) begin
        handoff_probe_index    = handoff_probe_index | p[PROBE_W-1:0];
        handoff_digest         = handoff_digest | probe_digest[p*256+:256];
        handoff_tag            = handoff_tag | probe_tag[p*6+:6];
        handoff_bucket         = handoff_bucket | probe_bucket[p*BUCKET_W+:BUCKET_W];
        handoff_spill          = handoff_spill | probe_spill[p];
        handoff_slot           = handoff_slot | probe_slot[p*2+:2];
        handoff_waiters        = handoff_waiters | probe_waiters[p];
        handoff_head           = handoff_head | probe_head[p*6+:6];
        handoff_tail           = handoff_tail | probe_tail[p*6+:6];
        handoff_follower       = handoff_follower | probe_follower[p];
        handoff_follower_probe = handoff_follower_probe | probe_follower_probe[p*PROBE_W+:PROBE_W];
        handoff_append         = handoff_append | merge_into[p];
        handoff_follow         = handoff_follow | follow_after[p];
      end
    end
    handoff_wb_index = {ID_W{1'b0}};
    for (w = 0; w < WBS; w = w + 1) begin
      if (handoff_wb[w]) begin
        handoff_wb_index = handoff_wb_index | w[ID_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last_q   <= 1'b0;
      handoff_last_q <= 1'b0;
    end else begin
      alloc_last_q   <= alloc;
      handoff_last_q <= handoff;
    end
  end

  always @(posedge clk) begin
    alloc_last_probe_q   <= alloc_index;
    handoff_last_probe_q <= handoff_probe_index;
    handoff_last_wb_q    <= handoff_wb_index;
  end

  // locator counter
  // The counter steps in 16-bit segments, with a registered flag for every
  // segment that is all ones. The carry into a segment is then a short AND of
  // flags, so the hand-off decision never feeds a 64-bit carry chain.
  localparam integer SEGMENT_W = 16;
  localparam integer SEGMENTS = 64 / SEGMENT_W;
  localparam [SEGMENT_W-1:0] SEGMENT_ONE = {{(SEGMENT_W - 1) {1'b0}}, 1'b1};
  localparam [SEGMENT_W-1:0] SEGMENT_LAST = {{(SEGMENT_W - 1) {1'b1}}, 1'b0};

  reg     [        63:0] locator_q;
  reg     [SEGMENTS-2:0] locator_ones_q;
  reg     [SEGMENTS-1:0] locator_carry;
  integer                segment;

  always @(*) begin
    locator_carry[0] = 1'b1;
    for (segment = 1; segment < SEGMENTS; segment = segment + 1) begin
      locator_carry[segment] = locator_carry[segment-1] && locator_ones_q[segment-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locator_q      <= 64'd0;
      locator_ones_q <= {(SEGMENTS - 1) {1'b0}};
    end else if (reg_locator_we) begin
      locator_q <= reg_locator_wdata;
      for (segment = 0; segment < SEGMENTS - 1; segment = segment + 1) begin
        locator_ones_q[segment] <= &reg_locator_wdata[segment*SEGMENT_W+:SEGMENT_W];
      end
    end else if (handoff) begin
      for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
        if (locator_carry[segment]) begin
          locator_q[segment*SEGMENT_W+:SEGMENT_W] <=
              locator_q[segment*SEGMENT_W+:SEGMENT_W] + SEGMENT_ONE;
        end
      end
      for (segment = 0; segment < SEGMENTS - 1; segment = segment + 1) begin
        if (locator_carry[segment]) begin
          locator_ones_q[segment] <= locator_q[segment*SEGMENT_W+:SEGMENT_W] == SEGMENT_LAST;
        end
      end
    end
  end

  assign idx_locator_next = locator_q;

  // read port
  wire [ PROBES-1:0] read_issue;
  wire               beat;
  wire [PROBE_W-1:0] beat_probe;
  wire [        2:0] beat_index;
  wire               beat_equal;
  wire               beat_error;
  wire               beat_next_zero;
  wire [      127:0] beat_data;
  wire               rd_busy;
  wire               rd_evt_read;
  wire               rd_evt_chain_read;

  sd_index_rd #(
      .PROBES (PROBES),
      .PROBE_W(PROBE_W)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_request       (probe_read_request),
      .rd_bucket        (probe_bucket),
      .rd_chain         (probe_chain),
      .rd_digest        (probe_digest),
      .rd_issue         (read_issue),
      .rd_beat          (beat),
      .rd_beat_probe    (beat_probe),
      .rd_beat_index    (beat_index),
      .rd_beat_equal    (beat_equal),
      .rd_beat_error    (beat_error),
      .rd_beat_next_zero(beat_next_zero),
      .rd_beat_data     (beat_data),
      .rd_busy          (rd_busy),
      .rd_evt_read      (rd_evt_read),
      .rd_evt_chain_read(rd_evt_chain_read),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arid       (m_axi_arid),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );

  // retired entries to the poster
  wire               response;
  wire [   ID_W-1:0] response_wb;
  wire               response_error;
  wire               wr_busy;

  wire [ENTRIES-1:0] post_grant;
  wire               post_busy;
  wire               post_evt_index_error;
  wire               post_evt_chain_error;

  sd_index_post #(
      .PROBES (PROBES),
      .PROBE_W(PROBE_W),
      .WBS    (WBS)
  ) u_post (
      .clk                 (clk),
      .rst_n               (rst_n),
      .post_probe_retire   (|probe_retire),
      .post_probe_index    (beat_probe),
      .post_wb_retire      (|wb_retire),
      .post_wb_index       (response_wb),
      .post_tag            ({wb_tag, probe_tag}),
      .post_result         ({wb_result, probe_result}),
      .post_locator        ({wb_locator, probe_locator}),
      .post_waiters        ({wb_waiters, probe_waiters}),
      .post_head           ({wb_head, probe_head}),
      .post_tail           ({wb_tail, probe_tail}),
      .post_grant          (post_grant),
      .post_link_write     (merge && merge_waiters),
      .post_link_tag       (merge_tail),
      .post_link_next      (tag_b),
      .idx_res_valid       (idx_res_valid),
      .idx_res_tag         (idx_res_tag),
      .idx_res_result      (idx_res_result),
      .idx_res_locator     (idx_res_locator),
      .post_evt_index_error(post_evt_index_error),
      .post_evt_chain_error(post_evt_chain_error),
      .post_busy           (post_busy)
  );

  // probe entries
  generate
    for (i = 0; i < PROBES; i = i + 1) begin : g_probe
      sd_index_probe u_probe (
          .clk                  (clk),
          .rst_n                (rst_n),
          .cfg_chain_limit      (reg_chain_limit),
          .probe_alloc          (alloc_probe[i]),
          .probe_alloc_wait     (alloc_wait),
          .probe_alloc_digest   (digest_b),
          .probe_alloc_tag      (tag_b),
          .probe_alloc_bucket   (bucket_b),
          .probe_append         (merge_into[i]),
          .probe_append_tag     (tag_b),
          .probe_follow         (follow_after[i]),
          .probe_follow_probe   (alloc_index),
          .probe_release        (release_probe[i]),
          .probe_issue          (read_issue[i]),
          .probe_beat           (beat && beat_probe == i),
          .probe_beat_index     (beat_index),
          .probe_beat_equal     (beat_equal),
          .probe_beat_error     (beat_error),
          .probe_beat_next_zero (beat_next_zero),
          .probe_beat_data      (beat_data),
          .probe_handoff        (handoff_grant[i] && handoff),
          .probe_posted         (post_grant[i]),
          .probe_free           (probe_free[i]),
          .probe_live           (probe_live[i]),
          .probe_retire         (probe_retire[i]),
          .probe_read_request   (probe_read_request[i]),
          .probe_handoff_request(probe_handoff_request[i]),
          .probe_digest         (probe_digest[i*256+:256]),
          .probe_tag            (probe_tag[i*6+:6]),
          .probe_bucket         (probe_bucket[i*BUCKET_W+:BUCKET_W]),
          .probe_chain          (probe_chain[i]),
          .probe_spill          (probe_spill[i]),
          .probe_slot           (probe_slot[i*2+:2]),
          .probe_result         (probe_result[i*3+:3]),
          .probe_locator        (probe_locator[i*64+:64]),
          .probe_waiters        (probe_waiters[i]),
          .probe_head           (probe_head[i*6+:6]),
          .probe_tail           (probe_tail[i*6+:6]),
          .probe_follower       (probe_follower[i]),
          .probe_follower_probe (probe_follower_probe[i*PROBE_W+:PROBE_W])
      );
    end
  endgenerate

  // free list and spill pops
  wire                free_head_valid;
  wire [BUCKET_W-1:0] free_head_bucket;
  wire                free_empty;
  wire [     WBS-1:0] pop_grant;
  wire                pop;
  wire [     WBS-1:0] empty_report;

  assign pop          = free_head_valid && |wb_pop_request;
  assign empty_report = {WBS{free_empty}} & wb_empty_request & (~wb_empty_request + WB_ONE);

  sd_index_rr #(
      .WIDTH(WBS)
  ) u_pop_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .rr_request(wb_pop_request),
      .rr_take   (pop),
      .rr_grant  (pop_grant)
  );

  sd_index_free u_free (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_push       (reg_free_push),
      .free_push_bucket(reg_free_addr[47:7]),
      .free_pop        (pop),
      .free_head_valid (free_head_valid),
      .free_head_bucket(free_head_bucket),
      .free_empty      (free_empty),
      .free_full       (idx_free_full),
      .free_level      (idx_free_level)
  );

  // write port
  wire [WBS-1:0] write_issue;

  sd_index_wr #(
      .WBS(WBS)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_request       (wb_write_request),
      .wr_step          (wb_step),
      .wr_slot          (wb_slot),
      .wr_bucket        (wb_bucket),
      .wr_new_bucket    (wb_new_bucket),
      .wr_locator       (wb_locator),
      .wr_digest        (wb_digest),
      .wr_issue         (write_issue),
      .wr_response      (response),
      .wr_response_wb   (response_wb),
      .wr_response_error(response_error),
      .wr_busy          (wr_busy),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

  // write-back entries
  generate
    for (i = 0; i < WBS; i = i + 1) begin : g_wb
      sd_index_wb u_wb (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .wb_load               (handoff_wb[i]),
          .wb_load_digest        (handoff_digest),
          .wb_load_tag           (handoff_tag),
          .wb_load_bucket        (handoff_bucket),
          .wb_load_spill         (handoff_spill),
          .wb_load_slot          (handoff_slot),
          .wb_load_locator       (locator_q),
          .wb_load_waiters       (handoff_waiters || handoff_append),
          .wb_load_head          (handoff_waiters ? handoff_head : tag_b),
          .wb_load_tail          (handoff_append ? tag_b : handoff_tail),
          .wb_load_follower      (handoff_follower || handoff_follow),
          .wb_load_follower_probe(handoff_follow ? alloc_index : handoff_follower_probe),
          .wb_append             (merge_into[PROBES+i]),
          .wb_append_tag         (tag_b),
          .wb_follow             (follow_after[PROBES+i]),
          .wb_follow_probe       (alloc_index),
          .wb_pop                (pop_grant[i] && pop),
          .wb_pop_bucket         (free_head_bucket),
          .wb_empty_seen         (empty_report[i]),
          .wb_issue              (write_issue[i]),
          .wb_response           (response && response_wb == i),
          .wb_response_error     (response_error),
          .wb_posted             (post_grant[PROBES+i]),
          .wb_free               (wb_free[i]),
          .wb_live               (wb_live[i]),
          .wb_retire             (wb_retire[i]),
          .wb_pop_request        (wb_pop_request[i]),
          .wb_empty_request      (wb_empty_request[i]),
          .wb_write_request      (wb_write_request[i]),
          .wb_step               (wb_step[i*2+:2]),
          .wb_digest             (wb_digest[i*256+:256]),
          .wb_tag                (wb_tag[i*6+:6]),
          .wb_bucket             (wb_bucket[i*BUCKET_W+:BUCKET_W]),
          .wb_new_bucket         (wb_new_bucket[i*BUCKET_W+:BUCKET_W]),
          .wb_slot               (wb_slot[i*2+:2]),
          .wb_result             (wb_result[i*3+:3]),
          .wb_locator            (wb_locator[i*64+:64]),
          .wb_waiters            (wb_waiters[i]),
          .wb_head               (wb_head[i*6+:6]),
          .wb_tail               (wb_tail[i*6+:6]),
          .wb_follower           (wb_follower[i]),
          .wb_follower_probe     (wb_follower_probe[i*PROBE_W+:PROBE_W])
      );
    end
  endgenerate

  // Credits count probe entries not yet promised to a digest in the compare
  // pipeline, so a registered ready never admits a digest without a probe.
  wire [PROBE_W-1:0] credit_next;
  wire               probe_posted;

  assign probe_posted = |post_grant[PROBES-1:0];
  assign credit_next  = credit_q - {{(PROBE_W - 1) {1'b0}}, accept} +
                        {{(PROBE_W - 1) {1'b0}}, merge} + {{(PROBE_W - 1) {1'b0}}, handoff} +
                        {{(PROBE_W - 1) {1'b0}}, probe_posted};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDITS;
      ready_q  <= 1'b0;
    end else begin
      credit_q <= credit_next;
      ready_q  <= credit_next != {PROBE_W{1'b0}};
    end
  end

  // events and idle
  reg evt_probe_q;
  reg evt_merged_q;
  reg evt_spill_q;
  reg evt_free_empty_q;
  reg idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_probe_q      <= 1'b0;
      evt_merged_q     <= 1'b0;
      evt_spill_q      <= 1'b0;
      evt_free_empty_q <= 1'b0;
      idle_q           <= 1'b1;
    end else begin
      evt_probe_q <= alloc;
      evt_merged_q <= merge;
      evt_spill_q <= pop;
      evt_free_empty_q <= |empty_report;
      idle_q           <= &probe_free && &wb_free && !accept && !match_busy && !rd_busy &&
                          !wr_busy && !post_busy;
    end
  end

  assign idx_evt_probe       = evt_probe_q;
  assign idx_evt_merged      = evt_merged_q;
  assign idx_evt_read        = rd_evt_read;
  assign idx_evt_chain_read  = rd_evt_chain_read;
  assign idx_evt_spill       = evt_spill_q;
  assign idx_evt_free_empty  = evt_free_empty_q;
  assign idx_evt_index_error = post_evt_index_error;
  assign idx_evt_chain_error = post_evt_chain_error;
  assign idx_idle            = idle_q;

endmodule
