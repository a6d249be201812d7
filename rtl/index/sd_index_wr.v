// Bucket write port: AW issue among write-back entries, W beats, B responses
//
// Write-back entries with a write to make are served round-robin into one AW
// register. Loading the AW register also queues its entry for the W channel,
// which builds the beats from that entry's digest, locator and step. W thus
// starts while its AW is presented, never before it and never waiting for
// AWREADY. Write responses are registered and passed to the entry named by BID.
module sd_index_wr #(
    parameter integer WBS = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    // write-back side
    input  wire [    WBS-1:0] wr_request,
    input  wire [  WBS*2-1:0] wr_step,
    input  wire [  WBS*2-1:0] wr_slot,
    input  wire [ WBS*41-1:0] wr_bucket,
    input  wire [ WBS*41-1:0] wr_new_bucket,
    input  wire [ WBS*64-1:0] wr_locator,
    input  wire [WBS*256-1:0] wr_digest,
    output wire [    WBS-1:0] wr_issue,
    output wire               wr_response,
    output wire [        3:0] wr_response_wb,
    output wire               wr_response_error,
    output wire               wr_busy,
    // AXI write channels
    output wire [       47:0] m_axi_awaddr,
    output wire [        3:0] m_axi_awid,
    output wire [        7:0] m_axi_awlen,
    output wire [        2:0] m_axi_awsize,
    output wire [        1:0] m_axi_awburst,
    output wire               m_axi_awvalid,
    input  wire               m_axi_awready,
    output wire [      127:0] m_axi_wdata,
    output wire [       15:0] m_axi_wstrb,
    output wire               m_axi_wlast,
    output wire               m_axi_wvalid,
    input  wire               m_axi_wready,
    input  wire [        3:0] m_axi_bid,
    input  wire [        1:0] m_axi_bresp,
    input  wire               m_axi_bvalid,
    output wire               m_axi_bready
);

  `include "sd_params.vh"
  `include "sd_bucket.vh"

  localparam integer ID_W = SD_AXI_ID_W;
  localparam integer QUEUE_W = $clog2(WBS);
  localparam integer BUCKET_W = 41;

  localparam [1:0] STEP_INSERT = 2'd0;
  localparam [1:0] STEP_BUCKET = 2'd1;
  localparam [1:0] STEP_LINK = 2'd2;

  localparam [6:0] LINK_OFFSET = 7'd112;
  localparam [2:0] BEAT_LOCATORS = 3'd6;
  localparam [2:0] BEAT_CONTROL = 3'd7;
  localparam [15:0] STROBE_ALL = 16'hFFFF;
  localparam [15:0] STROBE_LOW = 16'h00FF;
  localparam [15:0] STROBE_HIGH = 16'hFF00;
  localparam [1:0] COUNT_FULL = 2'd3;

  integer                w;

  // write request register
  reg                    aw_valid_q;
  reg     [        47:0] aw_addr_q;
  reg     [    ID_W-1:0] aw_wb_q;
  reg                    aw_single_q;
  wire                   aw_load;
  wire    [     WBS-1:0] grant;
  reg     [    ID_W-1:0] grant_wb;
  reg     [         1:0] grant_step;
  reg     [BUCKET_W-1:0] grant_bucket;
  reg     [BUCKET_W-1:0] grant_new_bucket;

  assign aw_load = (!aw_valid_q || m_axi_awready) && |wr_request;

  sd_index_rr #(
      .WIDTH(WBS)
  ) u_aw_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .rr_request(wr_request),
      .rr_take   (aw_load),
      .rr_grant  (grant)
  );

  always @(*) begin
    grant_wb         = {ID_W{1'b0}};
    grant_step       = 2'd0;
    grant_bucket     = {BUCKET_W{1'b0}};
    grant_new_bucket = {BUCKET_W{1'b0}};
    for (w = 0; w < WBS; w = w + 1) begin
      if (grant[w]) begin
        grant_wb         = grant_wb | w[ID_W-1:0];
        grant_step       = grant_step | wr_step[w*2+:2];
        grant_bucket     = grant_bucket | wr_bucket[w*BUCKET_W+:BUCKET_W];
        grant_new_bucket = grant_new_bucket | wr_new_bucket[w*BUCKET_W+:BUCKET_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_wb_q     <= grant_wb;
      aw_single_q <= grant_step == STEP_LINK;
      case (grant_step)
        STEP_BUCKET: aw_addr_q <= {grant_new_bucket, 7'd0};
        STEP_LINK:   aw_addr_q <= {grant_bucket, LINK_OFFSET};
        default:     aw_addr_q <= {grant_bucket, 7'd0};
      endcase
    end
  end

  assign wr_issue      = aw_load ? grant : {WBS{1'b0}};
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awid    = aw_wb_q;
  assign m_axi_awlen   = aw_single_q ? 8'd0 : SD_BKT_BURST_LEN;
  assign m_axi_awsize  = SD_BKT_BURST_SIZE;
  assign m_axi_awburst = SD_AXI_BURST_INCR;
  assign m_axi_awvalid = aw_valid_q;

  // W order queue, one slot per write-back entry
  reg  [   ID_W-1:0] queue_q       [0:WBS-1];
  reg  [QUEUE_W-1:0] queue_write_q;
  reg  [QUEUE_W-1:0] queue_read_q;
  reg  [  QUEUE_W:0] queue_count_q;
  wire               queue_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= {QUEUE_W{1'b0}};
      queue_read_q  <= {QUEUE_W{1'b0}};
      queue_count_q <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      if (aw_load) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {{QUEUE_W{1'b0}}, aw_load} - {{QUEUE_W{1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      queue_q[queue_write_q] <= grant_wb;
    end
  end

  // W beat builder
  reg             burst_q;
  reg  [ID_W-1:0] burst_wb_q;
  reg  [     2:0] beat_q;
  reg             w_valid_q;
  reg  [   127:0] w_data_q;
  reg  [    15:0] w_strobe_q;
  reg             w_last_q;
  wire            w_free;
  wire            emit;

  reg  [     1:0] cur_step;
  reg  [     1:0] cur_slot;
  reg  [    40:0] cur_new_bucket;
  reg  [    63:0] cur_locator;
  reg  [   255:0] cur_digest;
  reg  [   127:0] beat_data;
  reg  [    15:0] beat_strobe;
  wire            beat_last;
  wire [   127:0] digest_half;
  wire [    63:0] control_insert;
  wire [    63:0] control_bucket;
  wire [    63:0] control_link;

  assign w_free    = !w_valid_q || m_axi_wready;
  assign queue_pop = !burst_q && queue_count_q != {(QUEUE_W + 1) {1'b0}};
  assign emit      = burst_q && w_free;

  always @(*) begin
    cur_step       = 2'd0;
    cur_slot       = 2'd0;
    cur_new_bucket = {BUCKET_W{1'b0}};
    cur_locator    = 64'd0;
    cur_digest     = 256'd0;
    for (w = 0; w < WBS; w = w + 1) begin
      if (burst_wb_q == w[ID_W-1:0]) begin
        cur_step       = wr_step[w*2+:2];
        cur_slot       = wr_slot[w*2+:2];
        cur_new_bucket = wr_new_bucket[w*BUCKET_W+:BUCKET_W];
        cur_locator    = wr_locator[w*64+:64];
        cur_digest     = wr_digest[w*256+:256];
      end
    end
  end

  assign digest_half    = beat_q[0] ? cur_digest[255:128] : cur_digest[127:0];
  assign control_insert = {62'd0, cur_slot + 2'd1};
  assign control_bucket = {62'd0, 2'd1};
  assign control_link   = {16'd0, cur_new_bucket, 5'd0, COUNT_FULL};
  assign beat_last      = cur_step == STEP_LINK || beat_q == BEAT_CONTROL;

  always @(*) begin
    beat_data   = 128'd0;
    beat_strobe = 16'd0;
    case (cur_step)
      STEP_INSERT: begin
        if (beat_q == BEAT_CONTROL) begin
          beat_data   = {control_insert, cur_locator};
          beat_strobe = cur_slot == 2'd2 ? STROBE_ALL : STROBE_HIGH;
        end else if (beat_q == BEAT_LOCATORS) begin
          beat_data = {cur_locator, cur_locator};
          if (cur_slot == 2'd0) begin
            beat_strobe = STROBE_LOW;
          end else if (cur_slot == 2'd1) begin
            beat_strobe = STROBE_HIGH;
          end
        end else begin
          beat_data = digest_half;
          if (beat_q[2:1] == cur_slot) begin
            beat_strobe = STROBE_ALL;
          end
        end
      end
      STEP_BUCKET: begin
        beat_strobe = STROBE_ALL;
        if (beat_q == BEAT_CONTROL) begin
          beat_data = {control_bucket, 64'd0};
        end else if (beat_q == BEAT_LOCATORS) begin
          beat_data = {64'd0, cur_locator};
        end else if (beat_q[2:1] == 2'd0) begin
          beat_data = digest_half;
        end
      end
      default: begin
        beat_data   = {control_link, 64'd0};
        beat_strobe = STROBE_HIGH;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q   <= 1'b0;
      beat_q    <= 3'd0;
      w_valid_q <= 1'b0;
    end else begin
      if (queue_pop) begin
        burst_q <= 1'b1;
        beat_q  <= 3'd0;
      end else if (emit) begin
        burst_q <= !beat_last;
        beat_q  <= beat_q + 3'd1;
      end
      if (emit) begin
        w_valid_q <= 1'b1;
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      burst_wb_q <= queue_q[queue_read_q];
    end
    if (emit) begin
      w_data_q   <= beat_data;
      w_strobe_q <= beat_strobe;
      w_last_q   <= beat_last;
    end
  end

  assign m_axi_wdata  = w_data_q;
  assign m_axi_wstrb  = w_strobe_q;
  assign m_axi_wlast  = w_last_q;
  assign m_axi_wvalid = w_valid_q;

  // write responses
  reg            b_ready_q;
  reg            b_valid_q;
  reg [ID_W-1:0] b_wb_q;
  reg            b_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      b_valid_q <= m_axi_bvalid && b_ready_q;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid && b_ready_q) begin
      b_wb_q    <= m_axi_bid;
      b_error_q <= m_axi_bresp != SD_AXI_RESP_OKAY;
    end
  end

  assign m_axi_bready = b_ready_q;
  assign wr_response = b_valid_q;
  assign wr_response_wb = b_wb_q;
  assign wr_response_error = b_error_q;
  assign wr_busy = aw_valid_q || queue_count_q != {(QUEUE_W + 1) {1'b0}} || burst_q || w_valid_q ||
                   b_valid_q;

endmodule
