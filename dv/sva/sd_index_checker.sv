// Bound assertions for the index engine
module sd_index_checker #(
    parameter int PROBES = 24,
    parameter int PROBE_W = 5,
    parameter int WBS = 16,
    parameter int ENTRIES = PROBES + WBS
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sha_dig_valid,
    input logic [                5:0] sha_dig_tag,
    input logic                       idx_dig_ready,
    input logic                       idx_res_valid,
    input logic [                5:0] idx_res_tag,
    input logic [                2:0] idx_res_result,
    input logic [               47:0] m_axi_araddr,
    input logic [                3:0] m_axi_arid,
    input logic [                7:0] m_axi_arlen,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [                3:0] m_axi_rid,
    input logic                       m_axi_rlast,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic [               47:0] m_axi_awaddr,
    input logic [                3:0] m_axi_awid,
    input logic [                7:0] m_axi_awlen,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [              127:0] m_axi_wdata,
    input logic [               15:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [                3:0] m_axi_bid,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic [                5:0] reg_bucket_bits,
    input logic                       reg_locator_we,
    input logic [               63:0] reg_locator_wdata,
    input logic [               63:0] idx_locator_next,
    input logic                       reg_free_push,
    input logic                       idx_free_full,
    input logic [                5:0] idx_free_level,
    input logic                       idx_idle,
    // table state
    input logic [        ENTRIES-1:0] entry_live,
    input logic [        ENTRIES-1:0] entry_retire,
    input logic [        ENTRIES-1:0] entry_follower,
    input logic [ENTRIES*PROBE_W-1:0] entry_follower_probe,
    input logic [    ENTRIES*256-1:0] entry_digest,
    input logic [         PROBES-1:0] probe_free,
    input logic [         PROBES-1:0] probe_read_request,
    input logic [         PROBES-1:0] read_issue,
    input logic [        PROBE_W-1:0] read_id_owner       [16],
    input logic                       beat,
    input logic [        PROBE_W-1:0] beat_probe,
    input logic [            WBS-1:0] wb_free,
    input logic                       valid_a,
    input logic                       valid_b,
    input logic [        ENTRIES-1:0] merge_into,
    input logic [        ENTRIES-1:0] equal_b,
    input logic [        ENTRIES-1:0] same_b,
    input logic                       alloc,
    input logic                       handoff,
    input logic                       pop,
    input logic                       free_head_valid,
    input logic [        PROBE_W-1:0] credit
);

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  // AXI handshakes hold until taken
  property hold_ar;
    @(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
        {m_axi_araddr, m_axi_arid, m_axi_arlen}
    );
  endproperty
  property hold_aw;
    @(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
        {m_axi_awaddr, m_axi_awid, m_axi_awlen}
    );
  endproperty
  property hold_w;
    @(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
        {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
    );
  endproperty

  a_hold_ar :
  assert property (hold_ar);
  a_hold_aw :
  assert property (hold_aw);
  a_hold_w :
  assert property (hold_w);

  // nothing offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !m_axi_arvalid && !m_axi_awvalid &&
                                  !m_axi_wvalid && !m_axi_rready && !m_axi_bready &&
                                  !idx_dig_ready && !idx_res_valid);

  // read IDs: one burst per ID at a time, 8 beats each, owned by the probe
  // that issued it
  logic [       15:0] read_open;
  logic [        2:0] read_beats   [16];
  logic [PROBE_W-1:0] read_owner   [16];
  logic [PROBE_W-1:0] ar_owner;
  logic [ PROBES-1:0] owner_busy;
  logic               owner_twice;
  logic [        1:0] beat_pending;
  logic [PROBE_W-1:0] beat_owner   [ 2];
  logic [       15:0] ids_taken;
  logic               id_returns;
  logic [        1:0] last_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open    <= '0;
      beat_pending <= '0;
      last_pending <= '0;
      for (int i = 0; i < 16; i++) read_beats[i] <= '0;
    end else begin
      beat_pending <= {beat_pending[0], m_axi_rvalid && m_axi_rready};
      last_pending <= {last_pending[0], m_axi_rvalid && m_axi_rready && m_axi_rlast};
      if (m_axi_rvalid && m_axi_rready) begin
        read_beats[m_axi_rid] <= m_axi_rlast ? 3'd0 : read_beats[m_axi_rid] + 3'd1;
        if (m_axi_rlast) read_open[m_axi_rid] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) read_open[m_axi_arid] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PROBES; p++) if (read_issue[p]) ar_owner <= PROBE_W'(p);
    if (m_axi_arvalid && m_axi_arready) read_owner[m_axi_arid] <= ar_owner;
    beat_owner[0] <= read_owner[m_axi_rid];
    beat_owner[1] <= beat_owner[0];
  end

  always_comb begin
    owner_busy  = '0;
    owner_twice = 1'b0;
    for (int i = 0; i < 16; i++) begin
      if (read_open[i]) begin
        if (owner_busy[read_owner[i]]) owner_twice = 1'b1;
        owner_busy[read_owner[i]] = 1'b1;
      end
    end
    if (m_axi_arvalid) begin
      if (owner_busy[ar_owner]) owner_twice = 1'b1;
      owner_busy[ar_owner] = 1'b1;
    end
    ids_taken  = read_open | (m_axi_arvalid ? 16'd1 << m_axi_arid : 16'd0);
    id_returns = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  end

  a_read_owner_once :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_twice);
  a_read_owner_live :
  assert property (@(posedge clk) disable iff (!rst_n) (owner_busy & probe_free) == '0);
  a_read_beat_route :
  assert property (@(posedge clk) disable iff (!rst_n)
                                      beat |-> beat_pending[1] && beat_probe == beat_owner[1]);
  a_read_issue_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_issue));
  // taken for granted by the read ID proof
  a_read_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (owner_busy & probe_read_request) == '0);

  // The read channel never waits for a probe that is ready to read: with an
  // ID free, or one returned by this cycle's RLAST, the next AR goes out in
  // the next cycle.
  a_read_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   |probe_read_request && (!m_axi_arvalid || m_axi_arready) &&
                                   (ids_taken != 16'hFFFF || id_returns) |-> read_issue != '0);

  // probes in READ
  // A probe stays in READ for the two beat stages after its RLAST, while its
  // ID may already carry the next read. The count is therefore the IDs in use
  // plus the last beats still in those stages, at most 16 + 2.
  localparam int READ_BOUND = 18;

  logic [PROBES-1:0] probe_reading;
  int                reading_count;

  for (genvar p = 0; p < PROBES; p++) begin : g_reading
    assign probe_reading[p] = sd_index.g_probe[p].u_probe.state_q ==
                              sd_index.g_probe[p].u_probe.PROBE_READ;
  end

  assign reading_count = $countones(probe_reading);

  a_read_state_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reading_count == $countones(ids_taken) + $countones(last_pending));
  a_read_state_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reading_count <= READ_BOUND);

  // Highest count of the run, kept across resets for the bench to report.
  int reading_peak = 0;
  always @(posedge clk) if (rst_n && reading_count > reading_peak) reading_peak <= reading_count;

  // The owner table steers R beats, but every AR writes its entry before the
  // first beat can come, so no legal traffic shows an entry left unreset. We
  // check the reset value directly in the first cycle after reset.
  bit   in_reset_q = 1'b0;
  logic owners_reset;

  always @(posedge clk) in_reset_q <= !rst_n;

  always_comb begin
    owners_reset = 1'b1;
    for (int i = 0; i < 16; i++) if (read_id_owner[i] != '0) owners_reset = 1'b0;
  end

  a_read_owner_reset :
  assert property (@(posedge clk) rst_n && in_reset_q |-> owners_reset);

  a_read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   m_axi_arvalid && m_axi_arready |-> !read_open[m_axi_arid]);
  a_read_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 m_axi_arvalid |-> m_axi_arlen == 8'd7 && m_axi_araddr[6:0] == 7'd0);
  a_read_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
                                      m_axi_rvalid && m_axi_rready |-> read_open[m_axi_rid]);
  a_read_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                                m_axi_rvalid && m_axi_rready |->
                                m_axi_rlast == (read_beats[m_axi_rid] == 3'd7));

  // writes: IDs of write-back entries, W only behind its AW, one write per ID
  logic [    4:0] aw_ahead;
  logic           aw_waiting;
  logic           aw_new;
  logic           w_in_burst;
  logic [    3:0] w_beats;
  logic [WBS-1:0] write_open;
  logic [    7:0] aw_lengths [$];

  // An AW counts from the first cycle it is presented, because W may start
  // in that cycle without waiting for AWREADY.
  assign aw_new = m_axi_awvalid && !aw_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead   <= '0;
      aw_waiting <= 1'b0;
      w_in_burst <= 1'b0;
      w_beats    <= '0;
      write_open <= '0;
      aw_lengths.delete();
    end else begin
      aw_ahead <= aw_ahead + 5'(aw_new) - 5'(m_axi_wvalid && m_axi_wready && !w_in_burst);
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) aw_lengths.push_back(m_axi_awlen);
      if (m_axi_awvalid && m_axi_awready) write_open[m_axi_awid] <= 1'b1;
      if (m_axi_wvalid && m_axi_wready) begin
        w_in_burst <= !m_axi_wlast;
        w_beats    <= m_axi_wlast ? 4'd0 : w_beats + 4'd1;
        if (m_axi_wlast && aw_lengths.size() != 0) void'(aw_lengths.pop_front());
      end
      if (m_axi_bvalid && m_axi_bready) write_open[m_axi_bid] <= 1'b0;
    end
  end

  logic [7:0] w_length;
  assign w_length = aw_lengths.size() != 0 ? aw_lengths[0] : aw_new ? m_axi_awlen : 8'hFF;

  a_write_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> int'(m_axi_awid) < WBS);
  a_write_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                                    m_axi_awvalid && m_axi_awready |-> !write_open[m_axi_awid]);
  a_write_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  m_axi_awvalid |-> (m_axi_awlen == 8'd7 && m_axi_awaddr[6:0] == 7'd0) ||
                                                    (m_axi_awlen == 8'd0 && m_axi_awaddr[6:0] == 7'd112));
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 m_axi_wvalid && !w_in_burst |-> aw_ahead != 5'd0 || aw_new);
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                             m_axi_wvalid |-> m_axi_wlast == ({4'd0, w_beats} == w_length));
  a_b_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
                              m_axi_bvalid && m_axi_bready |-> int'(m_axi_bid) < WBS &&
                                                               write_open[m_axi_bid]);

  // every accepted digest gets exactly one result
  logic [63:0] tag_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open <= '0;
    end else begin
      if (idx_res_valid) tag_open[idx_res_tag] <= 1'b0;
      if (sha_dig_valid && idx_dig_ready) tag_open[sha_dig_tag] <= 1'b1;
    end
  end

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 sha_dig_valid && idx_dig_ready |-> !tag_open[sha_dig_tag]);
  a_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) idx_res_valid |-> tag_open[idx_res_tag]);
  a_result_code :
  assert property (@(posedge clk) disable iff (!rst_n) idx_res_valid |-> idx_res_result <= 3'd4);
  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n) idx_idle |-> tag_open == '0);
  a_dig_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                               sha_dig_valid && !idx_dig_ready |=> sha_dig_valid);

  // table invariants
  logic [      31:0] key_mask;
  logic              digest_twice;
  logic              head_twice;
  logic              follower_bad;
  logic              waiting_reads;
  logic [PROBES-1:0] followed;

  function automatic logic [31:0] key_of(input int e);
    logic [255:0] d;
    d = entry_digest[e*256+:256];
    return {d[7:0], d[15:8], d[23:16], d[31:24]};
  endfunction

  always_comb begin
    int bits;
    bits = reg_bucket_bits > 6'd32 ? 32 : int'(reg_bucket_bits);
    key_mask = bits == 0 ? 32'd0 : ~(32'hFFFF_FFFF >> bits);
    followed = '0;
    follower_bad = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_live[e] && entry_follower[e]) begin
        int f;
        f = int'(entry_follower_probe[e*PROBE_W+:PROBE_W]);
        if (followed[f] || !entry_live[f] || ((key_of(e) ^ key_of(f)) & key_mask) != 0)
          follower_bad = 1'b1;
        followed[f] = 1'b1;
      end
    end
    digest_twice = 1'b0;
    head_twice   = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        if (entry_live[e] && entry_live[f]) begin
          if (entry_digest[e*256+:256] == entry_digest[f*256+:256]) digest_twice = 1'b1;
          if (((key_of(
                  e
              ) ^ key_of(
                  f
              )) & key_mask) == 0 && !(e < PROBES && followed[e]) && !(f < PROBES && followed[f]))
            head_twice = 1'b1;
        end
      end
    end
    waiting_reads = |(probe_read_request & followed);
  end

  a_digest_once :
  assert property (@(posedge clk) disable iff (!rst_n) !digest_twice);
  a_bucket_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) !head_twice);
  a_follower_chain :
  assert property (@(posedge clk) disable iff (!rst_n) !follower_bad);
  a_follower_waits :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting_reads);
  a_merge_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(merge_into));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> probe_free != '0);
  a_handoff_free :
  assert property (@(posedge clk) disable iff (!rst_n) handoff |-> wb_free != '0);
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit) == $countones(
      probe_free
  ) - int'(valid_a) - int'(valid_b));

  // locator: one step per hand-off, a register write wins
  logic [63:0] locator_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) locator_expect <= '0;
    else if (reg_locator_we) locator_expect <= reg_locator_wdata;
    else locator_expect <= idx_locator_next + 64'(handoff);
  end

  a_locator_next :
  assert property (@(posedge clk) disable iff (!rst_n) idx_locator_next == locator_expect);

  // free list
  a_free_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) reg_free_push |-> !idx_free_full);
  a_free_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> free_head_valid);
  a_free_level :
  assert property (@(posedge clk) disable iff (!rst_n) idx_free_level <= 6'd32);

  // collisions the compare must handle
  c_equal_retiring :
  cover property (@(posedge clk) disable iff (!rst_n)
                                    valid_b && |(entry_live & entry_retire & equal_b));
  c_same_retiring :
  cover property (@(posedge clk) disable iff (!rst_n)
                                   valid_b && |(entry_live & entry_retire & same_b & ~equal_b));
  c_merge_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && |merge_into[PROBES-1:0]);

