// APB4 register file: configuration, Gear table port, free-list push, counters
// and interrupt. The address decode and every check that depends only on the
// transfer are registered in the setup phase. The access phase then muxes flops
// onto prdata and adds the live idle and free-list checks for pslverr, and the
// write lands on the edge that ends the access.
// pprot is ignored because every access has the same rights, so its unused
// port is waived for slang here and for Verilator at the port.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module sd_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [31:0] prdata,
    output wire        pready,
    output reg         pslverr,
    output wire        irq,

    output reg        reg_enable,
    output reg [16:0] reg_min_size,
    output reg [16:0] reg_avg_size,
    output reg [16:0] reg_max_size,
    output reg [63:0] reg_mask_strict,
    output reg [63:0] reg_mask_loose,
    output reg        reg_gear_we,
    output reg [ 7:0] reg_gear_addr,
    output reg [63:0] reg_gear_wdata,
    output reg [47:0] reg_index_base,
    output reg [ 5:0] reg_bucket_bits,
    output reg [ 7:0] reg_chain_limit,
    output reg        reg_locator_we,
    output reg [63:0] reg_locator_wdata,
    output reg        reg_free_push,
    output reg [47:0] reg_free_addr,
    output reg        reg_abort_valid,
    output reg [15:0] reg_abort_mask,
    output reg        reg_release_valid,
    output reg [15:0] reg_release_mask,

    input wire [63:0] idx_locator_next,
    input wire        idx_free_full,
    input wire [ 5:0] idx_free_level,
    input wire        blk_idle,
    input wire [15:0] ing_open,
    input wire [15:0] ing_drop,
    input wire [ 3:0] ing_cnt_bytes,

    input wire rec_evt_chunk,
    input wire rec_evt_new,
    input wire rec_evt_duplicate,
    input wire rec_evt_error,
    input wire rec_evt_abort,
    input wire [3:0] rec_evt_abort_stream,
    input wire idx_evt_probe,
    input wire idx_evt_merged,
    input wire idx_evt_read,
    input wire idx_evt_chain_read,
    input wire idx_evt_spill,
    input wire idx_evt_free_empty,
    input wire idx_evt_index_error,
    input wire idx_evt_chain_error
);

  `include "sd_params.vh"
  `include "sd_regs.vh"

`ifdef SD_BUILD_GEAR
  localparam GEAR_BUILD = 1'b1;
`else
  localparam GEAR_BUILD = 1'b0;
