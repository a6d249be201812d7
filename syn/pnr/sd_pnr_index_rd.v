// Layout harness: bucket read port with the probe buckets and digests loaded from a shift register
module sd_pnr_index_rd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] load_in,
    input  wire [ 23:0] rd_request,
    input  wire [ 23:0] rd_chain,
    output wire [ 23:0] rd_issue,
    output wire         rd_beat,
    output wire [  4:0] rd_beat_probe,
    output wire [  2:0] rd_beat_index,
    output wire         rd_beat_equal,
    output wire         rd_beat_error,
    output wire         rd_beat_next_zero,
    output wire [  7:0] rd_beat_fold,
    output wire         rd_busy,
    output wire         rd_evt_read,
    output wire         rd_evt_chain_read,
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
    output wire         m_axi_rready
);

  `include "sd_params.vh"

  localparam integer PROBES = SD_PROBE_ENTRIES;
  localparam integer BUCKET_W = SD_AXI_ADDR_W - 7;

  wire [PROBES*BUCKET_W-1:0] bucket;
  wire [     PROBES*256-1:0] digest;
  wire [              127:0] beat_data;

  sd_pnr_load #(
      .WIDTH(PROBES * (256 + BUCKET_W)),
      .LANES(8)
  ) u_load (
      .clk    (clk),
      .load_in(load_in),
      .load_q ({digest, bucket})
  );

  sd_index_rd #(
      .PROBES (PROBES),
      .PROBE_W(SD_PROBE_W)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_request       (rd_request),
      .rd_bucket        (bucket),
      .rd_chain         (rd_chain),
      .rd_digest        (digest),
      .rd_issue         (rd_issue),
      .rd_beat          (rd_beat),
      .rd_beat_probe    (rd_beat_probe),
      .rd_beat_index    (rd_beat_index),
      .rd_beat_equal    (rd_beat_equal),
      .rd_beat_error    (rd_beat_error),
      .rd_beat_next_zero(rd_beat_next_zero),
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

  sd_pnr_fold #(
      .WIDTH (128),
      .FOLD_W(8)
  ) u_fold (
      .clk     (clk),
      .fold_in (beat_data),
      .fold_out(rd_beat_fold)
  );

endmodule
