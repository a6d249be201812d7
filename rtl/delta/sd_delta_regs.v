// APB4 registers of the delta engine: configuration, status, interrupt and the
// record counters. The address decode and the checks that depend only on the
// transfer are registered in the setup phase. The access phase muxes flops onto
// prdata and adds the idle check of configuration writes, and a write lands on
// the edge that ends the access.
// pprot is ignored because every access has the same rights, so its unused
// port is waived for slang here and for Verilator at the port.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module sd_delta_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [31:0] prdata,
    output wire        pready,
    output reg         pslverr,
    output wire        irq,

    output reg         cfg_enable,
    output reg  [ 7:0] cfg_anchor_mask,
    output reg  [16:0] cfg_delta_limit,
    input  wire        blk_idle,
    input  wire        tbl_clearing,

    input wire        res_done,
    input wire [15:0] res_status,
    input wire [31:0] res_base_len,
    input wire [31:0] res_target_len,
    input wire [16:0] res_delta_len,
    input wire [16:0] res_copies,
    input wire [16:0] res_inserts,
    input wire [16:0] res_copy_bytes
);

  `include "sd_delta_params.vh"
  `include "sd_delta_record.vh"
  `include "sd_delta_regs.vh"

  // register select codes
  localparam integer SEL_W = 4;
  localparam [SEL_W-1:0] SEL_NONE = 4'd0;
  localparam [SEL_W-1:0] SEL_ID = 4'd1;
  localparam [SEL_W-1:0] SEL_CTRL = 4'd2;
  localparam [SEL_W-1:0] SEL_STATUS = 4'd3;
  localparam [SEL_W-1:0] SEL_IRQ_STATUS = 4'd4;
  localparam [SEL_W-1:0] SEL_IRQ_ENABLE = 4'd5;
  localparam [SEL_W-1:0] SEL_ANCHOR_MASK = 4'd6;
  localparam [SEL_W-1:0] SEL_DELTA_LIMIT = 4'd7;
  localparam [SEL_W-1:0] SEL_COUNTER_LO = 4'd8;
  localparam [SEL_W-1:0] SEL_COUNTER_HI = 4'd9;

  localparam integer COUNTER_W = 4;
  localparam integer COUNTER_SPAN_INT = 8 * SD_DELTA_NUM_COUNTERS;
  localparam [11:0] COUNTER_SPAN = COUNTER_SPAN_INT[11:0];
  localparam integer IRQ_W = SD_DELTA_IRQ_W;
  localparam integer MASK_W = SD_DELTA_MASK_W;
  localparam integer LIMIT_W = SD_DELTA_LIMIT_W;

  reg ready_q;
  reg [SEL_W-1:0] sel_q;
  reg [COUNTER_W-1:0] counter_q;
  reg write_q;
  reg read_ok_q;
  reg write_ok_q;
  reg config_q;

  reg idle_q;
  reg clearing_q;
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg irq_q;
  reg [31:0] capture_q;

  // setup phase decode
  wire setup = psel && !penable;
  wire [11:0] counter_offset = paddr - SD_DELTA_REG_CNT_BASE;
  wire counter_hit = paddr >= SD_DELTA_REG_CNT_BASE && counter_offset < COUNTER_SPAN &&
      paddr[1:0] == 2'd0;

  reg [SEL_W-1:0] sel_d;

  always @* begin
    case (paddr)
      SD_DELTA_REG_ID:          sel_d = SEL_ID;
      SD_DELTA_REG_CTRL:        sel_d = SEL_CTRL;
      SD_DELTA_REG_STATUS:      sel_d = SEL_STATUS;
      SD_DELTA_REG_IRQ_STATUS:  sel_d = SEL_IRQ_STATUS;
      SD_DELTA_REG_IRQ_ENABLE:  sel_d = SEL_IRQ_ENABLE;
      SD_DELTA_REG_ANCHOR_MASK: sel_d = SEL_ANCHOR_MASK;
      SD_DELTA_REG_DELTA_LIMIT: sel_d = SEL_DELTA_LIMIT;
      default: begin
        if (counter_hit) begin
          sel_d = paddr[2] ? SEL_COUNTER_HI : SEL_COUNTER_LO;
        end else begin
          sel_d = SEL_NONE;
        end
      end
    endcase
  end

  // transfer checks
  reg read_ok_d;
  reg write_ok_d;
  reg config_d;

  always @* begin
    read_ok_d  = 1'b1;
    write_ok_d = 1'b1;
    config_d   = 1'b0;
    case (sel_d)
      SEL_NONE: begin
        read_ok_d  = 1'b0;
        write_ok_d = 1'b0;
      end
      SEL_ID, SEL_STATUS, SEL_COUNTER_LO, SEL_COUNTER_HI: begin
        write_ok_d = 1'b0;
      end
      SEL_ANCHOR_MASK: begin
        write_ok_d = pwdata[31:MASK_W] == 0;
        config_d   = 1'b1;
      end
      SEL_DELTA_LIMIT: begin
        write_ok_d = pwdata[31:LIMIT_W] == 0;
        config_d   = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      sel_q      <= SEL_NONE;
      counter_q  <= {COUNTER_W{1'b0}};
      write_q    <= 1'b0;
      read_ok_q  <= 1'b0;
      write_ok_q <= 1'b0;
      config_q   <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (setup) begin
        sel_q      <= sel_d;
        counter_q  <= counter_offset[6:3];
        write_q    <= pwrite;
        read_ok_q  <= read_ok_d;
        write_ok_q <= write_ok_d && pstrb == 4'hF;
        config_q   <= config_d;
      end
    end
  end

  // access phase
  wire access = psel && penable && ready_q;
  wire config_open = !cfg_enable && idle_q;
  wire write_allowed = write_ok_q && (config_open || !config_q);
  wire commit = access && write_q && write_allowed;
  wire capture = access && !write_q && read_ok_q && sel_q == SEL_COUNTER_LO;

  assign pready = ready_q;

  // configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_enable      <= 1'b0;
      cfg_anchor_mask <= SD_DELTA_ANCHOR_MASK_RESET;
      cfg_delta_limit <= SD_DELTA_LIMIT_RESET;
      irq_enable_q    <= {IRQ_W{1'b0}};
    end else if (commit) begin
      case (sel_q)
        SEL_CTRL:        cfg_enable <= pwdata[SD_DELTA_CTRL_ENABLE];
        SEL_IRQ_ENABLE:  irq_enable_q <= pwdata[IRQ_W-1:0];
        SEL_ANCHOR_MASK: cfg_anchor_mask <= pwdata[MASK_W-1:0];
        SEL_DELTA_LIMIT: cfg_delta_limit <= pwdata[LIMIT_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // counters
  wire too_long = res_status[SD_DELTA_ST_BASE_TOO_LONG] || res_status[SD_DELTA_ST_TARGET_TOO_LONG];
  wire over_limit = res_status[SD_DELTA_ST_OVER_LIMIT];
  wire [SD_DELTA_NUM_COUNTERS*32-1:0] counter_inc;
  wire [31:0] counter_low[0:SD_DELTA_NUM_COUNTERS-1];
  wire [31:0] counter_high[0:SD_DELTA_NUM_COUNTERS-1];

  assign counter_inc[SD_DELTA_CNT_JOBS*32+:32] = 32'd1;
  assign counter_inc[SD_DELTA_CNT_BASE_BYTES*32+:32] = res_base_len;
  assign counter_inc[SD_DELTA_CNT_TARGET_BYTES*32+:32] = res_target_len;
  assign counter_inc[SD_DELTA_CNT_DELTA_BYTES*32+:32] = {15'd0, res_delta_len};
  assign counter_inc[SD_DELTA_CNT_COPIES*32+:32] = {15'd0, res_copies};
  assign counter_inc[SD_DELTA_CNT_INSERTS*32+:32] = {15'd0, res_inserts};
  assign counter_inc[SD_DELTA_CNT_COPY_BYTES*32+:32] = {15'd0, res_copy_bytes};
  assign counter_inc[SD_DELTA_CNT_OVER_LIMIT*32+:32] = {31'd0, over_limit};
  assign counter_inc[SD_DELTA_CNT_TOO_LONG*32+:32] = {31'd0, too_long};

  genvar n;
  generate
    for (n = 0; n < SD_DELTA_NUM_COUNTERS; n = n + 1) begin : g_counter
      sd_delta_regs_counter u_counter (
          .clk     (clk),
          .rst_n   (rst_n),
          .cnt_add (res_done),
          .cnt_inc (counter_inc[n*32+:32]),
          .cnt_low (counter_low[n]),
          .cnt_high(counter_high[n])
      );
    end
  endgenerate

  // read mux
  reg [31:0] read_value;

  always @* begin
    read_value = 32'd0;
    case (sel_q)
      SEL_ID: read_value = SD_DELTA_ID_VALUE;
      SEL_CTRL: read_value[SD_DELTA_CTRL_ENABLE] = cfg_enable;
      SEL_STATUS: begin
        read_value[SD_DELTA_STATUS_IDLE] = idle_q;
        read_value[SD_DELTA_STATUS_CLEARING] = clearing_q;
      end
      SEL_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status_q;
      SEL_IRQ_ENABLE: read_value[IRQ_W-1:0] = irq_enable_q;
      SEL_ANCHOR_MASK: read_value[MASK_W-1:0] = cfg_anchor_mask;
      SEL_DELTA_LIMIT: read_value[LIMIT_W-1:0] = cfg_delta_limit;
      SEL_COUNTER_LO: read_value = counter_low[counter_q];
      SEL_COUNTER_HI: read_value = capture_q;
      default: read_value = 32'd0;
    endcase
  end

  always @* begin
    prdata  = 32'd0;
    pslverr = 1'b0;
    if (access) begin
      if (write_q) begin
        pslverr = !write_allowed;
      end else if (read_ok_q) begin
        prdata = read_value;
      end else begin
        pslverr = 1'b1;
      end
    end
  end

  // live status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q     <= 1'b0;
      clearing_q <= 1'b1;
      capture_q  <= 32'd0;
    end else begin
      idle_q     <= blk_idle && !tbl_clearing;
      clearing_q <= tbl_clearing;
      if (capture) begin
        capture_q <= counter_high[counter_q];
      end
    end
  end

  // interrupt
  reg [IRQ_W-1:0] irq_set;

  always @* begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[SD_DELTA_IRQ_RECORD] = res_done;
    irq_set[SD_DELTA_IRQ_OVER_LIMIT] = res_done && over_limit;
    irq_set[SD_DELTA_IRQ_TOO_LONG] = res_done && too_long;
    irq_set[SD_DELTA_IRQ_BASE_REPLACED] = res_done && res_status[SD_DELTA_ST_BASE_REPLACED];
  end

  wire [IRQ_W-1:0] irq_clear = commit && sel_q == SEL_IRQ_STATUS ? pwdata[IRQ_W-1:0] :
      {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= (irq_status_q & irq_enable_q) != {IRQ_W{1'b0}};
    end
  end

  assign irq = irq_q;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
