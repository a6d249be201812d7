// Read ID pool of the index read port, one probe more than IDs, every ID followed
module sd_fv_index_ids (
    input wire          clk,
    input wire          rst_n,
    input wire [  16:0] rd_request,
    input wire [ 696:0] rd_bucket,
    input wire [  16:0] rd_chain,
    input wire [4351:0] rd_digest,
    input wire          m_axi_arready,
    input wire [ 127:0] m_axi_rdata,
    input wire [   3:0] m_axi_rid,
    input wire [   1:0] m_axi_rresp,
    input wire          m_axi_rlast,
    input wire          m_axi_rvalid
);

  localparam integer PROBES = 17;
  localparam integer PROBE_W = 5;
  localparam integer IDS = 16;

  wire [ PROBES-1:0] rd_issue;
  wire               rd_beat;
  wire [PROBE_W-1:0] rd_beat_probe;
  wire [        2:0] rd_beat_index;
  wire               rd_beat_equal;
  wire               rd_beat_error;
  wire               rd_beat_next_zero;
  wire [      127:0] rd_beat_data;
  wire               rd_busy;
  wire               rd_evt_read;
  wire               rd_evt_chain_read;
  wire [       47:0] m_axi_araddr;
  wire [        3:0] m_axi_arid;
  wire [        7:0] m_axi_arlen;
  wire [        2:0] m_axi_arsize;
  wire [        1:0] m_axi_arburst;
  wire               m_axi_arvalid;
  wire               m_axi_rready;

  sd_index_rd #(
      .PROBES (PROBES),
      .PROBE_W(PROBE_W)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_request       (rd_request),
      .rd_bucket        (rd_bucket),
      .rd_chain         (rd_chain),
      .rd_digest        (rd_digest),
      .rd_issue         (rd_issue),
      .rd_beat          (rd_beat),
      .rd_beat_probe    (rd_beat_probe),
      .rd_beat_index    (rd_beat_index),
      .rd_beat_equal    (rd_beat_equal),
      .rd_beat_error    (rd_beat_error),
      .rd_beat_next_zero(rd_beat_next_zero),
      .rd_beat_data     (rd_beat_data),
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

  // reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end
  wire                      live = started_q && rst_n;

  // reads seen at the port: open IDs, beats taken and the probe that issued each
  wire                      ar_take = m_axi_arvalid && m_axi_arready;
  wire                      r_take = m_axi_rvalid && m_axi_rready;
  wire                      r_last = r_take && m_axi_rlast;
  reg     [        IDS-1:0] open_q;
  reg     [      IDS*3-1:0] beats_q;
  reg     [IDS*PROBE_W-1:0] owner_q;
  reg     [    PROBE_W-1:0] ar_owner_q;
  reg     [     PROBES-1:0] reading_q;
  reg     [            1:0] route_valid_q;
  reg     [    PROBE_W-1:0] route0_q;
  reg     [    PROBE_W-1:0] route1_q;
  integer                   i;
  integer                   k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= {IDS{1'b0}};
      beats_q       <= {(IDS * 3) {1'b0}};
      reading_q     <= {PROBES{1'b0}};
      route_valid_q <= 2'b00;
    end else begin
      route_valid_q <= {route_valid_q[0], r_take};
      if (r_take) begin
        beats_q[m_axi_rid*3+:3] <= m_axi_rlast ? 3'd0 : beats_q[m_axi_rid*3+:3] + 3'd1;
      end
      if (r_last) begin
        open_q[m_axi_rid] <= 1'b0;
        reading_q[owner_q[m_axi_rid*PROBE_W+:PROBE_W]] <= 1'b0;
      end
      if (ar_take) begin
        open_q[m_axi_arid] <= 1'b1;
      end
      for (i = 0; i < PROBES; i = i + 1) begin
        if (rd_issue[i]) begin
          reading_q[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PROBES; i = i + 1) begin
      if (rd_issue[i]) begin
        ar_owner_q <= i[PROBE_W-1:0];
      end
    end
    if (ar_take) begin
      owner_q[m_axi_arid*PROBE_W+:PROBE_W] <= ar_owner_q;
    end
    route0_q <= owner_q[m_axi_rid*PROBE_W+:PROBE_W];
    route1_q <= route0_q;
  end

  // Memory and probe rules. Beats come only for open IDs, eight to a burst,
  // and a probe asks for a read only while it has none open.
  always @* begin
    if (live) begin
      if (m_axi_rvalid) begin
        assume (open_q[m_axi_rid]);
        assume (m_axi_rlast == (beats_q[m_axi_rid*3+:3] == 3'd7));
      end
      assume ((rd_request & reading_q) == {PROBES{1'b0}});
    end
  end

  // IDs in use at the port, counting the one on AR
  wire [IDS-1:0] taken = open_q | ({IDS{m_axi_arvalid}} & ({{(IDS - 1) {1'b0}}, 1'b1} << m_axi_arid));

  always @* begin
    if (live) begin
      // exclusive IDs and routing to the issuer
      assert (!(ar_take && open_q[m_axi_arid]));
      assert (!(rd_beat && !(route_valid_q[1] && rd_beat_probe == route1_q)));
      // no idle read channel while a probe is ready and an ID is free
      assert (!(|rd_request && (!m_axi_arvalid || m_axi_arready) &&
                (taken != {IDS{1'b1}} || r_last) && rd_issue == {PROBES{1'b0}}));
      // strengthening: the pool, owners and beat counts follow the port
      assert (u_rd.id_free_q == ~taken);
      assert (!(u_rd.r0_valid_q && !(route_valid_q[0] && u_rd.r0_probe_q == route0_q)));
      assert (u_rd.r0_valid_q == route_valid_q[0]);
      assert (u_rd.r1_valid_q == route_valid_q[1]);
      assert (!(m_axi_arvalid && open_q[m_axi_arid]));
      assert (!(m_axi_arvalid && !reading_q[ar_owner_q]));
      for (i = 0; i < IDS; i = i + 1) begin
        assert (u_rd.beat_count_q[i] == beats_q[i*3+:3]);
        assert (!(!open_q[i] && beats_q[i*3+:3] != 3'd0));
        assert (!(open_q[i] && u_rd.id_owner_q[i] != owner_q[i*PROBE_W+:PROBE_W]));
        assert (!(open_q[i] && !reading_q[owner_q[i*PROBE_W+:PROBE_W]]));
      end
      assert (!(m_axi_arvalid && u_rd.id_owner_q[m_axi_arid] != ar_owner_q));
      assert (!(m_axi_arvalid && ar_owner_q >= PROBES[PROBE_W-1:0]));
      // one read per probe
      for (i = 0; i < IDS; i = i + 1) begin
        assert (!(open_q[i] && owner_q[i*PROBE_W+:PROBE_W] >= PROBES[PROBE_W-1:0]));
        assert (!(open_q[i] && m_axi_arvalid && owner_q[i*PROBE_W+:PROBE_W] == ar_owner_q));
        for (k = i + 1; k < IDS; k = k + 1) begin
          assert (!(open_q[i] && open_q[k] &&
                    owner_q[i*PROBE_W+:PROBE_W] == owner_q[k*PROBE_W+:PROBE_W]));
        end
      end
    end
  end

endmodule