endmodule

bind sd_index sd_index_checker #(
    .PROBES (PROBES),
    .PROBE_W(PROBE_W),
    .WBS    (WBS)
) u_sd_index_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sha_dig_valid       (sha_dig_valid),
    .sha_dig_tag         (sha_dig_tag),
    .idx_dig_ready       (idx_dig_ready),
    .idx_res_valid       (idx_res_valid),
    .idx_res_tag         (idx_res_tag),
    .idx_res_result      (idx_res_result),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arid          (m_axi_arid),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rlast         (m_axi_rlast),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .reg_bucket_bits     (reg_bucket_bits),
    .reg_locator_we      (reg_locator_we),
    .reg_locator_wdata   (reg_locator_wdata),
    .idx_locator_next    (idx_locator_next),
    .reg_free_push       (reg_free_push),
    .idx_free_full       (idx_free_full),
    .idx_free_level      (idx_free_level),
    .idx_idle            (idx_idle),
    .entry_live          (entry_live),
    .entry_retire        (entry_retire),
    .entry_follower      (entry_follower),
    .entry_follower_probe(entry_follower_probe),
    .entry_digest        ({wb_digest, probe_digest}),
    .probe_free          (probe_free),
    .probe_read_request  (probe_read_request),
    .read_issue          (read_issue),
    .read_id_owner       (u_rd.id_owner_q),
    .beat                (beat),
    .beat_probe          (beat_probe),
    .wb_free             (wb_free),
    .valid_a             (u_match.valid_a_q),
    .valid_b             (valid_b),
    .merge_into          (merge_into),
    .equal_b             (equal_b),
    .same_b              (same_b),
    .alloc               (alloc),
    .handoff             (handoff),
    .pop                 (pop),
    .free_head_valid     (free_head_valid),
    .credit              (credit_q)
);