`endif

  // register select codes
  localparam integer SEL_W = 5;
  localparam [SEL_W-1:0] SEL_NONE = 5'd0;
  localparam [SEL_W-1:0] SEL_ID = 5'd1;
  localparam [SEL_W-1:0] SEL_CTRL = 5'd2;
  localparam [SEL_W-1:0] SEL_STATUS = 5'd3;
  localparam [SEL_W-1:0] SEL_DROP = 5'd4;
  localparam [SEL_W-1:0] SEL_ABORT = 5'd5;
  localparam [SEL_W-1:0] SEL_RELEASE = 5'd6;
  localparam [SEL_W-1:0] SEL_IRQ_STATUS = 5'd7;
  localparam [SEL_W-1:0] SEL_IRQ_ENABLE = 5'd8;
  localparam [SEL_W-1:0] SEL_MIN_SIZE = 5'd9;
  localparam [SEL_W-1:0] SEL_AVG_SIZE = 5'd10;
  localparam [SEL_W-1:0] SEL_MAX_SIZE = 5'd11;
  localparam [SEL_W-1:0] SEL_STRICT_LO = 5'd12;
  localparam [SEL_W-1:0] SEL_STRICT_HI = 5'd13;
  localparam [SEL_W-1:0] SEL_LOOSE_LO = 5'd14;
  localparam [SEL_W-1:0] SEL_LOOSE_HI = 5'd15;
  localparam [SEL_W-1:0] SEL_BASE_LO = 5'd16;
  localparam [SEL_W-1:0] SEL_BASE_HI = 5'd17;
  localparam [SEL_W-1:0] SEL_BUCKETS = 5'd18;
  localparam [SEL_W-1:0] SEL_CHAIN_LIMIT = 5'd19;
  localparam [SEL_W-1:0] SEL_LOCATOR_LO = 5'd20;
  localparam [SEL_W-1:0] SEL_LOCATOR_HI = 5'd21;
  localparam [SEL_W-1:0] SEL_FREE_LO = 5'd22;
  localparam [SEL_W-1:0] SEL_FREE_HI = 5'd23;
  localparam [SEL_W-1:0] SEL_FREE_LEVEL = 5'd24;
  localparam [SEL_W-1:0] SEL_GEAR_INDEX = 5'd25;
  localparam [SEL_W-1:0] SEL_GEAR_LO = 5'd26;
  localparam [SEL_W-1:0] SEL_GEAR_HI = 5'd27;
  localparam [SEL_W-1:0] SEL_COUNTER_LO = 5'd28;
  localparam [SEL_W-1:0] SEL_COUNTER_HI = 5'd29;
  localparam [SEL_W-1:0] SEL_ABORT_FULL = 5'd30;

  localparam integer COUNTER_W = 4;
  localparam integer COUNTER_SPAN_INT = 8 * SD_NUM_COUNTERS;
  localparam [11:0] COUNTER_SPAN = COUNTER_SPAN_INT[11:0];
  localparam [SD_BUCKET_BITS_W-1:0] BUCKET_BITS_MAX = SD_BUCKET_BITS_MAX[SD_BUCKET_BITS_W-1:0];
  localparam [31:0] SIZE_FLOOR = SD_SIZE_FLOOR;
  localparam [31:0] SIZE_CEIL = SD_SIZE_CEIL;
  localparam integer ABORT_CNT_W = 3;
  localparam [ABORT_CNT_W-1:0] ABORT_CNT_ONE = 3'd1;
  localparam [ABORT_CNT_W-1:0] ABORT_CNT_FULL = SD_ABORT_DEPTH[ABORT_CNT_W-1:0];

  reg ready_q;
  reg [SEL_W-1:0] sel_q;
  reg [COUNTER_W-1:0] counter_q;
  reg write_q;
  reg read_ok_q;
  reg write_ok_q;
  reg config_q;
  reg free_push_q;

  reg idle_q;
  reg [SD_NUM_STREAMS-1:0] open_q;
  reg [SD_NUM_STREAMS-1:0] drop_q;
  reg [SD_NUM_IRQ-1:0] irq_status_q;
  reg [SD_NUM_IRQ-1:0] irq_enable_q;
  reg irq_q;
  reg [31:0] capture_q;
  reg [31:0] free_low_q;
  reg [SD_GEAR_AW-1:0] gear_index_q;
  reg [31:0] gear_low_q;
  reg [ABORT_CNT_W-1:0] abort_pending_q[0:SD_NUM_STREAMS-1];
  reg [SD_NUM_STREAMS-1:0] abort_full;

  // setup phase decode
  wire setup = psel && !penable;
  wire [11:0] counter_offset = paddr - SD_REG_CNT_BASE;
  wire counter_hit = paddr >= SD_REG_CNT_BASE && counter_offset < COUNTER_SPAN && paddr[1:0] == 2'd0;

  reg [SEL_W-1:0] sel_d;
  integer stream;

  always @* begin
    case (paddr)
      SD_REG_ID:              sel_d = SEL_ID;
      SD_REG_CTRL:            sel_d = SEL_CTRL;
      SD_REG_STATUS:          sel_d = SEL_STATUS;
      SD_REG_DROP:            sel_d = SEL_DROP;
      SD_REG_ABORT:           sel_d = SEL_ABORT;
      SD_REG_RELEASE:         sel_d = SEL_RELEASE;
      SD_REG_IRQ_STATUS:      sel_d = SEL_IRQ_STATUS;
      SD_REG_IRQ_ENABLE:      sel_d = SEL_IRQ_ENABLE;
      SD_REG_MIN_SIZE:        sel_d = SEL_MIN_SIZE;
      SD_REG_AVG_SIZE:        sel_d = SEL_AVG_SIZE;
      SD_REG_MAX_SIZE:        sel_d = SEL_MAX_SIZE;
      SD_REG_MASK_STRICT_LO:  sel_d = SEL_STRICT_LO;
      SD_REG_MASK_STRICT_HI:  sel_d = SEL_STRICT_HI;
      SD_REG_MASK_LOOSE_LO:   sel_d = SEL_LOOSE_LO;
      SD_REG_MASK_LOOSE_HI:   sel_d = SEL_LOOSE_HI;
      SD_REG_INDEX_BASE_LO:   sel_d = SEL_BASE_LO;
      SD_REG_INDEX_BASE_HI:   sel_d = SEL_BASE_HI;
      SD_REG_BUCKETS:         sel_d = SEL_BUCKETS;
      SD_REG_CHAIN_LIMIT:     sel_d = SEL_CHAIN_LIMIT;
      SD_REG_LOCATOR_NEXT_LO: sel_d = SEL_LOCATOR_LO;
      SD_REG_LOCATOR_NEXT_HI: sel_d = SEL_LOCATOR_HI;
      SD_REG_FREE_PUSH_LO:    sel_d = SEL_FREE_LO;
      SD_REG_FREE_PUSH_HI:    sel_d = SEL_FREE_HI;
      SD_REG_FREE_LEVEL:      sel_d = SEL_FREE_LEVEL;
      SD_REG_ABORT_FULL:      sel_d = SEL_ABORT_FULL;
      SD_REG_GEAR_INDEX:      sel_d = GEAR_BUILD ? SEL_GEAR_INDEX : SEL_NONE;
      SD_REG_GEAR_DATA_LO:    sel_d = GEAR_BUILD ? SEL_GEAR_LO : SEL_NONE;
      SD_REG_GEAR_DATA_HI:    sel_d = GEAR_BUILD ? SEL_GEAR_HI : SEL_NONE;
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
  wire size_in_range = pwdata >= SIZE_FLOOR && pwdata <= SIZE_CEIL;
  // Address 0 is refused because an overflow address of 0 means no overflow.
  wire free_addr_ok = free_low_q[6:0] == 7'd0 && pwdata[31:16] == 16'd0 &&
      {pwdata[15:0], free_low_q} != 48'd0;
  wire sizes_ordered = reg_min_size <= reg_avg_size && reg_avg_size <= reg_max_size;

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
      SEL_ID, SEL_STATUS, SEL_DROP, SEL_FREE_LEVEL, SEL_ABORT_FULL, SEL_COUNTER_LO, SEL_COUNTER_HI: begin
        write_ok_d = 1'b0;
      end
      SEL_ABORT, SEL_RELEASE, SEL_FREE_LO: begin
        read_ok_d = 1'b0;
      end
      SEL_FREE_HI: begin
        read_ok_d  = 1'b0;
        write_ok_d = free_addr_ok;
      end
      SEL_CTRL: begin
        write_ok_d = !pwdata[SD_CTRL_ENABLE] || sizes_ordered;
      end
      SEL_MIN_SIZE, SEL_AVG_SIZE, SEL_MAX_SIZE: begin
        write_ok_d = size_in_range;
        config_d   = 1'b1;
      end
      SEL_STRICT_LO, SEL_STRICT_HI, SEL_LOOSE_LO, SEL_LOOSE_HI, SEL_LOCATOR_LO, SEL_LOCATOR_HI: begin
        config_d = 1'b1;
      end
      SEL_BASE_LO: begin
        write_ok_d = pwdata[6:0] == 7'd0;
        config_d   = 1'b1;
      end
      SEL_BASE_HI: begin
        write_ok_d = pwdata[31:16] == 16'd0;
        config_d   = 1'b1;
      end
      SEL_BUCKETS: begin
        write_ok_d = pwdata[31:SD_BUCKET_BITS_W] == 0 && pwdata[SD_BUCKET_BITS_W-1:0] <= BUCKET_BITS_MAX;
        config_d = 1'b1;
      end
      SEL_CHAIN_LIMIT: begin
        write_ok_d = pwdata[31:SD_CHAIN_LIMIT_W] == 0 && pwdata[SD_CHAIN_LIMIT_W-1:0] != 0;
        config_d   = 1'b1;
      end
      SEL_GEAR_INDEX: begin
        write_ok_d = pwdata[31:SD_GEAR_AW] == 0;
        config_d   = 1'b1;
      end
      SEL_GEAR_LO, SEL_GEAR_HI: begin
        read_ok_d = 1'b0;
        config_d  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      sel_q       <= SEL_NONE;
      counter_q   <= {COUNTER_W{1'b0}};
      write_q     <= 1'b0;
      read_ok_q   <= 1'b0;
      write_ok_q  <= 1'b0;
      config_q    <= 1'b0;
      free_push_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (setup) begin
        sel_q       <= sel_d;
        counter_q   <= counter_offset[6:3];
        write_q     <= pwrite;
        read_ok_q   <= read_ok_d;
        write_ok_q  <= write_ok_d && pstrb == 4'hF;
        config_q    <= config_d;
        free_push_q <= sel_d == SEL_FREE_HI;
      end
    end
  end

  // access phase
  wire access = psel && penable && ready_q;
  wire config_open = !reg_enable && idle_q;
  // An ABORT write is refused whole when any stream of its mask is full.
  wire abort_refused = sel_q == SEL_ABORT && (pwdata[SD_NUM_STREAMS-1:0] & abort_full) != 0;
  wire write_allowed = write_ok_q && (config_open || !config_q) && !(free_push_q && idx_free_full) &&
      !abort_refused;
  wire commit = access && write_q && write_allowed;
  wire capture = access && !write_q && read_ok_q && sel_q == SEL_COUNTER_LO;

  assign pready = ready_q;

  // counters
  wire [SD_NUM_COUNTERS*4-1:0] counter_inc;
  wire [31:0] counter_low[0:SD_NUM_COUNTERS-1];
  wire [31:0] counter_high[0:SD_NUM_COUNTERS-1];

  assign counter_inc[SD_CNT_BYTES_IN*4+:4] = ing_cnt_bytes;
  assign counter_inc[SD_CNT_CHUNKS*4+:4] = {3'd0, rec_evt_chunk};
  assign counter_inc[SD_CNT_NEW*4+:4] = {3'd0, rec_evt_new};
  assign counter_inc[SD_CNT_DUPLICATE*4+:4] = {3'd0, rec_evt_duplicate};
  assign counter_inc[SD_CNT_MERGED*4+:4] = {3'd0, idx_evt_merged};
  assign counter_inc[SD_CNT_PROBES*4+:4] = {3'd0, idx_evt_probe};
  assign counter_inc[SD_CNT_BUCKET_READS*4+:4] = {3'd0, idx_evt_read};
  assign counter_inc[SD_CNT_CHAIN_READS*4+:4] = {3'd0, idx_evt_chain_read};
  assign counter_inc[SD_CNT_SPILLS*4+:4] = {3'd0, idx_evt_spill};
  assign counter_inc[SD_CNT_INDEX_ERRORS*4+:4] = {3'd0, rec_evt_error};
  assign counter_inc[SD_CNT_ABORTS*4+:4] = {3'd0, rec_evt_abort};
  assign counter_inc[SD_CNT_FREE_EMPTY*4+:4] = {3'd0, idx_evt_free_empty};

  genvar n;
  generate
    for (n = 0; n < SD_NUM_COUNTERS; n = n + 1) begin : g_counter
      sd_regs_counter #(
          .INC_W(4)
      ) u_counter (
          .clk     (clk),
          .rst_n   (rst_n),
          .cnt_inc (counter_inc[n*4+:4]),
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
      SEL_ID: read_value = SD_ID_VALUE | {31'd0, GEAR_BUILD};
      SEL_CTRL: read_value[SD_CTRL_ENABLE] = reg_enable;
      SEL_STATUS: begin
        read_value[SD_STATUS_IDLE] = idle_q;
        read_value[SD_STATUS_ENABLED] = reg_enable;
        read_value[SD_STATUS_OPEN_LSB+:SD_NUM_STREAMS] = open_q;
      end
      SEL_DROP: read_value[SD_NUM_STREAMS-1:0] = drop_q;
      SEL_IRQ_STATUS: read_value[SD_NUM_IRQ-1:0] = irq_status_q;
      SEL_IRQ_ENABLE: read_value[SD_NUM_IRQ-1:0] = irq_enable_q;
      SEL_MIN_SIZE: read_value[SD_LEN_W-1:0] = reg_min_size;
      SEL_AVG_SIZE: read_value[SD_LEN_W-1:0] = reg_avg_size;
      SEL_MAX_SIZE: read_value[SD_LEN_W-1:0] = reg_max_size;
      SEL_STRICT_LO: read_value = reg_mask_strict[31:0];
      SEL_STRICT_HI: read_value = reg_mask_strict[63:32];
      SEL_LOOSE_LO: read_value = reg_mask_loose[31:0];
      SEL_LOOSE_HI: read_value = reg_mask_loose[63:32];
      SEL_BASE_LO: read_value = reg_index_base[31:0];
      SEL_BASE_HI: read_value[15:0] = reg_index_base[47:32];
      SEL_BUCKETS: read_value[SD_BUCKET_BITS_W-1:0] = reg_bucket_bits;
      SEL_CHAIN_LIMIT: read_value[SD_CHAIN_LIMIT_W-1:0] = reg_chain_limit;
      SEL_LOCATOR_LO: read_value = idx_locator_next[31:0];
      SEL_LOCATOR_HI: read_value = idx_locator_next[63:32];
      SEL_FREE_LEVEL: read_value[SD_FREE_LEVEL_W-1:0] = idx_free_level;
      SEL_ABORT_FULL: read_value[SD_NUM_STREAMS-1:0] = abort_full;
      SEL_GEAR_INDEX: read_value[SD_GEAR_AW-1:0] = gear_index_q;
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
      idle_q    <= 1'b1;
      open_q    <= {SD_NUM_STREAMS{1'b0}};
      drop_q    <= {SD_NUM_STREAMS{1'b0}};
      capture_q <= 32'd0;
    end else begin
      idle_q <= blk_idle && ing_open == {SD_NUM_STREAMS{1'b0}};
      open_q <= ing_open;
      drop_q <= ing_drop;
      if (capture) begin
        capture_q <= counter_high[counter_q];
      end
    end
  end

  // ABORT records outstanding per stream
  wire abort_accept = commit && sel_q == SEL_ABORT;

  always @* begin
    for (stream = 0; stream < SD_NUM_STREAMS; stream = stream + 1) begin
      abort_full[stream] = abort_pending_q[stream] == ABORT_CNT_FULL;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stream = 0; stream < SD_NUM_STREAMS; stream = stream + 1) begin
        abort_pending_q[stream] <= {ABORT_CNT_W{1'b0}};
      end
    end else begin
      for (stream = 0; stream < SD_NUM_STREAMS; stream = stream + 1) begin
        abort_pending_q[stream] <= abort_pending_q[stream] +
            ((abort_accept && pwdata[stream]) ? ABORT_CNT_ONE : {ABORT_CNT_W{1'b0}}) -
            ((rec_evt_abort && rec_evt_abort_stream == stream[SD_STREAM_W-1:0]) ?
              ABORT_CNT_ONE : {ABORT_CNT_W{1'b0}});
      end
    end
  end

  // configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_enable      <= 1'b0;
      reg_min_size    <= SD_MIN_SIZE_RESET;
      reg_avg_size    <= SD_AVG_SIZE_RESET;
      reg_max_size    <= SD_MAX_SIZE_RESET;
      reg_mask_strict <= SD_MASK_STRICT_RESET;
      reg_mask_loose  <= SD_MASK_LOOSE_RESET;
      reg_index_base  <= {SD_OFFSET_W{1'b0}};
      reg_bucket_bits <= SD_BUCKETS_RESET;
      reg_chain_limit <= SD_CHAIN_LIMIT_RESET;
      irq_enable_q    <= {SD_NUM_IRQ{1'b0}};
      free_low_q      <= 32'd0;
      gear_index_q    <= {SD_GEAR_AW{1'b0}};
      gear_low_q      <= 32'd0;
    end else if (commit) begin
      case (sel_q)
        SEL_CTRL:        reg_enable <= pwdata[SD_CTRL_ENABLE];
        SEL_IRQ_ENABLE:  irq_enable_q <= pwdata[SD_NUM_IRQ-1:0];
        SEL_MIN_SIZE:    reg_min_size <= pwdata[SD_LEN_W-1:0];
        SEL_AVG_SIZE:    reg_avg_size <= pwdata[SD_LEN_W-1:0];
        SEL_MAX_SIZE:    reg_max_size <= pwdata[SD_LEN_W-1:0];
        SEL_STRICT_LO:   reg_mask_strict[31:0] <= pwdata;
        SEL_STRICT_HI:   reg_mask_strict[63:32] <= pwdata;
        SEL_LOOSE_LO:    reg_mask_loose[31:0] <= pwdata;
        SEL_LOOSE_HI:    reg_mask_loose[63:32] <= pwdata;
        SEL_BASE_LO:     reg_index_base[31:0] <= pwdata;
        SEL_BASE_HI:     reg_index_base[47:32] <= pwdata[15:0];
        SEL_BUCKETS:     reg_bucket_bits <= pwdata[SD_BUCKET_BITS_W-1:0];
        SEL_CHAIN_LIMIT: reg_chain_limit <= pwdata[SD_CHAIN_LIMIT_W-1:0];
        SEL_FREE_LO:     free_low_q <= pwdata;
        SEL_GEAR_INDEX:  gear_index_q <= pwdata[SD_GEAR_AW-1:0];
        SEL_GEAR_LO:     gear_low_q <= pwdata;
        SEL_GEAR_HI:     gear_index_q <= gear_index_q + 1'b1;
        default: begin
        end
      endcase
    end
  end

  // pulses to the units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_gear_we       <= 1'b0;
      reg_locator_we    <= 1'b0;
      reg_free_push     <= 1'b0;
      reg_abort_valid   <= 1'b0;
      reg_abort_mask    <= {SD_NUM_STREAMS{1'b0}};
      reg_release_valid <= 1'b0;
      reg_release_mask  <= {SD_NUM_STREAMS{1'b0}};
    end else begin
      reg_gear_we <= commit && sel_q == SEL_GEAR_HI;
      reg_locator_we <= commit && (sel_q == SEL_LOCATOR_LO || sel_q == SEL_LOCATOR_HI);
      reg_free_push <= commit && sel_q == SEL_FREE_HI;
      reg_abort_valid <= commit && sel_q == SEL_ABORT && pwdata[SD_NUM_STREAMS-1:0] != 0;
      reg_abort_mask    <= commit && sel_q == SEL_ABORT ? pwdata[SD_NUM_STREAMS-1:0] : {SD_NUM_STREAMS{1'b0}};
      reg_release_valid <= commit && sel_q == SEL_RELEASE && pwdata[SD_NUM_STREAMS-1:0] != 0;
      reg_release_mask  <= commit && sel_q == SEL_RELEASE ? pwdata[SD_NUM_STREAMS-1:0] : {SD_NUM_STREAMS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (commit && sel_q == SEL_GEAR_HI) begin
      reg_gear_addr  <= gear_index_q;
      reg_gear_wdata <= {pwdata, gear_low_q};
    end
    if (commit && sel_q == SEL_LOCATOR_LO) begin
      reg_locator_wdata <= {idx_locator_next[63:32], pwdata};
    end else if (commit && sel_q == SEL_LOCATOR_HI) begin
      reg_locator_wdata <= {pwdata, idx_locator_next[31:0]};
    end
    if (commit && sel_q == SEL_FREE_HI) begin
      reg_free_addr <= {pwdata[15:0], free_low_q};
    end
  end

  // interrupt
  wire [SD_NUM_IRQ-1:0] irq_set;
  wire [SD_NUM_IRQ-1:0] irq_clear = commit && sel_q == SEL_IRQ_STATUS ? pwdata[SD_NUM_IRQ-1:0] : {SD_NUM_IRQ{1'b0}};

  assign irq_set[SD_IRQ_INDEX_ERROR] = idx_evt_index_error;
  assign irq_set[SD_IRQ_CHAIN_ERROR] = idx_evt_chain_error;
  assign irq_set[SD_IRQ_FREE_EMPTY]  = idx_evt_free_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {SD_NUM_IRQ{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= (irq_status_q & irq_enable_q) != {SD_NUM_IRQ{1'b0}};
    end
  end

  assign irq = irq_q;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
