// Unit testbench of sd_regs

module tb_sd_regs;

`ifdef SD_BUILD_GEAR
  localparam bit GEAR = 1'b1;
  localparam string TEST_NAME = "unit-regs-gear";
`else
  localparam bit GEAR = 1'b0;
  localparam string TEST_NAME = "unit-regs-rabin";
`endif

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int NUM_COUNTERS = 12;
  localparam int FREE_DEPTH = 32;
  localparam int ABORT_DEPTH = 4;
  localparam int NUM_MAPPED = 28;

  // register offsets, typed in from the register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_DROP = 12'h00C;
  localparam logic [11:0] A_ABORT = 12'h010;
  localparam logic [11:0] A_RELEASE = 12'h014;
  localparam logic [11:0] A_IRQ_STATUS = 12'h018;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] A_MIN = 12'h020;
  localparam logic [11:0] A_AVG = 12'h024;
  localparam logic [11:0] A_MAX = 12'h028;
  localparam logic [11:0] A_STRICT_LO = 12'h030;
  localparam logic [11:0] A_STRICT_HI = 12'h034;
  localparam logic [11:0] A_LOOSE_LO = 12'h038;
  localparam logic [11:0] A_LOOSE_HI = 12'h03C;
  localparam logic [11:0] A_BASE_LO = 12'h040;
  localparam logic [11:0] A_BASE_HI = 12'h044;
  localparam logic [11:0] A_BUCKETS = 12'h048;
  localparam logic [11:0] A_CHAIN = 12'h04C;
  localparam logic [11:0] A_LOC_LO = 12'h050;
  localparam logic [11:0] A_LOC_HI = 12'h054;
  localparam logic [11:0] A_FREE_LO = 12'h058;
  localparam logic [11:0] A_FREE_HI = 12'h05C;
  localparam logic [11:0] A_FREE_LEVEL = 12'h060;
  localparam logic [11:0] A_ABORT_FULL = 12'h064;
  localparam logic [11:0] A_GEAR_INDEX = 12'h070;
  localparam logic [11:0] A_GEAR_LO = 12'h074;
  localparam logic [11:0] A_GEAR_HI = 12'h078;
  localparam logic [11:0] A_COUNTER = 12'h100;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // a falling edge at start, so the asynchronous resets act before the first clock
  initial #1 rst_n = 1'b0;

  // APB
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // configuration outputs
  wire reg_enable;
  wire [16:0] reg_min_size;
  wire [16:0] reg_avg_size;
  wire [16:0] reg_max_size;
  wire [63:0] reg_mask_strict;
  wire [63:0] reg_mask_loose;
  wire reg_gear_we;
  wire [7:0] reg_gear_addr;
  wire [63:0] reg_gear_wdata;
  wire [47:0] reg_index_base;
  wire [5:0] reg_bucket_bits;
  wire [7:0] reg_chain_limit;
  wire reg_locator_we;
  wire [63:0] reg_locator_wdata;
  wire reg_free_push;
  wire [47:0] reg_free_addr;
  wire reg_abort_valid;
  wire [15:0] reg_abort_mask;
  wire reg_release_valid;
  wire [15:0] reg_release_mask;

  // block side, driven by the bench
  logic blk_idle = 1'b1;
  logic [15:0] ing_open = '0;
  logic [15:0] ing_drop = '0;
  logic [3:0] ing_cnt_bytes = '0;
  logic [11:0] events = '0;
  logic insert_pulse = 1'b0;
  logic index_error_event = 1'b0;
  logic chain_error_event = 1'b0;
  logic pop_pulse = 1'b0;
  logic [3:0] abort_event_stream = '0;

  // index stand-in: locator register and free-list level
  logic [63:0] locator_q;
  int free_level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locator_q <= '0;
      free_level_q <= 0;
    end else begin
      if (reg_locator_we) locator_q <= reg_locator_wdata;
      else if (insert_pulse) locator_q <= locator_q + 64'd1;
      free_level_q <= free_level_q + int'(reg_free_push) - int'(pop_pulse && free_level_q > 0);
    end
  end

  sd_regs dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .reg_enable         (reg_enable),
      .reg_min_size       (reg_min_size),
      .reg_avg_size       (reg_avg_size),
      .reg_max_size       (reg_max_size),
      .reg_mask_strict    (reg_mask_strict),
      .reg_mask_loose     (reg_mask_loose),
      .reg_gear_we        (reg_gear_we),
      .reg_gear_addr      (reg_gear_addr),
      .reg_gear_wdata     (reg_gear_wdata),
      .reg_index_base     (reg_index_base),
      .reg_bucket_bits    (reg_bucket_bits),
      .reg_chain_limit    (reg_chain_limit),
      .reg_locator_we     (reg_locator_we),
      .reg_locator_wdata  (reg_locator_wdata),
      .reg_free_push      (reg_free_push),
      .reg_free_addr      (reg_free_addr),
      .reg_abort_valid    (reg_abort_valid),
      .reg_abort_mask     (reg_abort_mask),
      .reg_release_valid  (reg_release_valid),
      .reg_release_mask   (reg_release_mask),
      .idx_locator_next   (locator_q),
      .idx_free_full      (free_level_q >= FREE_DEPTH),
      .idx_free_level     (6'(free_level_q)),
      .blk_idle           (blk_idle),
      .ing_open           (ing_open),
      .ing_drop           (ing_drop),
      .ing_cnt_bytes      (ing_cnt_bytes),
      .rec_evt_chunk      (events[1]),
      .rec_evt_new        (events[2]),
      .rec_evt_duplicate  (events[3]),
      .idx_evt_merged     (events[4]),
      .idx_evt_probe      (events[5]),
      .idx_evt_read       (events[6]),
      .idx_evt_chain_read (events[7]),
      .idx_evt_spill      (events[8]),
      .rec_evt_error      (events[9]),
      .rec_evt_abort      (events[10]),
      .rec_evt_abort_stream(abort_event_stream),
      .idx_evt_free_empty (events[11]),
      .idx_evt_index_error(index_error_event),
      .idx_evt_chain_error(chain_error_event)
  );

  // ---------------------------------------------------------------------------
  // bench model of the register map

  bit m_enable;
  bit [16:0] m_min;
  bit [16:0] m_avg;
  bit [16:0] m_max;
  bit [63:0] m_strict;
  bit [63:0] m_loose;
  bit [47:0] m_base;
  bit [5:0] m_buckets;
  bit [7:0] m_chain;
  bit [2:0] m_irq_status;
  bit [2:0] m_irq_enable;
  bit [31:0] m_free_low;
  bit [7:0] m_gear_index;
  bit [31:0] m_gear_low;
  bit [31:0] m_capture;
  bit [63:0] m_count[NUM_COUNTERS];
  int m_abort_pending[16];

  // block status as the registers sampled it on the last edge
  bit seen_idle;
  bit [15:0] seen_open;
  bit [15:0] seen_drop;

  // what the bench drove for the coming edge
  bit [3:0] drive_bytes;
  bit [11:0] drive_events;
  bit [2:0] drive_irq;
  bit [3:0] drive_abort_stream;

  // pulses expected after the current access
  bit expect_gear;
  bit [7:0] expect_gear_addr;
  bit [63:0] expect_gear_data;
  bit expect_locator;
  bit [63:0] expect_locator_data;
  bit expect_free;
  bit [47:0] expect_free_addr;
  bit expect_abort;
  bit [15:0] expect_abort_mask;
  bit expect_release;
  bit [15:0] expect_release_mask;

  bit irq_expect;

  // APB master state
  typedef struct {
    bit write;
    logic [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit [2:0] irq_with_access;
    bit reset_in_access;
    bit abort_with_access;
    bit [3:0] abort_stream;
  } request_t;

  localparam int APB_IDLE = 0;
  localparam int APB_SETUP = 1;
  localparam int APB_ACCESS = 2;

  request_t requests[$];
  request_t current;
  int apb_state;
  int issued_count;
  int done_count;
  bit last_err;
  bit [31:0] last_rdata;
  bit release_asked;
  event tick_event;

  int cycle;
  int since_reset;
  bit passed;

  // traffic knobs
  int event_percent;
  int irq_percent;
  int status_percent;
  int index_percent;

  int accesses;
  int errors_seen;
  int pulses_seen;

  function automatic void fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s %s", TEST_NAME, reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void model_reset();
    m_enable = 1'b0;
    m_min = 17'd2048;
    m_avg = 17'd8192;
    m_max = 17'd65536;
    m_strict = 64'h7FFF_0000_0000_0000;
    m_loose = 64'h7FF0_0000_0000_0000;
    m_base = '0;
    m_buckets = 6'd10;
    m_chain = 8'd8;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_free_low = '0;
    m_gear_index = '0;
    m_gear_low = '0;
    m_capture = '0;
    foreach (m_count[n]) m_count[n] = '0;
    foreach (m_abort_pending[n]) m_abort_pending[n] = 0;
    expect_gear = 1'b0;
    expect_locator = 1'b0;
    expect_free = 1'b0;
    expect_abort = 1'b0;
    expect_release = 1'b0;
    irq_expect = 1'b0;
  endfunction

  function automatic bit config_open();
    return !m_enable && seen_idle && seen_open == 16'd0;
  endfunction

  function automatic bit [15:0] abort_full();
    bit [15:0] full;
    foreach (m_abort_pending[n]) full[n] = m_abort_pending[n] >= ABORT_DEPTH;
    return full;
  endfunction

  function automatic bit size_ok(input bit [31:0] value);
    return value >= 32'd2048 && value <= 32'd65536;
  endfunction

  // Predicts one access from the register map and applies its effect to the
  // model. Returns the expected pslverr and prdata.
  function automatic void predict(input bit write, input logic [11:0] addr, input bit [31:0] data,
                                  input bit [3:0] strb, output bit err, output bit [31:0] rdata);
    bit writable = 1'b0;
    bit readable = 1'b0;
    bit config_reg = 1'b0;
    bit in_range = 1'b1;
    int counter = -1;

    err   = 1'b0;
    rdata = '0;

    if (addr >= A_COUNTER && addr < A_COUNTER + 12'd8 * NUM_COUNTERS && addr[1:0] == 2'd0) begin
      counter  = int'((addr - A_COUNTER) >> 3);
      readable = 1'b1;
    end else begin
      case (addr)
        A_ID, A_STATUS, A_DROP, A_FREE_LEVEL, A_ABORT_FULL: readable = 1'b1;
        A_CTRL, A_IRQ_STATUS, A_IRQ_ENABLE: begin
          readable = 1'b1;
          writable = 1'b1;
        end
        A_ABORT, A_RELEASE, A_FREE_LO, A_FREE_HI: writable = 1'b1;
        A_MIN, A_AVG, A_MAX, A_STRICT_LO, A_STRICT_HI, A_LOOSE_LO, A_LOOSE_HI,
        A_BASE_LO, A_BASE_HI, A_BUCKETS, A_CHAIN, A_LOC_LO, A_LOC_HI: begin
          readable   = 1'b1;
          writable   = 1'b1;
          config_reg = 1'b1;
        end
        A_GEAR_INDEX: begin
          readable   = GEAR;
          writable   = GEAR;
          config_reg = 1'b1;
        end
        A_GEAR_LO, A_GEAR_HI: begin
          writable   = GEAR;
          config_reg = 1'b1;
        end
        default: ;
      endcase
    end

    if (!write) begin
      if (!readable) begin
        err = 1'b1;
        return;
      end
      if (counter >= 0) begin
        if (addr[2] == 1'b0) begin
          rdata = m_count[counter][31:0];
          m_capture = m_count[counter][63:32];
        end else begin
          rdata = m_capture;
        end
        return;
      end
      case (addr)
        A_ID: rdata = 32'h5344_1000 | 32'(GEAR);
        A_CTRL: rdata = {31'd0, m_enable};
        A_STATUS: rdata = {seen_open, 14'd0, m_enable, seen_idle && seen_open == 16'd0};
        A_DROP: rdata = {16'd0, seen_drop};
        A_IRQ_STATUS: rdata = {29'd0, m_irq_status};
        A_IRQ_ENABLE: rdata = {29'd0, m_irq_enable};
        A_MIN: rdata = 32'(m_min);
        A_AVG: rdata = 32'(m_avg);
        A_MAX: rdata = 32'(m_max);
        A_STRICT_LO: rdata = m_strict[31:0];
        A_STRICT_HI: rdata = m_strict[63:32];
        A_LOOSE_LO: rdata = m_loose[31:0];
        A_LOOSE_HI: rdata = m_loose[63:32];
        A_BASE_LO: rdata = m_base[31:0];
        A_BASE_HI: rdata = 32'(m_base[47:32]);
        A_BUCKETS: rdata = 32'(m_buckets);
        A_CHAIN: rdata = 32'(m_chain);
        A_LOC_LO: rdata = locator_q[31:0];
        A_LOC_HI: rdata = locator_q[63:32];
        A_FREE_LEVEL: rdata = 32'(free_level_q);
        A_ABORT_FULL: rdata = {16'd0, abort_full()};
        A_GEAR_INDEX: rdata = 32'(m_gear_index);
        default: ;
      endcase
      return;
    end

    // writes
    case (addr)
      A_MIN, A_AVG, A_MAX: in_range = size_ok(data);
      A_BASE_LO: in_range = data[6:0] == 7'd0;
      A_BASE_HI: in_range = data[31:16] == 16'd0;
      A_BUCKETS: in_range = data <= 32'd32;
      A_CHAIN: in_range = data >= 32'd1 && data <= 32'd255;
      A_GEAR_INDEX: in_range = data <= 32'd255;
      A_FREE_HI:
      in_range = data[31:16] == 16'd0 && m_free_low[6:0] == 7'd0 && free_level_q < FREE_DEPTH &&
          {data[15:0], m_free_low} != 48'd0;
      A_CTRL: in_range = !data[0] || (m_min <= m_avg && m_avg <= m_max);
      A_ABORT: in_range = (data[15:0] & abort_full()) == 16'd0;
      default: ;
    endcase

    if (!writable || strb != 4'hF || !in_range || (config_reg && !config_open())) begin
      err = 1'b1;
      return;
    end

    case (addr)
      A_CTRL: m_enable = data[0];
      A_ABORT: begin
        expect_abort = data[15:0] != 16'd0;
        expect_abort_mask = data[15:0];
        foreach (m_abort_pending[n]) m_abort_pending[n] += int'(data[n]);
      end
      A_RELEASE: begin
        expect_release = data[15:0] != 16'd0;
        expect_release_mask = data[15:0];
      end
      A_IRQ_STATUS: m_irq_status &= ~data[2:0];
      A_IRQ_ENABLE: m_irq_enable = data[2:0];
      A_MIN: m_min = data[16:0];
      A_AVG: m_avg = data[16:0];
      A_MAX: m_max = data[16:0];
      A_STRICT_LO: m_strict[31:0] = data;
      A_STRICT_HI: m_strict[63:32] = data;
      A_LOOSE_LO: m_loose[31:0] = data;
      A_LOOSE_HI: m_loose[63:32] = data;
      A_BASE_LO: m_base[31:0] = data;
      A_BASE_HI: m_base[47:32] = data[15:0];
      A_BUCKETS: m_buckets = data[5:0];
      A_CHAIN: m_chain = data[7:0];
      A_LOC_LO: begin
        expect_locator = 1'b1;
        expect_locator_data = {locator_q[63:32], data};
      end
      A_LOC_HI: begin
        expect_locator = 1'b1;
        expect_locator_data = {data, locator_q[31:0]};
      end
      A_FREE_LO: m_free_low = data;
      A_FREE_HI: begin
        expect_free = 1'b1;
        expect_free_addr = {data[15:0], m_free_low};
      end
      A_GEAR_INDEX: m_gear_index = data[7:0];
      A_GEAR_LO: m_gear_low = data;
      A_GEAR_HI: begin
        expect_gear = 1'b1;
        expect_gear_addr = m_gear_index;
        expect_gear_data = {data, m_gear_low};
        m_gear_index = m_gear_index + 8'd1;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // cycle step: the bench acts on falling edges, the design samples on rising

  task automatic check_outputs();
    if (reg_enable !== m_enable)
      fail($sformatf("reg_enable %0b, expected %0b", reg_enable, m_enable));
    if (reg_min_size !== m_min || reg_avg_size !== m_avg || reg_max_size !== m_max)
      fail($sformatf(
           "sizes %0d/%0d/%0d, expected %0d/%0d/%0d",
           reg_min_size,
           reg_avg_size,
           reg_max_size,
           m_min,
           m_avg,
           m_max
           ));
    if (reg_mask_strict !== m_strict || reg_mask_loose !== m_loose)
      fail("mask outputs differ from the model");
    if (reg_index_base !== m_base)
      fail($sformatf("reg_index_base %h, expected %h", reg_index_base, m_base));
    if (reg_bucket_bits !== m_buckets || reg_chain_limit !== m_chain)
      fail("BUCKETS or CHAIN_LIMIT output differs from the model");

    if (reg_gear_we !== expect_gear)
      fail($sformatf("reg_gear_we %0b, expected %0b", reg_gear_we, expect_gear));
    if (expect_gear && (reg_gear_addr !== expect_gear_addr || reg_gear_wdata !== expect_gear_data))
      fail($sformatf(
           "Gear write %0d=%h, expected %0d=%h",
           reg_gear_addr,
           reg_gear_wdata,
           expect_gear_addr,
           expect_gear_data
           ));
    if (reg_locator_we !== expect_locator)
      fail($sformatf("reg_locator_we %0b, expected %0b", reg_locator_we, expect_locator));
    if (expect_locator && reg_locator_wdata !== expect_locator_data)
      fail($sformatf("locator write %h, expected %h", reg_locator_wdata, expect_locator_data));
    if (reg_free_push !== expect_free)
      fail($sformatf("reg_free_push %0b, expected %0b", reg_free_push, expect_free));
    if (expect_free && reg_free_addr !== expect_free_addr)
      fail($sformatf("free push %h, expected %h", reg_free_addr, expect_free_addr));
    if (reg_abort_valid !== expect_abort || (expect_abort && reg_abort_mask !== expect_abort_mask))
      fail($sformatf(
           "abort pulse %0b/%h, expected %0b/%h",
           reg_abort_valid,
           reg_abort_mask,
           expect_abort,
           expect_abort_mask
           ));
    if (reg_release_valid !== expect_release || (expect_release && reg_release_mask !== expect_release_mask))
      fail($sformatf(
           "release pulse %0b/%h, expected %0b/%h",
           reg_release_valid,
           reg_release_mask,
           expect_release,
           expect_release_mask
           ));
    pulses_seen += int'(expect_gear) + int'(expect_locator) + int'(expect_free) + int'(expect_abort) + int'(expect_release);
    expect_gear = 1'b0;
    expect_locator = 1'b0;
    expect_free = 1'b0;
    expect_abort = 1'b0;
    expect_release = 1'b0;

    if (irq !== irq_expect) fail($sformatf("irq %0b, expected %0b", irq, irq_expect));
  endtask

  // One cycle of bench work. The bench acts on falling edges and the design
  // samples on rising ones, so what is driven here lands on the next edge.
  task automatic cycle_work();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");

    if (!rst_n) begin
      model_reset();
      since_reset = 0;
      if (pready !== 1'b0 || irq !== 1'b0) fail("pready or irq high in reset");
      check_outputs();
    end else begin
      // what the last rising edge did
      m_count[0] += 64'(drive_bytes);
      for (int n = 1; n < NUM_COUNTERS; n++) m_count[n] += 64'(drive_events[n]);
      if (drive_events[10]) m_abort_pending[drive_abort_stream]--;
      m_irq_status |= drive_irq;
      seen_idle = blk_idle;
      seen_open = ing_open;
      seen_drop = ing_drop;
      check_outputs();
      if (since_reset > 0 && pready !== 1'b1) fail("pready low outside reset");
      since_reset++;
      irq_expect = (m_irq_status & m_irq_enable) != 3'd0;
    end

    // events for the next edge
    drive_bytes  = 4'($urandom_range(0, 99) < event_percent ? $urandom_range(0, 8) : 0);
    drive_events = '0;
    for (int n = 1; n < NUM_COUNTERS; n++) drive_events[n] = $urandom_range(0, 99) < event_percent;
    // an ABORT record only leaves for a stream that has one outstanding
    if (drive_events[10]) begin
      int waiting[$];
      foreach (m_abort_pending[n]) if (m_abort_pending[n] > 0) waiting.push_back(n);
      if (waiting.size() == 0) drive_events[10] = 1'b0;
      else drive_abort_stream = 4'(waiting[$urandom_range(0, waiting.size() - 1)]);
    end
    drive_irq = '0;
    for (int b = 0; b < 3; b++) drive_irq[b] = $urandom_range(0, 999) < irq_percent;
    // FREE_EMPTY counts and sets its status bit from one event
    drive_irq[2] = drive_events[11];
    if (!rst_n) begin
      drive_bytes = '0;
      drive_events = '0;
      drive_irq = '0;
    end
    if ($urandom_range(0, 99) < status_percent) begin
      blk_idle = $urandom_range(0, 3) != 0;
      ing_open = $urandom_range(0, 2) == 0 ? 16'($urandom) : 16'd0;
      ing_drop = 16'($urandom);
    end
    insert_pulse = $urandom_range(0, 99) < index_percent;
    pop_pulse = $urandom_range(0, 99) < index_percent;

    // a release asked for lands together with the next setup
    if (!rst_n && release_asked) begin
      rst_n = 1'b1;
      release_asked = 1'b0;
    end

    // APB master
    case (apb_state)
      APB_ACCESS: begin
        // the previous transfer ended on the last edge
        psel = 1'b0;
        penable = 1'b0;
        apb_state = APB_IDLE;
      end
      APB_SETUP: begin
        penable   = 1'b1;
        apb_state = APB_ACCESS;
        if (current.reset_in_access) begin
          rst_n = 1'b0;
          psel = 1'b0;
          penable = 1'b0;
          apb_state = APB_IDLE;
          done_count++;
        end else begin
          for (int b = 0; b < 3; b++) begin
            if (current.irq_with_access[b]) begin
              drive_irq[b] = 1'b1;
              if (b == 2) drive_events[11] = 1'b1;
            end
          end
          if (current.abort_with_access) begin
            drive_events[10]   = 1'b1;
            drive_abort_stream = current.abort_stream;
          end
        end
      end
      default: ;
    endcase
    if (apb_state == APB_IDLE && requests.size() > 0 && (rst_n || release_asked)) begin
      current = requests.pop_front();
      paddr = current.addr;
      pwrite = current.write;
      pwdata = current.write ? current.data : 32'($urandom);
      pstrb = current.write ? current.strb : 4'h0;
      pprot = 3'($urandom);
      psel = 1'b1;
      penable = 1'b0;
      apb_state = APB_SETUP;
    end

    ing_cnt_bytes = drive_bytes;
    events = drive_events;
    abort_event_stream = drive_abort_stream;
    index_error_event = drive_irq[0];
    chain_error_event = drive_irq[1];

    // sample the access phase once the inputs have settled
    if (apb_state == APB_ACCESS) begin
      #1;
      check_access();
    end
  endtask

  task automatic check_access();
    bit expect_err;
    bit [31:0] expect_data;
    if (pready !== 1'b1) fail("wait state in an access phase");
    predict(current.write, current.addr, current.data, current.strb, expect_err, expect_data);
    if (pslverr !== expect_err)
      fail($sformatf(
           "%s 0x%03h data %h strb %h: pslverr %0b, expected %0b",
           current.write ? "write" : "read",
           current.addr,
           current.data,
           current.strb,
           pslverr,
           expect_err
           ));
    if (!current.write && prdata !== expect_data)
      fail($sformatf("read 0x%03h: %h, expected %h", current.addr, prdata, expect_data));
    last_err   = pslverr;
    last_rdata = prdata;
    accesses++;
    errors_seen += int'(expect_err);
    done_count++;
  endtask

  initial begin : engine
    forever begin
      cycle_work();
      ->tick_event;
    end
  end

  task automatic tick(input int count);
    repeat (count) @(tick_event);
  endtask

  // One APB transfer, checked against the model by the engine.
  task automatic apb_full(input bit write, input logic [11:0] addr, input bit [31:0] data,
                          input bit [3:0] strb, input bit [2:0] irq_with_access,
                          input bit reset_in_access, output bit err, output bit [31:0] rdata);
    request_t request;
    int id;
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.irq_with_access = irq_with_access;
    request.reset_in_access = reset_in_access;
    request.abort_with_access = 1'b0;
    request.abort_stream = '0;
    issued_count++;
    id = issued_count;
    requests.push_back(request);
    wait (done_count >= id);
    err   = last_err;
    rdata = last_rdata;
  endtask

  // An ABORT write with an ABORT record of the given stream leaving in its
  // access phase.
  task automatic apb_abort_event(input bit [31:0] data, input bit [3:0] stream, output bit err);
    request_t request;
    int id;
    request.write = 1'b1;
    request.addr = A_ABORT;
    request.data = data;
    request.strb = 4'hF;
    request.irq_with_access = '0;
    request.reset_in_access = 1'b0;
    request.abort_with_access = 1'b1;
    request.abort_stream = stream;
    issued_count++;
    id = issued_count;
    requests.push_back(request);
    wait (done_count >= id);
    err = last_err;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input bit [31:0] data,
                     input bit [3:0] strb, output bit err, output bit [31:0] rdata);
    apb_full(write, addr, data, strb, 3'd0, 1'b0, err, rdata);
  endtask

  task automatic wr(input logic [11:0] addr, input bit [31:0] data);
    bit err;
    bit [31:0] rdata;
    apb(1'b1, addr, data, 4'hF, err, rdata);
  endtask

  task automatic wr_expect(input logic [11:0] addr, input bit [31:0] data, input bit want_err);
    bit err;
    bit [31:0] rdata;
    apb(1'b1, addr, data, 4'hF, err, rdata);
    if (err !== want_err) fail($sformatf("write 0x%03h=%h gave pslverr %0b", addr, data, err));
  endtask

  task automatic rd(input logic [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb(1'b0, addr, '0, 4'h0, err, rdata);
  endtask

  task automatic rd_expect(input logic [11:0] addr, input bit [31:0] want);
    bit [31:0] rdata;
    rd(addr, rdata);
    if (rdata !== want) fail($sformatf("read 0x%03h: %h, wanted %h", addr, rdata, want));
  endtask

  task automatic quiet();
    quiet_knobs();
    blk_idle = 1'b1;
    ing_open = '0;
    tick(3);
  endtask

  // Holds reset for some cycles; the release comes with the next transfer.
  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    tick(cycles);
    release_asked = 1'b1;
  endtask

  function automatic logic [11:0] mapped_address(input int pick);
    logic [11:0] list[NUM_MAPPED] = '{
        A_ID,
        A_CTRL,
        A_STATUS,
        A_DROP,
        A_ABORT,
        A_RELEASE,
        A_IRQ_STATUS,
        A_IRQ_ENABLE,
        A_MIN,
        A_AVG,
        A_MAX,
        A_STRICT_LO,
        A_STRICT_HI,
        A_LOOSE_LO,
        A_LOOSE_HI,
        A_BASE_LO,
        A_BASE_HI,
        A_BUCKETS,
        A_CHAIN,
        A_LOC_LO,
        A_LOC_HI,
        A_FREE_LO,
        A_FREE_HI,
        A_FREE_LEVEL,
        A_GEAR_INDEX,
        A_GEAR_LO,
        A_GEAR_HI,
        A_ABORT_FULL
    };
    return list[pick%NUM_MAPPED];
  endfunction

  // ---------------------------------------------------------------------------
  // tests

  task automatic test_reset_values();
    bit [31:0] value;
    // every register read once straight after reset
    rd_expect(A_ID, GEAR ? 32'h5344_1001 : 32'h5344_1000);
    rd_expect(A_CTRL, 32'd0);
    rd_expect(A_STATUS, 32'h0000_0001);
    rd_expect(A_IRQ_STATUS, 32'd0);
    rd_expect(A_IRQ_ENABLE, 32'd0);
    rd_expect(A_MIN, 32'd2048);
    rd_expect(A_AVG, 32'd8192);
    rd_expect(A_MAX, 32'd65536);
    rd_expect(A_STRICT_LO, 32'h0000_0000);
    rd_expect(A_STRICT_HI, 32'h7FFF_0000);
    rd_expect(A_LOOSE_LO, 32'h0000_0000);
    rd_expect(A_LOOSE_HI, 32'h7FF0_0000);
    rd_expect(A_BASE_LO, 32'd0);
    rd_expect(A_BASE_HI, 32'd0);
    rd_expect(A_BUCKETS, 32'd10);
    rd_expect(A_CHAIN, 32'd8);
    rd_expect(A_LOC_LO, 32'd0);
    rd_expect(A_LOC_HI, 32'd0);
    rd_expect(A_FREE_LEVEL, 32'd0);
    rd_expect(A_ABORT_FULL, 32'd0);
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      rd_expect(A_COUNTER + 12'(8 * n), 32'd0);
      rd_expect(A_COUNTER + 12'(8 * n + 4), 32'd0);
    end
    if (GEAR) rd_expect(A_GEAR_INDEX, 32'd0);
    else rd(A_GEAR_INDEX, value);
  endtask

  task automatic test_config_access();
    // in-range values read back and reach the outputs
    for (int i = 0; i < 20; i++) begin
      wr(A_MIN, $urandom_range(2048, 65536));
      wr(A_AVG, $urandom_range(2048, 65536));
      wr(A_MAX, $urandom_range(2048, 65536));
      wr(A_STRICT_LO, $urandom);
      wr(A_STRICT_HI, $urandom);
      wr(A_LOOSE_LO, $urandom);
      wr(A_LOOSE_HI, $urandom);
      wr(A_BASE_LO, $urandom & 32'hFFFF_FF80);
      wr(A_BASE_HI, $urandom & 32'h0000_FFFF);
      wr(A_BUCKETS, $urandom_range(0, 32));
      wr(A_CHAIN, $urandom_range(1, 255));
      for (int a = 0; a < NUM_MAPPED; a++) begin
        bit [31:0] value;
        if (mapped_address(
                a
            ) != A_ABORT && mapped_address(
                a
            ) != A_RELEASE && mapped_address(
                a
            ) != A_FREE_LO && mapped_address(
                a
            ) != A_FREE_HI && mapped_address(
                a
            ) != A_GEAR_LO && mapped_address(
                a
            ) != A_GEAR_HI)
          rd(mapped_address(a), value);
      end
    end
  endtask

  task automatic test_ranges();
    // each range limit and its neighbours
    logic [11:0] sizes[3] = '{A_MIN, A_AVG, A_MAX};
    foreach (sizes[i]) begin
      wr_expect(sizes[i], 32'd2047, 1'b1);
      wr_expect(sizes[i], 32'd0, 1'b1);
      wr_expect(sizes[i], 32'd65537, 1'b1);
      wr_expect(sizes[i], 32'hFFFF_FFFF, 1'b1);
      wr_expect(sizes[i], 32'h0001_0800, 1'b1);
      wr_expect(sizes[i], 32'd2048, 1'b0);
      wr_expect(sizes[i], 32'd65536, 1'b0);
    end
    wr_expect(A_BASE_LO, 32'h0000_0040, 1'b1);
    wr_expect(A_BASE_LO, 32'h0000_0001, 1'b1);
    wr_expect(A_BASE_LO, 32'hFFFF_FF80, 1'b0);
    wr_expect(A_BASE_HI, 32'h0001_0000, 1'b1);
    wr_expect(A_BASE_HI, 32'h8000_0000, 1'b1);
    wr_expect(A_BASE_HI, 32'h0000_FFFF, 1'b0);
    wr_expect(A_BUCKETS, 32'd33, 1'b1);
    wr_expect(A_BUCKETS, 32'd64, 1'b1);
    wr_expect(A_BUCKETS, 32'h8000_0000, 1'b1);
    wr_expect(A_BUCKETS, 32'd32, 1'b0);
    wr_expect(A_BUCKETS, 32'd0, 1'b0);
    wr_expect(A_CHAIN, 32'd0, 1'b1);
    wr_expect(A_CHAIN, 32'd256, 1'b1);
    wr_expect(A_CHAIN, 32'd1, 1'b0);
    wr_expect(A_CHAIN, 32'd255, 1'b0);
    if (GEAR) begin
      wr_expect(A_GEAR_INDEX, 32'd256, 1'b1);
      wr_expect(A_GEAR_INDEX, 32'd255, 1'b0);
    end
  endtask

  task automatic test_errors();
    bit err;
    bit [31:0] rdata;
    logic [11:0] unmapped[] = '{
        12'h001,
        12'h002,
        12'h003,
        12'h02C,
        12'h068,
        12'h06C,
        12'h07C,
        12'h080,
        12'h0FC,
        12'h0FE,
        12'h101,
        12'h15F,
        12'h160,
        12'h164,
        12'h200,
        12'h800,
        12'hFFC
    };
    logic [11:0] read_only[] = '{
        A_ID,
        A_STATUS,
        A_DROP,
        A_FREE_LEVEL,
        A_ABORT_FULL,
        A_COUNTER,
        A_COUNTER + 12'h004,
        A_COUNTER + 12'h058,
        A_COUNTER + 12'h05C
    };
    logic [11:0] write_only[] = '{A_ABORT, A_RELEASE, A_FREE_LO, A_FREE_HI};

    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, 4'h0, err, rdata);
      if (!err || rdata != 0) fail($sformatf("read of unmapped 0x%03h accepted", unmapped[i]));
      apb(1'b1, unmapped[i], $urandom, 4'hF, err, rdata);
      if (!err) fail($sformatf("write of unmapped 0x%03h accepted", unmapped[i]));
    end
    foreach (read_only[i]) begin
      apb(1'b1, read_only[i], $urandom, 4'hF, err, rdata);
      if (!err) fail($sformatf("write of read-only 0x%03h accepted", read_only[i]));
    end
    foreach (write_only[i]) begin
      apb(1'b0, write_only[i], '0, 4'h0, err, rdata);
      if (!err) fail($sformatf("read of write-only 0x%03h accepted", write_only[i]));
    end

    // Gear window, unmapped in the Rabin build
    apb(1'b0, A_GEAR_LO, '0, 4'h0, err, rdata);
    if (!err) fail("read of GEAR_DATA_LO accepted");
    apb(1'b0, A_GEAR_HI, '0, 4'h0, err, rdata);
    if (!err) fail("read of GEAR_DATA_HI accepted");
    if (!GEAR) begin
      apb(1'b0, A_GEAR_INDEX, '0, 4'h0, err, rdata);
      if (!err) fail("GEAR_INDEX readable in the Rabin build");
      apb(1'b1, A_GEAR_INDEX, 32'd1, 4'hF, err, rdata);
      if (!err) fail("GEAR_INDEX writable in the Rabin build");
      apb(1'b1, A_GEAR_LO, 32'd1, 4'hF, err, rdata);
      if (!err) fail("GEAR_DATA_LO writable in the Rabin build");
      apb(1'b1, A_GEAR_HI, 32'd1, 4'hF, err, rdata);
      if (!err) fail("GEAR_DATA_HI writable in the Rabin build");
    end

    // partial strobes refused on every writable register
    for (int a = 0; a < NUM_MAPPED; a++) begin
      for (int s = 0; s < 15; s++) begin
        if ($urandom_range(0, 3) == 0) begin
          apb(1'b1, mapped_address(a), 32'd4096, 4'(s), err, rdata);
          if (!err) fail($sformatf("write 0x%03h with pstrb %h accepted", mapped_address(a), s));
        end
      end
    end
  endtask

  task automatic test_not_idle();
    logic [11:0] config_regs[] = '{
        A_MIN,
        A_AVG,
        A_MAX,
        A_STRICT_LO,
        A_STRICT_HI,
        A_LOOSE_LO,
        A_LOOSE_HI,
        A_BASE_LO,
        A_BASE_HI,
        A_BUCKETS,
        A_CHAIN,
        A_LOC_LO,
        A_LOC_HI,
        A_GEAR_INDEX,
        A_GEAR_LO,
        A_GEAR_HI
    };
    bit [31:0] legal[] = '{
        32'd4096,
        32'd4096,
        32'd8192,
        32'h1,
        32'h2,
        32'h3,
        32'h4,
        32'h80,
        32'h1,
        32'd12,
        32'd3,
        32'h5,
        32'h6,
        32'd7,
        32'h8,
        32'h9
    };
    // busy block
    blk_idle = 1'b0;
    tick(2);
    foreach (config_regs[i]) wr_expect(config_regs[i], legal[i], 1'b1);
    // a stream open while the rest is idle
    blk_idle = 1'b1;
    ing_open = 16'h0100;
    tick(2);
    foreach (config_regs[i]) wr_expect(config_regs[i], legal[i], 1'b1);
    ing_open = '0;
    tick(2);
    // enabled
    wr_expect(A_CTRL, 32'd1, 1'b0);
    foreach (config_regs[i]) wr_expect(config_regs[i], legal[i], 1'b1);
    // registers that work at any time still do
    wr_expect(A_IRQ_ENABLE, 32'd7, 1'b0);
    wr_expect(A_ABORT, 32'h0000_8001, 1'b0);
    wr_expect(A_RELEASE, 32'hFFFF_0002, 1'b0);
    wr_expect(A_ABORT, 32'h0000_0000, 1'b0);
    wr_expect(A_FREE_LO, 32'h0001_0080, 1'b0);
    wr_expect(A_FREE_HI, 32'h0000_0012, 1'b0);
    wr_expect(A_CTRL, 32'd0, 1'b0);
    tick(2);
    foreach (config_regs[i]) wr_expect(config_regs[i], legal[i], !GEAR && i >= 13);
  endtask

  task automatic test_enable_order();
    wr_expect(A_MIN, 32'd8192, 1'b0);
    wr_expect(A_AVG, 32'd4096, 1'b0);
    wr_expect(A_MAX, 32'd16384, 1'b0);
    wr_expect(A_CTRL, 32'd1, 1'b1);
    wr_expect(A_CTRL, 32'd0, 1'b0);
    wr_expect(A_AVG, 32'd8192, 1'b0);
    wr_expect(A_MAX, 32'd8191, 1'b0);
    wr_expect(A_CTRL, 32'd1, 1'b1);
    wr_expect(A_MAX, 32'd8192, 1'b0);
    wr_expect(A_CTRL, 32'hFFFF_FFFF, 1'b0);
    rd_expect(A_CTRL, 32'd1);
    wr_expect(A_CTRL, 32'd0, 1'b0);
  endtask

  task automatic test_irq();
    bit err;
    bit [31:0] rdata;
    wr(A_IRQ_ENABLE, 32'd0);
    wr(A_IRQ_STATUS, 32'd7);
    // each source sets its own bit, enable gates the line
    for (int b = 0; b < 3; b++) begin
      force_irq_event(b);
      tick(3);
      rd_expect(A_IRQ_STATUS, 32'(1 << b));
      if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
      wr(A_IRQ_ENABLE, 32'(1 << b));
      tick(2);
      if (irq !== 1'b1) fail($sformatf("irq low with status and enable bit %0d set", b));
      wr(A_IRQ_STATUS, 32'(1 << b));
      tick(2);
      if (irq !== 1'b0) fail("irq high after the clear");
      rd_expect(A_IRQ_STATUS, 32'd0);
    end

    // an event in the cycle of the clear leaves the bit set
    wr(A_IRQ_ENABLE, 32'd7);
    force_irq_event(0);
    tick(3);
    apb_full(1'b1, A_IRQ_STATUS, 32'd1, 4'hF, 3'b001, 1'b0, err, rdata);
    if (err) fail("IRQ_STATUS write refused");
    tick(3);
    rd_expect(A_IRQ_STATUS, 32'd1);
    if (irq !== 1'b1) fail("irq dropped by a clear that met a new event");
    wr(A_IRQ_STATUS, 32'd7);
    wr(A_IRQ_ENABLE, 32'd0);
  endtask

  // Raises one interrupt source for the coming edge.
  task automatic force_irq_event(input int bit_index);
    if (bit_index == 0) index_error_event = 1'b1;
    if (bit_index == 1) chain_error_event = 1'b1;
    if (bit_index == 2) events[11] = 1'b1;
    drive_irq[bit_index] = 1'b1;
    if (bit_index == 2) drive_events[11] = 1'b1;
  endtask

  task automatic read_counters();
    bit [31:0] low;
    bit [31:0] high;
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      rd(A_COUNTER + 12'(8 * n), low);
      rd(A_COUNTER + 12'(8 * n + 4), high);
    end
  endtask

  task automatic test_counters();
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] other;
    // random events, every counter read mid-traffic
    event_percent = 40;
    tick(500);
    read_counters();
    tick(300);
    read_counters();

    // push two low words close to the wrap so the high words move
    quiet();
    dut.g_counter[0].u_counter.low_q = 32'hFFFF_FF00;
    m_count[0] = {m_count[0][63:32], 32'hFFFF_FF00};
    dut.g_counter[6].u_counter.low_q = 32'hFFFF_FFF8;
    m_count[6] = {m_count[6][63:32], 32'hFFFF_FFF8};
    event_percent = 60;
    tick(200);
    read_counters();
    if (m_count[0][63:32] == 0 || m_count[6][63:32] == 0) fail("counter wrap not reached");

    // HI returns what LO captured, also after more events and for another counter
    rd(A_COUNTER, low);
    tick(1);
    dut.g_counter[0].u_counter.high_q = dut.g_counter[0].u_counter.high_q + 32'd5;
    m_count[0][63:32] += 32'd5;
    tick(20);
    rd(A_COUNTER + 12'h034, other);
    rd(A_COUNTER + 12'h004, high);
    if (high == m_count[0][63:32]) fail("HI returned the live word instead of the captured one");
    read_counters();
    event_percent = 0;
  endtask

  task automatic test_gear();
    bit [63:0] words[10];
    if (!GEAR) return;
    wr(A_GEAR_INDEX, 32'd250);
    rd_expect(A_GEAR_INDEX, 32'd250);
    foreach (words[i]) begin
      words[i] = {$urandom, $urandom};
      wr(A_GEAR_LO, words[i][31:0]);
      wr(A_GEAR_HI, words[i][63:32]);
    end
    rd_expect(A_GEAR_INDEX, 32'd4);
    // HI alone reuses the held low word
    wr(A_GEAR_HI, 32'h1234_5678);
    rd_expect(A_GEAR_INDEX, 32'd5);
    wr(A_GEAR_INDEX, 32'd0);
  endtask

  task automatic test_free_push();
    bit err;
    bit [31:0] rdata;
    index_percent = 0;
    tick(2);
    // bad addresses
    wr_expect(A_FREE_LO, 32'h0000_1041, 1'b0);
    wr_expect(A_FREE_HI, 32'h0000_0001, 1'b1);
    wr_expect(A_FREE_LO, 32'h0000_1080, 1'b0);
    wr_expect(A_FREE_HI, 32'h0001_0000, 1'b1);
    wr_expect(A_FREE_LO, 32'h0000_0000, 1'b0);
    wr_expect(A_FREE_HI, 32'h0000_0000, 1'b1);
    // fill to 32, then one more
    while (free_level_q < FREE_DEPTH) begin
      wr_expect(A_FREE_LO, ($urandom & 32'hFFFF_FF80) | 32'h0000_0080, 1'b0);
      wr_expect(A_FREE_HI, $urandom & 32'h0000_FFFF, 1'b0);
      tick(2);
    end
    rd_expect(A_FREE_LEVEL, 32'd32);
    wr_expect(A_FREE_HI, 32'h0000_0002, 1'b1);
    // back-to-back pushes as the list drains
    index_percent = 50;
    for (int i = 0; i < 60; i++) apb(1'b1, A_FREE_HI, $urandom & 32'h0000_FFFF, 4'hF, err, rdata);
    index_percent = 0;
  endtask

  task automatic test_locator();
    // each half replaces its own word
    wr(A_LOC_LO, 32'hDEAD_BEEF);
    wr(A_LOC_HI, 32'h0123_4567);
    rd_expect(A_LOC_LO, 32'hDEAD_BEEF);
    rd_expect(A_LOC_HI, 32'h0123_4567);
    wr(A_LOC_LO, 32'hFFFF_FFF0);
    // live value while inserts run
    index_percent = 50;
    for (int i = 0; i < 20; i++) begin
      bit [31:0] value;
      rd(A_LOC_LO, value);
      rd(A_LOC_HI, value);
    end
    index_percent = 0;
  endtask

  // ABORT writes against the ABORT records outstanding per stream
  task automatic test_abort_full();
    bit err;
    bit [31:0] rdata;
    quiet_knobs();
    tick(2);
    rd_expect(A_ABORT_FULL, 32'd0);

    // four on stream 0, then refusals that leave every stream alone
    for (int i = 0; i < ABORT_DEPTH; i++) wr_expect(A_ABORT, 32'h0000_0001, 1'b0);
    rd_expect(A_ABORT_FULL, 32'h0000_0001);
    wr_expect(A_ABORT, 32'h0000_0001, 1'b1);
    wr_expect(A_ABORT, 32'h0000_0001, 1'b1);
    wr_expect(A_ABORT, 32'h0000_FFFF, 1'b1);
    wr_expect(A_ABORT, 32'hFFFF_0001, 1'b1);
    rd_expect(A_ABORT_FULL, 32'h0000_0001);
    wr_expect(A_ABORT, 32'h0000_FFFE, 1'b0);
    wr_expect(A_ABORT, 32'h0000_0000, 1'b0);
    wr_expect(A_ABORT, 32'hFFFF_0000, 1'b0);
    wr_expect(A_RELEASE, 32'h0000_0001, 1'b0);
    wr_expect(A_FREE_LO, 32'h0000_0080, 1'b0);
    apb(1'b1, A_FREE_HI, 32'h0000_0001, 4'hF, err, rdata);

    // every stream full
    for (int i = 1; i < ABORT_DEPTH; i++) wr_expect(A_ABORT, 32'h0000_FFFE, 1'b0);
    rd_expect(A_ABORT_FULL, 32'h0000_FFFF);
    wr_expect(A_ABORT, 32'h0000_8000, 1'b1);

    // a record leaving in the access phase still counts
    apb_abort_event(32'h0000_0001, 4'd0, err);
    if (!err) fail("ABORT write accepted in the cycle its stream's record left");
    rd_expect(A_ABORT_FULL, 32'h0000_FFFE);
    wr_expect(A_ABORT, 32'h0000_0001, 1'b0);
    rd_expect(A_ABORT_FULL, 32'h0000_FFFF);
    apb_abort_event(32'h0000_0002, 4'd5, err);
    if (!err) fail("ABORT write of a full stream accepted while another stream's record left");
    wr_expect(A_ABORT, 32'h0000_0020, 1'b0);
    wr_expect(A_ABORT, 32'h0000_0020, 1'b1);

    // records leave, the streams reopen
    event_percent = 50;
    while (m_abort_pending.sum() != 0) tick(1);
    event_percent = 0;
    tick(2);
    rd_expect(A_ABORT_FULL, 32'd0);
    wr_expect(A_ABORT, 32'h0000_FFFF, 1'b0);
    rd_expect(A_ABORT_FULL, 32'd0);
  endtask

  task automatic test_random(input int count);
    bit err;
    bit [31:0] rdata;
    logic [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    event_percent = 20;
    irq_percent = 20;
    status_percent = 5;
    index_percent = 10;
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          0, 9
      ))
        0: addr = 12'($urandom) & 12'hFFC;
        1, 2: addr = A_COUNTER + 12'($urandom_range(0, 24) * 4);
        default: addr = mapped_address($urandom_range(0, NUM_MAPPED - 1));
      endcase
      if ($urandom_range(0, 19) == 0) addr = addr | 12'($urandom_range(1, 3));
      case ($urandom_range(
          0, 5
      ))
        0: data = $urandom;
        1: data = $urandom_range(0, 300);
        2: data = $urandom_range(2000, 70000);
        3: data = $urandom & 32'h0000_FF80;
        4: data = 32'($urandom_range(0, 1));
        default: data = $urandom_range(2048, 65536);
      endcase
      strb = $urandom_range(0, 9) == 0 ? 4'($urandom) : 4'hF;
      apb($urandom_range(0, 1), addr, data, strb, err, rdata);
      if ($urandom_range(0, 3) == 0) tick($urandom_range(1, 3));
      // leave enable now and then so configuration writes get through
      if ($urandom_range(0, 40) == 0) apb(1'b1, A_CTRL, 32'd0, 4'hF, err, rdata);
    end
    quiet();
  endtask

  task automatic test_reset_mid_traffic();
    bit err;
    bit [31:0] value;
    event_percent = 50;
    irq_percent   = 50;
    wr(A_IRQ_ENABLE, 32'd7);
    wr(A_CTRL, 32'd1);
    tick(30);
    // reset with an access in flight
    apb_full(1'b0, A_MIN, 32'd0, 4'h0, 3'd0, 1'b1, err, value);
    quiet_knobs();
    tick(5);
    release_asked = 1'b1;
    // access in the first cycle after release
    rd_expect(A_CTRL, 32'd0);
    rd_expect(A_IRQ_ENABLE, 32'd0);
    read_counters();
    rd(A_MIN, value);
    quiet();
    test_reset_values();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    quiet_knobs();
    do_reset(4);

    test_reset_values();
    test_config_access();
    test_ranges();
    test_errors();
    test_not_idle();
    test_enable_order();
    test_irq();
    test_counters();
    test_gear();
    test_free_push();
    test_locator();
    test_abort_full();
    test_random(3000);
    test_reset_mid_traffic();
    test_random(1000);

    if (accesses < 4000 || errors_seen < 200 || pulses_seen < 50)
      fail($sformatf(
           "too little checked: %0d accesses, %0d errors, %0d pulses",
           accesses,
           errors_seen,
           pulses_seen
           ));
    passed = 1'b1;
    $display("accesses %0d, refused %0d, pulses %0d, cycles %0d", accesses, errors_seen,
             pulses_seen, cycle);
    $display("SD_TEST_RESULT: PASS %s", TEST_NAME);
    $finish;
  end

  function automatic void quiet_knobs();
    event_percent = 0;
    irq_percent = 0;
    status_percent = 0;
    index_percent = 0;
  endfunction

endmodule
