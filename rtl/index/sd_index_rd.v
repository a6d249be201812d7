// Bucket read port: AR issue among probe entries, R beats to the owning probe
//
// Probes waiting to read are served round-robin into one AR register, each
// read with an ID from a pool of 16. An ID returns to the pool at its RLAST
// and can go out again on the next AR, so the read channel never waits for a
// probe that is still busy with its last beat. Every R beat is registered,
// routed to the probe that owns its ID, matched against that probe's digest
// half in the next stage and then handed to the probe.
module sd_index_rd #(
    parameter integer PROBES  = 24,
    parameter integer PROBE_W = 5
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // probe side
    input  wire [    PROBES-1:0] rd_request,
    input  wire [ PROBES*41-1:0] rd_bucket,
    input  wire [    PROBES-1:0] rd_chain,
    input  wire [PROBES*256-1:0] rd_digest,
    output wire [    PROBES-1:0] rd_issue,
    output wire                  rd_beat,
    output wire [   PROBE_W-1:0] rd_beat_probe,
    output wire [           2:0] rd_beat_index,
    output wire                  rd_beat_equal,
    output wire                  rd_beat_error,
    output wire                  rd_beat_next_zero,
    output wire [         127:0] rd_beat_data,
    output wire                  rd_busy,
    output wire                  rd_evt_read,
    output wire                  rd_evt_chain_read,
    // AXI read channels
    output wire [          47:0] m_axi_araddr,
    output wire [           3:0] m_axi_arid,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    input  wire [         127:0] m_axi_rdata,
    input  wire [           3:0] m_axi_rid,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready
);

  `include "sd_params.vh"
  `include "sd_bucket.vh"

  localparam integer IDS = SD_READ_IDS;
  localparam integer ID_W = SD_AXI_ID_W;
  localparam integer BUCKET_W = 41;
  localparam integer GROUPS = 8;
  localparam integer GROUP_W = 16;
  localparam [IDS-1:0] ID_ONE = {{(IDS - 1) {1'b0}}, 1'b1};

  integer               p;
  integer               k;

  // read ID pool
  // An RLAST accepted in this cycle hands its ID straight to the AR register
  // when no other ID is free. That keeps the ID idle for no cycle between two
  // reads, at the price of a short path from the R inputs to the AR load.
  reg                   ready_q;
  reg     [    IDS-1:0] id_free_q;
  reg     [PROBE_W-1:0] id_owner_q   [0:IDS-1];
  reg     [   ID_W-1:0] lowest_free;
  wire                  take;
  wire                  id_return;
  wire                  id_any_free;
  wire                  id_available;
  wire    [   ID_W-1:0] id_pick;

  assign take         = m_axi_rvalid && ready_q;
  assign id_return    = take && m_axi_rlast;
  assign id_any_free  = |id_free_q;
  assign id_available = id_any_free || id_return;
  assign id_pick      = id_any_free ? lowest_free : m_axi_rid;

  always @(*) begin
    lowest_free = {ID_W{1'b0}};
    for (k = IDS - 1; k >= 0; k = k - 1) begin
      if (id_free_q[k]) begin
        lowest_free = k[ID_W-1:0];
      end
    end
  end

  // read request register
  reg                 ar_valid_q;
  reg  [BUCKET_W-1:0] ar_bucket_q;
  reg                 ar_chain_q;
  reg  [    ID_W-1:0] ar_id_q;
  wire                ar_load;
  wire [  PROBES-1:0] grant;
  reg  [BUCKET_W-1:0] grant_bucket;
  reg  [ PROBE_W-1:0] grant_probe;
  reg                 grant_chain;

  assign ar_load = (!ar_valid_q || m_axi_arready) && |rd_request && id_available;

  sd_index_rr #(
      .WIDTH(PROBES)
  ) u_ar_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .rr_request(rd_request),
      .rr_take   (ar_load),
      .rr_grant  (grant)
  );

  always @(*) begin
    grant_bucket = {BUCKET_W{1'b0}};
    grant_probe  = {PROBE_W{1'b0}};
    grant_chain  = 1'b0;
    for (p = 0; p < PROBES; p = p + 1) begin
      if (grant[p]) begin
        grant_bucket = grant_bucket | rd_bucket[p*BUCKET_W+:BUCKET_W];
        grant_probe  = grant_probe | p[PROBE_W-1:0];
        grant_chain  = grant_chain | rd_chain[p];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_bucket_q <= grant_bucket;
      ar_chain_q  <= grant_chain;
      ar_id_q     <= id_pick;
    end
  end

  // The load takes the ID after the RLAST has returned it, so a reused ID
  // stays taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free_q <= {IDS{1'b1}};
    end else begin
      id_free_q <= (id_free_q | ({IDS{id_return}} & (ID_ONE << m_axi_rid))) &
                   ~({IDS{ar_load}} & (ID_ONE << id_pick));
    end
  end

  // The RLAST that returns an ID reads its old owner, because the owner
  // written by a load in the same cycle lands at the edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < IDS; k = k + 1) begin
        id_owner_q[k] <= {PROBE_W{1'b0}};
      end
    end else if (ar_load) begin
      id_owner_q[id_pick] <= grant_probe;
    end
  end

  assign rd_issue      = ar_load ? grant : {PROBES{1'b0}};
  assign m_axi_araddr  = {ar_bucket_q, 7'd0};
  assign m_axi_arid    = ar_id_q;
  assign m_axi_arlen   = SD_BKT_BURST_LEN;
  assign m_axi_arsize  = SD_BKT_BURST_SIZE;
  assign m_axi_arburst = SD_AXI_BURST_INCR;
  assign m_axi_arvalid = ar_valid_q;

  // beat register
  reg               r0_valid_q;
  reg [PROBE_W-1:0] r0_probe_q;
  reg [        2:0] r0_index_q;
  reg [      127:0] r0_data_q;
  reg               r0_error_q;
  reg [        2:0] beat_count_q[0:IDS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      r0_valid_q <= 1'b0;
      for (k = 0; k < IDS; k = k + 1) begin
        beat_count_q[k] <= 3'd0;
      end
    end else begin
      ready_q    <= 1'b1;
      r0_valid_q <= take;
      if (take) begin
        beat_count_q[m_axi_rid] <= m_axi_rlast ? 3'd0 : beat_count_q[m_axi_rid] + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      r0_probe_q <= id_owner_q[m_axi_rid];
      r0_index_q <= beat_count_q[m_axi_rid];
      r0_data_q  <= m_axi_rdata;
      r0_error_q <= m_axi_rresp != SD_AXI_RESP_OKAY;
    end
  end

  // partial compare with the owning probe's digest half
  reg  [     127:0] expect_half;
  wire [GROUPS-1:0] group_equal;
  genvar g;

  always @(*) begin
    expect_half = 128'd0;
    for (p = 0; p < PROBES; p = p + 1) begin
      if (r0_probe_q == p[PROBE_W-1:0]) begin
        expect_half = r0_index_q[0] ? rd_digest[p*256+128+:128] : rd_digest[p*256+:128];
      end
    end
  end

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign group_equal[g] = r0_data_q[g*GROUP_W+:GROUP_W] == expect_half[g*GROUP_W+:GROUP_W];
    end
  endgenerate

  reg               r1_valid_q;
  reg [PROBE_W-1:0] r1_probe_q;
  reg [        2:0] r1_index_q;
  reg [ GROUPS-1:0] r1_equal_q;
  reg               r1_error_q;
  reg               r1_next_zero_q;
  reg [      127:0] r1_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= r0_valid_q;
    end
  end

  always @(posedge clk) begin
    if (r0_valid_q) begin
      r1_probe_q     <= r0_probe_q;
      r1_index_q     <= r0_index_q;
      r1_equal_q     <= group_equal;
      r1_error_q     <= r0_error_q;
      r1_next_zero_q <= r0_data_q[64+SD_BKT_NEXT_LSB+:41] == 41'd0;
      r1_data_q      <= r0_data_q;
    end
  end

  assign rd_beat           = r1_valid_q;
  assign rd_beat_probe     = r1_probe_q;
  assign rd_beat_index     = r1_index_q;
  assign rd_beat_equal     = &r1_equal_q;
  assign rd_beat_error     = r1_error_q;
  assign rd_beat_next_zero = r1_next_zero_q;
  assign rd_beat_data      = r1_data_q;
  assign m_axi_rready      = ready_q;

  // counters and idle
  reg evt_read_q;
  reg evt_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_read_q  <= 1'b0;
      evt_chain_q <= 1'b0;
    end else begin
      evt_read_q  <= ar_valid_q && m_axi_arready;
      evt_chain_q <= ar_valid_q && m_axi_arready && ar_chain_q;
    end
  end

  assign rd_evt_read       = evt_read_q;
  assign rd_evt_chain_read = evt_chain_q;
  assign rd_busy           = ar_valid_q || r0_valid_q || r1_valid_q;

endmodule
