// Unit testbench of the index engine

module tb_sd_index;

  `define SD_MODEL_TB_MEM
  `include "sd_model_dpi.svh"
  `include "sd_params.vh"

  localparam int PROBES = SD_PROBE_ENTRIES;
  localparam int WBS = SD_WB_ENTRIES;
  localparam int ENTRIES = SD_PROBE_ENTRIES + SD_WB_ENTRIES;

  localparam logic [2:0] RES_NEW = 3'd0;
  localparam logic [2:0] RES_DUPLICATE = 3'd1;
  localparam logic [2:0] RES_READ_ERROR = 3'd2;
  localparam logic [2:0] RES_WRITE_ERROR = 3'd3;
  localparam logic [2:0] RES_CHAIN_ERROR = 3'd4;
  localparam int MODEL_STALL = 5;

  localparam int STEP_INSERT = 0;
  localparam int STEP_BUCKET = 1;
  localparam int STEP_LINK = 2;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam longint unsigned POOL_BASE = 64'h0000_4000_0000;
  // The locator starts 256 inserts below a carry through every 16-bit
  // boundary of the counter.
  localparam longint unsigned LOCATOR_START = 64'h00FF_FFFF_FFFF_FF00;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // DUT ports
  logic         sha_dig_valid;
  logic [  5:0] sha_dig_tag;
  logic [255:0] sha_dig_data;
  logic         idx_dig_ready;
  logic         idx_res_valid;
  logic [  5:0] idx_res_tag;
  logic [  2:0] idx_res_result;
  logic [ 63:0] idx_res_locator;
  logic [ 47:0] m_axi_araddr;
  logic [  3:0] m_axi_arid;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [127:0] m_axi_rdata;
  logic [  3:0] m_axi_rid;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [ 47:0] m_axi_awaddr;
  logic [  3:0] m_axi_awid;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [ 47:0] reg_index_base;
  logic [  5:0] reg_bucket_bits;
  logic [  7:0] reg_chain_limit;
  logic         reg_locator_we;
  logic [ 63:0] reg_locator_wdata;
  logic [ 63:0] idx_locator_next;
  logic         reg_free_push;
  logic [ 47:0] reg_free_addr;
  logic         idx_free_full;
  logic [  5:0] idx_free_level;
  logic         idx_evt_probe;
  logic         idx_evt_merged;
  logic         idx_evt_read;
  logic         idx_evt_chain_read;
  logic         idx_evt_spill;
  logic         idx_evt_free_empty;
  logic         idx_evt_index_error;
  logic         idx_evt_chain_error;
  logic         idx_idle;

  sd_index dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .sha_dig_valid      (sha_dig_valid),
      .sha_dig_tag        (sha_dig_tag),
      .sha_dig_data       (sha_dig_data),
      .idx_dig_ready      (idx_dig_ready),
      .idx_res_valid      (idx_res_valid),
      .idx_res_tag        (idx_res_tag),
      .idx_res_result     (idx_res_result),
      .idx_res_locator    (idx_res_locator),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arid         (m_axi_arid),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .reg_index_base     (reg_index_base),
      .reg_bucket_bits    (reg_bucket_bits),
      .reg_chain_limit    (reg_chain_limit),
      .reg_locator_we     (reg_locator_we),
      .reg_locator_wdata  (reg_locator_wdata),
      .idx_locator_next   (idx_locator_next),
      .reg_free_push      (reg_free_push),
      .reg_free_addr      (reg_free_addr),
      .idx_free_full      (idx_free_full),
      .idx_free_level     (idx_free_level),
      .idx_evt_probe      (idx_evt_probe),
      .idx_evt_merged     (idx_evt_merged),
      .idx_evt_read       (idx_evt_read),
      .idx_evt_chain_read (idx_evt_chain_read),
      .idx_evt_spill      (idx_evt_spill),
      .idx_evt_free_empty (idx_evt_free_empty),
      .idx_evt_index_error(idx_evt_index_error),
      .idx_evt_chain_error(idx_evt_chain_error),
      .idx_idle           (idx_idle)
  );

  // test settings
  string           test_name;
  int              seed;
  longint unsigned cycle = 0;
  longint unsigned locator_start;
  longint unsigned watchdog;
  int              bucket_bits;
  int              chain_limit;
  longint unsigned index_base;
  int              read_latency_min;
  int              read_latency_max;
  int              write_latency_min;
  int              write_latency_max;
  int              arready_pct;
  int              awready_pct;
  int              wready_pct;
  int              rvalid_pct;
  int              bvalid_pct;
  int              digest_pct;
  int              interleave;
  int              error_read_pct;
  int              error_chain_pct;
  int              error_insert_pct;
  int              error_bucket_pct;
  int              error_link_pct;
  int              error_apply_pct;
  int              free_target;
  bit              read_gate;
  bit              response_gate;
  bit              digest_hold;
  bit              write_join;

  function automatic void fail(input string reason);
    $display("SD_TEST_RESULT: FAIL %s %s", test_name, reason);
    $fatal(1, "%s", reason);
  endfunction

  // memory image, 64-bit words at 8-byte addresses
  longint unsigned mem[longint unsigned];
  longint unsigned chain_home[longint unsigned];

  function automatic longint unsigned tb_mem_read64(input longint unsigned addr);
    longint unsigned a;
    a = addr & ~64'd7;
    return mem.exists(a) ? mem[a] : 64'd0;
  endfunction

  function automatic void image_write64(input longint unsigned addr, input longint unsigned value);
    mem[addr] = value;
    sd_model_mem_write64(addr, value);
  endfunction

  // digests
  function automatic logic [31:0] key_of(input logic [255:0] d);
    return {d[7:0], d[15:8], d[23:16], d[31:24]};
  endfunction

  function automatic longint unsigned home_of(input logic [255:0] d);
    longint unsigned prefix;
    prefix = {d[7:0], d[15:8], d[23:16], d[31:24], d[39:32], d[47:40], d[55:48], d[63:56]};
    if (bucket_bits == 0) return index_base;
    return index_base + ((prefix >> (64 - bucket_bits)) << 7);
  endfunction

  function automatic bit is_home(input longint unsigned addr);
    longint unsigned span;
    span = 64'd128 << bucket_bits;
    return addr >= index_base && addr < index_base + span;
  endfunction

  function automatic logic [255:0] random_digest();
    logic [255:0] d;
    for (int i = 0; i < 8; i++) d[i*32+:32] = $urandom();
    return d;
  endfunction

  // a random digest whose home bucket is the given index
  function automatic logic [255:0] digest_in(input longint unsigned index);
    logic [255:0] d;
    logic [ 31:0] key;
    d = random_digest();
    if (bucket_bits != 0) begin
      key = key_of(d);
      key = (key & (32'hFFFF_FFFF >> bucket_bits)) | 32'(index << (32 - bucket_bits));
      d[31:0] = {key[7:0], key[15:8], key[23:16], key[31:24]};
    end
    return d;
  endfunction

  function automatic string name_of(input logic [255:0] d);
    return $sformatf("%064h", d);
  endfunction

  // scoreboard state
  logic            [255:0] tag_digest        [64];
  bit                      tag_busy          [64];
  int                      free_tags         [ $];
  logic            [255:0] plan              [ $];
  longint unsigned         locator_of        [string];
  logic            [255:0] digest_named      [string];
  longint unsigned         locator_used      [longint unsigned];
  int                      accepted;
  int                      results;
  int                      count_new;
  int                      count_duplicate;
  int                      count_read_error;
  int                      count_write_error;
  int                      count_chain_error;
  int                      preloaded;
  int                      image_expected;

  // injected errors
  class WriteError;
    string digest;
    int    step;
    bit    applied;
    bit    replayed;
  endclass
  WriteError               write_error_of     [longint unsigned];
  int                      read_error_home    [longint unsigned];
  int                      injected_read;
  int                      injected_chain;
  int                      injected_insert;
  int                      injected_bucket;
  int                      injected_link;

  // new buckets seen, so a link can be traced to its digest
  logic            [255:0] bucket_digest      [longint unsigned];
  longint unsigned         bucket_locator     [longint unsigned];

  // event pulses
  int                      evt_probe;
  int                      evt_merged;
  int                      evt_read;
  int                      evt_chain_read;
  int                      evt_spill;
  int                      evt_free_empty;
  int                      evt_index_error;
  int                      evt_chain_error;
  int                      seen_reads;
  int                      seen_chain_reads;
  int                      seen_bucket_writes;

  // reads in flight, sampled while digests wait at the port
  int                      reads_open;
  int                      rlast_id;
  int                      reads_after_rlast;
  longint unsigned         backlog_cycles;
  longint unsigned         backlog_reads;
  longint unsigned         backlog_probes;
  longint unsigned         port_cycles;
  int                      wb_peak;

  // collision coverage from the table
  int                      hit_equal_probe;
  int                      hit_same_probe;
  int                      hit_equal_wb;
  int                      hit_same_wb;
  int                      hit_merge_handoff;
  int                      hit_follow_handoff;
  int                      hit_after_handoff;
  int                      hit_equal_ahead;
  int                      hit_same_ahead;

  // free buckets
  longint unsigned         pool_next;
  int                      push_wait;
  int                      pushes;

  // model replay of every posted result
  function automatic int model_probe(input logic [255:0] d, output longint unsigned loc);
    int code;
    code = sd_model_index_probe(d[63:0], d[127:64], d[191:128], d[255:192], loc);
    while (code == MODEL_STALL) begin
      // The model spills in retire order, after the design has taken its
      // bucket, so it may need a bucket of its own to go on.
      sd_model_audit_allow(pool_next);
      void'(sd_model_free_push(pool_next));
      pool_next += 128;
      code = sd_model_index_probe(d[63:0], d[127:64], d[191:128], d[255:192], loc);
    end
    return code;
  endfunction

  function automatic void check_result(input int tag, input logic [2:0] code,
                                       input longint unsigned loc);
    logic [255:0] d;
    string key;
    int expect_code;
    longint unsigned model_loc;

    if (!tag_busy[tag]) fail($sformatf("result for idle tag %0d", tag));
    d = tag_digest[tag];
    key = name_of(d);
    tag_busy[tag] = 1'b0;
    free_tags.push_back(tag);
    results++;

    case (code)
      RES_READ_ERROR: begin
        count_read_error++;
        if (!read_error_home.exists(home_of(d)))
          fail($sformatf("READ_ERROR for tag %0d without an injected read error on its chain", tag
               ));
        if (loc != 0) fail("READ_ERROR with a locator");
      end
      RES_WRITE_ERROR: begin
        count_write_error++;
        if (!write_error_of.exists(loc) || write_error_of[loc].digest != key)
          fail($sformatf("WRITE_ERROR for tag %0d with locator %0h not injected", tag, loc));
        if (!locator_used.exists(loc)) locator_used[loc] = 1;
        if (!write_error_of[loc].replayed && write_error_of[loc].applied &&
            write_error_of[loc].step != STEP_BUCKET) begin
          // the write landed, so the entry is in the image
          write_error_of[loc].replayed = 1'b1;
          if (model_probe(d, model_loc) != RES_NEW)
            fail("applied write error not an insert in the model");
          locator_of[key]   = loc;
          digest_named[key] = d;
          image_expected++;
        end
      end
      RES_NEW, RES_DUPLICATE, RES_CHAIN_ERROR: begin
        expect_code = model_probe(d, model_loc);
        if (int'(code) != expect_code)
          fail($sformatf(
               "tag %0d digest %s: result %0d, model %0d", tag, key.substr(0, 15), code, expect_code
               ));
        if (code == RES_NEW) begin
          count_new++;
          if (locator_used.exists(loc)) fail($sformatf("locator %0h used twice", loc));
          locator_used[loc] = 1;
          locator_of[key]   = loc;
          digest_named[key] = d;
          image_expected++;
        end else if (code == RES_DUPLICATE) begin
          count_duplicate++;
          if (!locator_of.exists(key) || locator_of[key] != loc)
            fail($sformatf("DUPLICATE tag %0d with locator %0h", tag, loc));
        end else begin
          count_chain_error++;
          if (loc != 0) fail("CHAIN_ERROR with a locator");
        end
      end
      default: fail($sformatf("result code %0d", code));
    endcase
  endfunction

  // bucket reads
  class ReadBurst;
    int                      id;
    longint unsigned         addr;
    int                      sent;
    longint unsigned         due;
    logic            [127:0] data [8];
    logic            [  1:0] resp [8];
  endclass

  // bucket writes
  class WriteBurst;
    int                      id;
    longint unsigned         addr;
    int                      beats;
    int                      got;
    longint unsigned         due;
    logic            [127:0] data  [8];
    logic            [ 15:0] strobe[8];
    logic            [  1:0] resp;
    bit                      apply;
  endclass

  // W beats taken before their AW, which AXI4 lets a slave do
  typedef struct {
    logic [127:0] data;
    logic [15:0]  strobe;
    logic         last;
  } WriteBeat;

  WriteBeat early_beats[$];
  ReadBurst reads[$];
  ReadBurst read_ready[$];
  WriteBurst write_ready[$];
  ReadBurst read_current;
  WriteBurst writes_open[$];
  WriteBurst writes_done[$];
  WriteBurst write_current;

  function automatic int latency(input int low, input int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  function automatic void take_read(input int id, input longint unsigned addr);
    ReadBurst r;
    bit error;
    r = new;
    r.id = id;
    r.addr = addr;
    r.sent = 0;
    r.due = cycle + longint'(latency(read_latency_min, read_latency_max));
    error = chance(is_home(addr) ? error_read_pct : error_chain_pct);
    for (int b = 0; b < 8; b++) begin
      r.data[b] = {tb_mem_read64(addr + 16 * b + 8), tb_mem_read64(addr + 16 * b)};
      r.resp[b] = OKAY;
    end
    if (error) begin
      longint unsigned home;
      r.resp[$urandom_range(7, 0)] = SLVERR;
      home = is_home(addr) ? addr : (chain_home.exists(addr) ? chain_home[addr] : addr);
      read_error_home[home] = 1;
      if (is_home(addr)) injected_read++;
      else injected_chain++;
    end
    seen_reads++;
    if (!is_home(addr)) seen_chain_reads++;
    reads.push_back(r);
  endfunction

  // classify a finished write burst and decide its response
  function automatic void finish_write(input WriteBurst w);
    int step;
    int slot;
    logic [255:0] d;
    longint unsigned loc;
    bit error;

    slot = -1;
    if (w.beats == 1) begin
      step = STEP_LINK;
    end else if (w.strobe[2] == 16'hFFFF && w.strobe[0] == 16'hFFFF) begin
      step = STEP_BUCKET;
    end else begin
      step = STEP_INSERT;
      for (int s = 0; s < 3; s++) if (w.strobe[2*s] == 16'hFFFF) slot = s;
    end

    // strobes exactly on what the write changes
    for (int b = 0; b < w.beats; b++) begin
      logic [15:0] expect_strobe;
      case (step)
        STEP_LINK:   expect_strobe = 16'hFF00;
        STEP_BUCKET: expect_strobe = 16'hFFFF;
        default: begin
          if (b < 6) expect_strobe = b / 2 == slot ? 16'hFFFF : 16'h0000;
          else if (b == 6) expect_strobe = slot == 0 ? 16'h00FF : (slot == 1 ? 16'hFF00 : 16'h0000);
          else expect_strobe = slot == 2 ? 16'hFFFF : 16'hFF00;
        end
      endcase
      if (w.strobe[b] != expect_strobe)
        fail($sformatf(
             "write to %0h beat %0d strobes %04h, expected %04h",
             w.addr,
             b,
             w.strobe[b],
             expect_strobe
             ));
    end
    if (step == STEP_LINK && (w.addr[6:0] != 7'd112 || w.data[0][65:64] != 2'd3))
      fail("link write shape");
    if (step == STEP_BUCKET && (w.data[2] != 0 || w.data[3] != 0 || w.data[4] != 0 ||
                                w.data[5] != 0 || w.data[6][127:64] != 0 || w.data[7][63:0] != 0 ||
                                w.data[7][127:64] != 64'd1))
      fail("new bucket not written whole");
    if (step == STEP_INSERT && w.data[7][127:64] != 64'(slot + 1)) fail("insert control word");

    case (step)
      STEP_BUCKET: begin
        d = {w.data[1], w.data[0]};
        loc = w.data[6][63:0];
        bucket_digest[w.addr] = d;
        bucket_locator[w.addr] = loc;
        seen_bucket_writes++;
      end
      STEP_LINK: begin
        longint unsigned next;
        next = {16'd0, w.data[0][111:71], 7'd0};
        d = bucket_digest.exists(next) ? bucket_digest[next] : '0;
        loc = bucket_locator.exists(next) ? bucket_locator[next] : 64'd0;
      end
      default: begin
        if (slot < 0) fail("insert write without a digest");
        d   = {w.data[2*slot+1], w.data[2*slot]};
        loc = slot == 2 ? w.data[7][63:0] : (slot == 1 ? w.data[6][127:64] : w.data[6][63:0]);
      end
    endcase

    case (step)
      STEP_BUCKET: error = chance(error_bucket_pct);
      STEP_LINK: error = chance(error_link_pct);
      default: error = chance(error_insert_pct);
    endcase
    w.resp  = error ? SLVERR : OKAY;
    w.apply = !error || chance(error_apply_pct);
    if (error) begin
      WriteError e;
      e = new;
      e.digest = name_of(d);
      e.step = step;
      e.applied = w.apply;
      e.replayed = 1'b0;
      write_error_of[loc] = e;
      case (step)
        STEP_BUCKET: injected_bucket++;
        STEP_LINK: injected_link++;
        default: injected_insert++;
      endcase
    end
    w.due = cycle + longint'(latency(write_latency_min, write_latency_max));
    writes_done.push_back(w);
  endfunction

  // Add one W beat to its burst and finish the burst at its last beat.
  function automatic bit take_beat(input WriteBurst w, input logic [127:0] data,
                                   input logic [15:0] strobe, input logic last);
    w.data[w.got]   = data;
    w.strobe[w.got] = strobe;
    w.got++;
    if (last != (w.got == w.beats)) fail("WLAST misplaced");
    if (w.got == w.beats) finish_write(w);
    return w.got == w.beats;
  endfunction

  // a write becomes visible when its response is sent
  function automatic void apply_write(input WriteBurst w);
    if (w.beats == 8 && !(w.strobe[0] == 16'hFFFF && w.strobe[2] == 16'hFFFF)) begin
      longint unsigned control;
      control = tb_mem_read64(w.addr + 120);
      if (w.data[7][65:64] != 2'(control[1:0] + 2'd1) || control[47:7] != 0)
        fail($sformatf(
             "insert into bucket %0h does not follow its control word %0h", w.addr, control));
    end
    for (int b = 0; b < w.beats; b++) begin
      for (int half = 0; half < 2; half++) begin
        longint unsigned a;
        longint unsigned word;
        a = w.addr + 16 * b + 8 * half;
        word = tb_mem_read64(a);
        for (int k = 0; k < 8; k++) begin
          if (w.strobe[b][8*half+k]) word[8*k+:8] = w.data[b][64*half+8*k+:8];
        end
        mem[a] = word;
      end
    end
    if (w.beats == 1) begin
      longint unsigned next;
      next = {16'd0, w.data[0][111:71], 7'd0};
      chain_home[next] = is_home(w.addr - 112) ?
          w.addr - 112 : (chain_home.exists(w.addr - 112) ? chain_home[w.addr-112] : 64'd0);
    end
  endfunction

  // next drive values
  logic         next_dig_valid;
  logic [  5:0] next_dig_tag;
  logic [255:0] next_dig_data;
  logic         next_rvalid;
  logic [127:0] next_rdata;
  logic [  3:0] next_rid;
  logic [  1:0] next_rresp;
  logic         next_rlast;
  logic         next_bvalid;
  logic [  3:0] next_bid;
  logic [  1:0] next_bresp;
  logic         next_push;
  logic [ 47:0] next_push_addr;
  logic         directed_valid;
  logic [255:0] directed_digest;

  int           since_reset;

  // write ready
  logic awready_offer;
  logic wready_offer;
  logic w_burst_taken;

  // In write_join mode the memory takes an AW only while W is presented too,
  // and W only for a burst whose AW it has taken. AXI4 allows such a slave, and
  // a master that holds W back until AWREADY hangs on it.
  assign m_axi_awready = awready_offer && (!write_join || m_axi_awvalid && m_axi_wvalid);
  assign m_axi_wready  = wready_offer && (!write_join || w_burst_taken);

  function automatic void send_digest(input logic [255:0] d);
    int tag;
    tag = free_tags.pop_front();
    tag_digest[tag] = d;
    next_dig_valid = 1'b1;
    next_dig_tag = 6'(tag);
    next_dig_data = d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sha_dig_valid <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
      awready_offer <= 1'b0;
      wready_offer  <= 1'b0;
      w_burst_taken <= 1'b0;
      reg_free_push <= 1'b0;
      since_reset = 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > watchdog) fail("watchdog");

      // nothing is in flight at reset
      if (since_reset < 2 && !idx_idle) fail("index not idle in or right after reset");
      if (since_reset < 2) since_reset++;

      // handshakes of the cycle that ends here
      if (sha_dig_valid && idx_dig_ready) begin
        if (tag_busy[sha_dig_tag]) fail("tag sent twice");
        tag_busy[sha_dig_tag] = 1'b1;
        accepted++;
      end
      if (idx_res_valid) check_result(int'(idx_res_tag), idx_res_result, idx_res_locator);
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arlen != 8'd7 || m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01)
          fail("read burst shape");
        take_read(int'(m_axi_arid), longint'(m_axi_araddr));
        reads_open++;
        if (int'(m_axi_arid) == rlast_id) reads_after_rlast++;
      end
      rlast_id = m_axi_rvalid && m_axi_rready && m_axi_rlast ? int'(m_axi_rid) : -1;
      if (m_axi_rvalid && m_axi_rready) begin
        read_current.sent++;
        if (m_axi_rlast) begin
          reads_open--;
          foreach (reads[i])
          if (reads[i] == read_current) begin
            reads.delete(i);
            break;
          end
          read_current = null;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        WriteBurst w;
        if (m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01) fail("write burst shape");
        w = new;
        w.id = int'(m_axi_awid);
        w.addr = longint'(m_axi_awaddr);
        w.beats = int'(m_axi_awlen) + 1;
        w.got = 0;
        while (early_beats.size() != 0 && w.got < w.beats) begin
          WriteBeat b;
          b = early_beats.pop_front();
          void'(take_beat(w, b.data, b.strobe, b.last));
        end
        if (w.got < w.beats) writes_open.push_back(w);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (writes_open.size() == 0) begin
          early_beats.push_back('{m_axi_wdata, m_axi_wstrb, m_axi_wlast});
        end else if (take_beat(writes_open[0], m_axi_wdata, m_axi_wstrb, m_axi_wlast)) begin
          void'(writes_open.pop_front());
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (write_current.resp == OKAY || write_current.apply) apply_write(write_current);
        foreach (writes_done[i])
        if (writes_done[i] == write_current) begin
          writes_done.delete(i);
          break;
        end
        write_current = null;
      end

      // counters
      evt_probe += int'(idx_evt_probe);
      evt_merged += int'(idx_evt_merged);
      evt_read += int'(idx_evt_read);
      evt_chain_read += int'(idx_evt_chain_read);
      evt_spill += int'(idx_evt_spill);
      evt_free_empty += int'(idx_evt_free_empty);
      evt_index_error += int'(idx_evt_index_error);
      evt_chain_error += int'(idx_evt_chain_error);
      // A read counts from its ARVALID through its RLAST, in the cycles when a
      // digest waits for its read at the port or in a probe that is ready to
      // read and not issued.
      if (sha_dig_valid && !idx_dig_ready || |(dut.probe_read_request & ~dut.read_issue)) begin
        backlog_cycles++;
        backlog_reads += longint'(reads_open) + longint'(m_axi_arvalid && !m_axi_arready) +
            longint'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      end
      if (sha_dig_valid && !idx_dig_ready) begin
        port_cycles++;
        backlog_probes += longint'(PROBES - $countones(dut.probe_free));
      end
      if (WBS - $countones(dut.wb_free) > wb_peak) wb_peak = WBS - $countones(dut.wb_free);
      if (dut.valid_b) begin
        logic [ENTRIES-1:0] retiring;
        logic [ENTRIES-1:0] wb_touched;
        retiring   = dut.entry_live & dut.entry_retire;
        wb_touched = (dut.equal_b | dut.same_b) >> PROBES;
        if (|(retiring[PROBES-1:0] & dut.equal_b[PROBES-1:0])) hit_equal_probe++;
        if (|(retiring[PROBES-1:0] & dut.same_b[PROBES-1:0] & ~dut.equal_b[PROBES-1:0]))
          hit_same_probe++;
        if (|((retiring & dut.equal_b) >> PROBES)) hit_equal_wb++;
        if (|((retiring & dut.same_b & ~dut.equal_b) >> PROBES)) hit_same_wb++;
        if (dut.handoff && |(dut.merge_into[PROBES-1:0] & dut.handoff_grant)) hit_merge_handoff++;
        if (dut.handoff && |(dut.follow_after[PROBES-1:0] & dut.handoff_grant))
          hit_follow_handoff++;
        if (dut.handoff_last_q && wb_touched[dut.handoff_last_wb_q]) hit_after_handoff++;
        if (dut.alloc_last_q && dut.ahead_equal_b) hit_equal_ahead++;
        if (dut.alloc_last_q && dut.ahead_same_b && !dut.ahead_equal_b) hit_same_ahead++;
      end

      // digests
      next_dig_valid = sha_dig_valid && !idx_dig_ready;
      next_dig_tag   = sha_dig_tag;
      next_dig_data  = sha_dig_data;
      if (!next_dig_valid && free_tags.size() != 0) begin
        if (directed_valid) begin
          send_digest(directed_digest);
          directed_valid = 1'b0;
        end else if (!digest_hold && plan.size() != 0 && chance(digest_pct)) begin
          send_digest(plan.pop_front());
        end
      end

      // read data
      next_rvalid = m_axi_rvalid && !m_axi_rready;
      next_rdata  = m_axi_rdata;
      next_rid    = m_axi_rid;
      next_rresp  = m_axi_rresp;
      next_rlast  = m_axi_rlast;
      if (!next_rvalid && chance(rvalid_pct)) begin
        ReadBurst pick;
        pick = null;
        read_ready.delete();
        foreach (reads[i]) begin
          if (reads[i].due <= cycle && !(read_gate && reads[i].sent == 7))
            read_ready.push_back(reads[i]);
        end
        if (!interleave && read_current != null) begin
          foreach (read_ready[i]) if (read_ready[i] == read_current) pick = read_current;
        end else if (read_ready.size() != 0) begin
          pick = read_ready[$urandom_range(read_ready.size()-1, 0)];
        end
        if (pick != null) begin
          read_current = pick;
          next_rvalid  = 1'b1;
          next_rid     = 4'(pick.id);
          next_rdata   = pick.data[pick.sent];
          next_rresp   = pick.resp[pick.sent];
          next_rlast   = pick.sent == 7;
        end
      end

      // write responses
      next_bvalid = m_axi_bvalid && !m_axi_bready;
      next_bid    = m_axi_bid;
      next_bresp  = m_axi_bresp;
      if (!next_bvalid && !response_gate && chance(bvalid_pct)) begin
        write_ready.delete();
        foreach (writes_done[i])
        if (writes_done[i].due <= cycle) write_ready.push_back(writes_done[i]);
        if (write_ready.size() != 0) begin
          write_current = write_ready[$urandom_range(write_ready.size()-1, 0)];
          next_bvalid = 1'b1;
          next_bid = 4'(write_current.id);
          next_bresp = write_current.resp;
        end
      end

      // free list
      next_push = 1'b0;
      next_push_addr = '0;
      if (push_wait > 0) begin
        push_wait--;
      end else if (int'(idx_free_level) < free_target && !idx_free_full) begin
        next_push = 1'b1;
        next_push_addr = 48'(pool_next);
        push_free(pool_next);
        pool_next += 128;
        push_wait = 1;
      end

      sha_dig_valid <= next_dig_valid;
      sha_dig_tag   <= next_dig_tag;
      sha_dig_data  <= next_dig_data;
      m_axi_rvalid  <= next_rvalid;
      m_axi_rdata   <= next_rdata;
      m_axi_rid     <= next_rid;
      m_axi_rresp   <= next_rresp;
      m_axi_rlast   <= next_rlast;
      m_axi_bvalid  <= next_bvalid;
      m_axi_bid     <= next_bid;
      m_axi_bresp   <= next_bresp;
      m_axi_arready <= chance(arready_pct);
      awready_offer <= chance(awready_pct);
      wready_offer  <= chance(wready_pct);
      w_burst_taken <= writes_open.size() != 0;
      reg_free_push <= next_push;
      reg_free_addr <= next_push_addr;
    end
  end

  function automatic void push_free(input longint unsigned addr);
    pushes++;
    sd_model_audit_allow(addr);
    if (sd_model_free_level() < 32) void'(sd_model_free_push(addr));
  endfunction

  // test flow helpers
  task automatic clock(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_defaults();
    bucket_bits       = 6;
    chain_limit       = 8;
    index_base        = 64'h0000_1000_0000;
    read_latency_min  = 10;
    read_latency_max  = 80;
    write_latency_min = 10;
    write_latency_max = 80;
    arready_pct       = 70;
    awready_pct       = 70;
    wready_pct        = 70;
    rvalid_pct        = 80;
    bvalid_pct        = 80;
    digest_pct        = 60;
    interleave        = 1;
    error_read_pct    = 0;
    error_chain_pct   = 0;
    error_insert_pct  = 0;
    error_bucket_pct  = 0;
    error_link_pct    = 0;
    error_apply_pct   = 50;
    free_target       = 24;
    read_gate         = 1'b0;
    response_gate     = 1'b0;
    digest_hold       = 1'b0;
    write_join        = 1'b0;
    directed_valid    = 1'b0;
    locator_start     = LOCATOR_START;
  endtask

  // reset the DUT and start a fresh index in the bench, the model and the DUT
  task automatic start_index(input int reset_cycles);
    rst_n = 1'b0;
    reg_locator_we = 1'b0;
    reg_free_push = 1'b0;
    sha_dig_valid = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    reg_index_base = 48'(index_base);
    reg_bucket_bits = 6'(bucket_bits);
    reg_chain_limit = 8'(chain_limit);
    mem.delete();
    chain_home.delete();
    bucket_digest.delete();
    bucket_locator.delete();
    locator_of.delete();
    locator_used.delete();
    write_error_of.delete();
    read_error_home.delete();
    reads.delete();
    writes_open.delete();
    early_beats.delete();
    writes_done.delete();
    read_current  = null;
    write_current = null;
    free_tags.delete();
    for (int t = 0; t < 64; t++) begin
      tag_busy[t] = 1'b0;
      free_tags.push_back(t);
    end
    reads_open = 0;
    preloaded = 0;
    image_expected = 0;
    pool_next = POOL_BASE;
    push_wait = 0;
    reset_counts();
    sd_model_reset(0);
    sd_model_index_config(index_base, bucket_bits, chain_limit, locator_start);
    clock(reset_cycles);
    rst_n = 1'b1;
    // the locator resets to zero, so a start of zero needs no write
    if (locator_start != 0) begin
      clock(2);
      reg_locator_wdata = locator_start;
      reg_locator_we = 1'b1;
      clock(1);
      reg_locator_we = 1'b0;
    end
  endtask

  function automatic void reset_counts();
    accepted = 0;
    results = 0;
    count_new = 0;
    count_duplicate = 0;
    count_read_error = 0;
    count_write_error = 0;
    count_chain_error = 0;
    injected_read = 0;
    injected_chain = 0;
    injected_insert = 0;
    injected_bucket = 0;
    injected_link = 0;
    evt_probe = 0;
    evt_merged = 0;
    evt_read = 0;
    evt_chain_read = 0;
    evt_spill = 0;
    evt_free_empty = 0;
    evt_index_error = 0;
    evt_chain_error = 0;
    seen_reads = 0;
    rlast_id = -1;
    reads_after_rlast = 0;
    seen_chain_reads = 0;
    seen_bucket_writes = 0;
    backlog_cycles = 0;
    backlog_reads = 0;
    backlog_probes = 0;
    port_cycles = 0;
    wb_peak = 0;
    pushes = 0;
    digest_named.delete();
  endfunction

  task automatic wait_settled();
    while (plan.size() != 0 || sha_dig_valid || directed_valid || free_tags.size() != 64 || !idx_idle)
      clock(1);
  endtask

  // store a digest in a bucket of the image and in the model
  task automatic preload_entry(input longint unsigned bucket, input int slot, input logic [255:0] d,
                               input longint unsigned loc);
    for (int w = 0; w < 4; w++) image_write64(bucket + 32 * slot + 8 * w, d[64*w+:64]);
    image_write64(bucket + 96 + 8 * slot, loc);
    locator_of[name_of(d)]   = loc;
    digest_named[name_of(d)] = d;
    preloaded++;
    image_expected++;
  endtask

  task automatic preload_control(input longint unsigned bucket, input int count,
                                 input longint unsigned next);
    image_write64(bucket + 120, (next & 64'h0000_FFFF_FFFF_FF80) | longint'(count));
  endtask

  // a chain of full buckets from the pool behind the given home bucket
  task automatic preload_chain(input longint unsigned home_index, input int buckets,
                               output logic [255:0] stored[$]);
    longint unsigned bucket;
    longint unsigned home;
    home   = index_base + home_index * 128;
    bucket = home;
    for (int b = 0; b < buckets; b++) begin
      longint unsigned next;
      next = b == buckets - 1 ? 64'd0 : pool_next;
      if (b != buckets - 1) begin
        sd_model_audit_allow(pool_next);
        chain_home[pool_next] = home;
        pool_next += 128;
      end
      for (int s = 0; s < 3; s++) begin
        logic [255:0] d;
        d = digest_in(home_index);
        preload_entry(bucket, s, d, 64'hAB00_0000_0000_0000 + longint'(preloaded));
        stored.push_back(d);
      end
      preload_control(bucket, 3, next);
      bucket = next;
    end
  endtask

  // end-of-test checks of the image, the locators and the counters
  task automatic final_checks(input int audit_limit);
    longint unsigned entries;
    int faults;
    longint unsigned found;
    longint unsigned assigned;

    wait_settled();
    clock(4);
    if (reads.size() != 0 || writes_done.size() != 0 || writes_open.size() != 0 ||
        early_beats.size() != 0)
      fail("memory transactions left over");

    sd_model_index_config(index_base, bucket_bits, audit_limit, locator_start);
    faults = sd_model_index_audit(entries);
    if (faults != 0) fail($sformatf("index image audit found %0d faults", faults));
    if (int'(entries) != image_expected)
      fail($sformatf("image holds %0d digests, expected %0d", entries, image_expected));
    foreach (locator_of[key]) begin
      logic [255:0] d;
      longint unsigned loc;
      d = digest_named[key];
      if (!sd_model_index_find(d[63:0], d[127:64], d[191:128], d[255:192], loc))
        fail($sformatf("digest %s missing from the image", key.substr(0, 15)));
      if (loc != locator_of[key])
        fail($sformatf("digest %s stored with locator %0h", key.substr(0, 15), loc));
    end

    assigned = idx_locator_next - locator_start;
    if (assigned != longint'(locator_used.size()))
      fail($sformatf("%0d locators assigned, %0d reported", assigned, locator_used.size()));
    foreach (locator_used[loc])
      if (loc < locator_start || loc >= idx_locator_next)
        fail($sformatf("locator %0h out of range", loc));

    if (evt_probe + evt_merged != accepted) fail("probe and merge events do not add up");
    if (evt_read != seen_reads)
      fail($sformatf("%0d read events for %0d reads", evt_read, seen_reads));
    if (evt_chain_read != seen_chain_reads) fail("chain read events");
    if (evt_spill != seen_bucket_writes) fail("spill events");
    if (evt_index_error != injected_read + injected_chain + injected_insert + injected_bucket + injected_link)
      fail($sformatf(
           "%0d index error events for %0d injected errors",
           evt_index_error,
           injected_read + injected_chain + injected_insert + injected_bucket + injected_link
           ));
    if ((evt_chain_error == 0) != (count_chain_error == 0)) fail("chain error events");
    if (results != accepted) fail("results missing");

    $display(
        "index: %0d digests, NEW %0d, DUPLICATE %0d, READ_ERROR %0d, WRITE_ERROR %0d, CHAIN_ERROR %0d",
        accepted, count_new, count_duplicate, count_read_error, count_write_error,
        count_chain_error);
    $display("index: %0d merged, %0d reads (%0d chain), %0d spills, %0d free-empty, %0d cycles",
             evt_merged, evt_read, evt_chain_read, evt_spill, evt_free_empty, cycle);
  endtask

  // CHAIN_LIMIT as the register file takes it. A value outside 1 to 255 is
  // refused with PSLVERR, so the limit in effect stays.
  function automatic void write_chain_limit(input int value);
    if (value >= 1 && value <= 255) chain_limit = value;
    else $display("index: CHAIN_LIMIT %0d refused, the limit stays at %0d", value, chain_limit);
  endfunction

  // Highest number of probes in READ, counted by the index checker. Above 16
  // a probe is still in READ after its ID has gone out again.
  function automatic int report_reading_peak();
    int peak;
    peak = dut.u_sd_index_checker.reading_peak;
    $display("index: at most %0d probes in READ, with %0d read IDs", peak, SD_READ_IDS);
    return peak;
  endfunction

  // tests
  task automatic test_random();
    logic [255:0] sent[$];
    int digests;
    int requested_limit;
    if (!$value$plusargs("digests=%d", digests)) digests = bucket_bits == 0 ? 200 : 3000;
    void'($value$plusargs("bucket_bits=%d", bucket_bits));
    if ($value$plusargs("chain_limit=%d", requested_limit)) write_chain_limit(requested_limit);
    start_index(5);
    for (int n = 0; n < digests; n++) begin
      if (sent.size() != 0 && chance(40)) plan.push_back(sent[$urandom_range(sent.size()-1, 0)]);
      else begin
        logic [255:0] d;
        d = random_digest();
        sent.push_back(d);
        plan.push_back(d);
      end
    end
    final_checks(chain_limit);
    void'(report_reading_peak());
  endtask

  task automatic test_merge();
    logic [255:0] pool[$];
    bucket_bits = 3;
    chain_limit = 255;
    digest_pct = 100;
    read_latency_min = 20;
    read_latency_max = 60;
    start_index(5);
    for (int n = 0; n < 12; n++) pool.push_back(random_digest());
    for (int n = 0; n < 1500; n++) begin
      if (chance(80)) plan.push_back(pool[$urandom_range(pool.size()-1, 0)]);
      else plan.push_back(random_digest());
    end
    final_checks(chain_limit);
    if (evt_merged < 500) fail($sformatf("only %0d merges", evt_merged));
  endtask

  task automatic test_chain();
    logic [255:0] stored[$];
    logic [255:0] sent  [$];
    bucket_bits = 2;
    chain_limit = 6;
    start_index(5);
    // home 0 holds a chain longer than the limit
    preload_chain(0, 8, stored);
    for (int n = 0; n < 800; n++) begin
      int pick;
      pick = int'($urandom_range(9, 0));
      if (pick < 2) plan.push_back(stored[$urandom_range(stored.size()-1, 0)]);
      else if (pick < 4 && sent.size() != 0) plan.push_back(sent[$urandom_range(sent.size()-1, 0)]);
      else begin
        logic [255:0] d;
        d = digest_in(longint'($urandom_range(3, 0)));
        sent.push_back(d);
        plan.push_back(d);
      end
    end
    final_checks(255);
    if (count_chain_error == 0 || evt_spill == 0 || evt_chain_read == 0)
      fail("chains not exercised");
  endtask

  task automatic test_free_empty();
    logic [255:0] stored[$];
    logic [255:0] spilling[$];
    int spills_waiting;
    bucket_bits = 4;
    free_target = 0;
    start_index(5);
    // five full home buckets, each one insert away from a spill
    for (int h = 1; h <= 5; h++) begin
      logic [255:0] chain[$];
      preload_chain(longint'(h), 1, chain);
      spilling.push_back(digest_in(longint'(h)));
    end
    foreach (spilling[i]) plan.push_back(spilling[i]);
    // hits and inserts in other buckets go on meanwhile
    for (int h = 8; h < 12; h++) begin
      logic [255:0] chain[$];
      preload_chain(longint'(h), 1, chain);
      foreach (chain[i]) stored.push_back(chain[i]);
    end
    for (int n = 0; n < 20; n++) plan.push_back(stored[$urandom_range(stored.size()-1, 0)]);
    for (int h = 12; h < 16; h++) begin
      plan.push_back(digest_in(longint'(h)));
      plan.push_back(digest_in(longint'(h)));
    end
    while (plan.size() != 0) clock(1);
    clock(1000);
    spills_waiting = 64 - free_tags.size();
    if (spills_waiting != 5) fail($sformatf("%0d digests waiting instead of 5", spills_waiting));
    if (evt_free_empty != 5)
      fail($sformatf("%0d free-empty events for 5 waiting spills", evt_free_empty));
    if (seen_bucket_writes != 0) fail("spill written without a free bucket");
    // one bucket at a time
    for (int k = 1; k <= 5; k++) begin
      free_target = 1;
      while (pushes < k) clock(1);
      free_target = 0;
      while (seen_bucket_writes < k || 64 - free_tags.size() != 5 - k) clock(1);
      clock(50);
      if (64 - free_tags.size() != 5 - k) fail("a spill went ahead without a bucket");
    end
    if (evt_free_empty != 5) fail("free-empty reported more than once per spill");
    final_checks(chain_limit);
  endtask

  task automatic test_errors();
    logic [255:0] sent[$];
    bucket_bits = 6;
    chain_limit = 12;
    error_read_pct = 3;
    error_chain_pct = 3;
    error_insert_pct = 4;
    error_bucket_pct = 8;
    error_link_pct = 8;
    start_index(5);
    for (int n = 0; n < 2500; n++) begin
      if (sent.size() != 0 && chance(35)) plan.push_back(sent[$urandom_range(sent.size()-1, 0)]);
      else begin
        logic [255:0] d;
        d = random_digest();
        sent.push_back(d);
        plan.push_back(d);
      end
    end
    final_checks(chain_limit);
    if (injected_read == 0 || injected_chain == 0 || injected_insert == 0 || injected_bucket == 0 ||
        injected_link == 0)
      fail($sformatf(
           "error steps not all hit: read %0d chain %0d insert %0d bucket %0d link %0d",
           injected_read,
           injected_chain,
           injected_insert,
           injected_bucket,
           injected_link
           ));
    $display("index: injected read %0d chain %0d insert %0d bucket %0d link %0d", injected_read,
             injected_chain, injected_insert, injected_bucket, injected_link);
  endtask

  // Release the held response of the single entry in flight `offset` cycles
  // after (or before, when negative) presenting the colliding digest.
  task automatic collide(input logic [255:0] colliding, input int offset, input bit on_write);
    if (offset < 0) begin
      directed_digest = colliding;
      directed_valid  = 1'b1;
      clock(-offset);
    end
    if (on_write) response_gate = 1'b0;
    else read_gate = 1'b0;
    if (offset >= 0) begin
      clock(offset);
      directed_digest = colliding;
      directed_valid  = 1'b1;
    end
    wait_settled();
  endtask

  task automatic hold_first(input logic [255:0] first, input bit on_write);
    if (on_write) response_gate = 1'b1;
    else read_gate = 1'b1;
    directed_digest = first;
    directed_valid  = 1'b1;
    clock(60);
  endtask

  task automatic test_collide();
    int home;
    bucket_bits = 8;
    read_latency_min = 4;
    read_latency_max = 4;
    write_latency_min = 4;
    write_latency_max = 4;
    arready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    rvalid_pct = 100;
    bvalid_pct = 100;
    interleave = 0;
    start_index(5);
    home = 1;
    for (int offset = -4; offset <= 4; offset++) begin
      for (int kind = 0; kind < 6; kind++) begin
        logic [255:0] first;
        logic [255:0] follower;
        logic [255:0] chain[$];
        first = digest_in(longint'(home));
        follower = digest_in(longint'(home));
        case (kind)
          // a hit retires the probe
          0, 1: begin
            preload_chain(longint'(home), 1, chain);
            first = chain[1];
            hold_first(first, 1'b0);
            collide(kind == 0 ? first : follower, offset, 1'b0);
          end
          // an insert retires the write-back entry
          2, 3: begin
            hold_first(first, 1'b1);
            collide(kind == 2 ? first : follower, offset, 1'b1);
          end
          // a miss hands the probe to a write-back entry
          default: begin
            hold_first(first, 1'b0);
            collide(kind == 4 ? first : follower, offset, 1'b0);
          end
        endcase
        home++;
      end
    end
    // the same with a waiter and a follower queued behind the held entry
    for (int offset = -4; offset <= 4; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [255:0] first;
        first = digest_in(longint'(home));
        hold_first(first, 1'b1);
        directed_digest = first;
        directed_valid  = 1'b1;
        clock(4);
        directed_digest = digest_in(longint'(home));
        directed_valid  = 1'b1;
        clock(4);
        collide(kind == 0 ? first : digest_in(longint'(home)), offset, 1'b1);
        home++;
      end
    end
    // equal and same-bucket digests back to back
    digest_pct = 100;
    for (int n = 0; n < 20; n++) begin
      logic [255:0] first;
      first = digest_in(longint'(home));
      plan.push_back(first);
      plan.push_back(first);
      plan.push_back(digest_in(longint'(home + 1)));
      plan.push_back(digest_in(longint'(home + 1)));
      home += 2;
    end
    wait_settled();
    final_checks(chain_limit);
    $display("index: collisions at retire: equal/probe %0d same/probe %0d equal/wb %0d same/wb %0d",
             hit_equal_probe, hit_same_probe, hit_equal_wb, hit_same_wb);
    $display(
        "index: at hand-off: merge %0d follow %0d, next cycle %0d; behind the digest ahead: equal %0d same %0d",
        hit_merge_handoff, hit_follow_handoff, hit_after_handoff, hit_equal_ahead, hit_same_ahead);
    if (hit_equal_probe == 0 || hit_same_probe == 0 || hit_equal_wb == 0 || hit_same_wb == 0)
      fail("a collision in the retire cycle was never produced");
    if (hit_merge_handoff == 0 || hit_follow_handoff == 0 || hit_after_handoff == 0 ||
        hit_equal_ahead == 0 || hit_same_ahead == 0)
      fail("a collision around a hand-off or an allocation was never produced");
  endtask

  task automatic test_inflight(input int default_hits);
    logic [255:0] stored[$];
    real mean;
    real busy;
    int hit_pct;
    int reading_peak;
    bucket_bits = 12;
    read_latency_min = 300;
    read_latency_max = 300;
    write_latency_min = 300;
    write_latency_max = 300;
    arready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    rvalid_pct = 100;
    bvalid_pct = 100;
    digest_pct = 100;
    start_index(5);
    // chains of two and three buckets in every eighth home bucket
    for (int h = 0; h < 4096; h += 8) begin
      logic [255:0] chain[$];
      preload_chain(longint'(h), 2 + (h / 8) % 2, chain);
      foreach (chain[i]) stored.push_back(chain[i]);
    end
    if (!$value$plusargs("hits=%d", hit_pct)) hit_pct = default_hits;
    if ($value$plusargs("write_latency=%d", write_latency_min))
      write_latency_max = write_latency_min;
    for (int n = 0; n < 1200; n++) begin
      if (chance(hit_pct)) plan.push_back(stored[$urandom_range(stored.size()-1, 0)]);
      else plan.push_back(random_digest());
    end
    final_checks(chain_limit);
    mean = real'(backlog_reads) / real'(backlog_cycles);
    busy = port_cycles > 0 ? real'(backlog_probes) / real'(port_cycles) : 0.0;
    $display(
        "index: %0d backlog cycles, mean probe entries busy %0.2f, mean reads in flight %0.1f (%0.3f), write-back entries busy at most %0d",
        backlog_cycles, busy, mean, mean, wb_peak);
    $display("index: %0d of %0d reads took their ID in the cycle after its RLAST", reads_after_rlast,
             seen_reads);
    reading_peak = report_reading_peak();
    if (backlog_cycles < 10000) fail("no backlog to measure");
    if (reads_after_rlast * 2 < seen_reads) fail("fewer than half of the reads reused an ID right after its RLAST");
    if (busy < real'(PROBES) - 0.1) fail($sformatf("mean probe entries busy %0.2f", busy));
    if ($sformatf("%0.1f", mean) != "16.0") fail($sformatf("mean reads in flight %0.3f, target 16", mean));
    if (hit_pct == 0 && wb_peak != WBS) fail("write-back entries never all busy");
    if (reading_peak <= SD_READ_IDS) fail("no probe in READ beyond the read IDs");
  endtask

  task automatic test_reset();
    logic [255:0] sent[$];
    bucket_bits = 4;
    start_index(5);
    for (int n = 0; n < 600; n++) plan.push_back(random_digest());
    clock(1500);
    if (results == 0 || plan.size() == 0) fail("reset not in mid-traffic");
    // reset in mid-traffic; the next digests wait at the port from the first
    // cycle after it, with the locator left at its reset value
    plan.delete();
    rst_n = 1'b0;
    clock(3);
    locator_start = 0;
    digest_pct = 100;
    for (int n = 0; n < 600; n++) begin
      if (sent.size() != 0 && chance(30)) plan.push_back(sent[$urandom_range(sent.size()-1, 0)]);
      else begin
        logic [255:0] d;
        d = random_digest();
        sent.push_back(d);
        plan.push_back(d);
      end
    end
    start_index(3);
    final_checks(chain_limit);
  endtask

  // Misses on an empty index, so every digest needs an insert and the full
  // homes spill, against the write_join memory.
  task automatic test_write_join();
    logic [255:0] sent[$];
    bucket_bits = 5;
    write_join  = 1'b1;
    start_index(5);
    for (int n = 0; n < 600; n++) begin
      if (sent.size() != 0 && chance(20)) plan.push_back(sent[$urandom_range(sent.size()-1, 0)]);
      else begin
        logic [255:0] d;
        d = random_digest();
        sent.push_back(d);
        plan.push_back(d);
      end
    end
    final_checks(chain_limit);
    if (count_new == 0 || evt_spill == 0) fail("inserts and spills not exercised");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "index_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_defaults();
    watchdog = 400000;
    // carries that stop at the second and the third 16-bit segment
    if (test_name == "index_errors") locator_start = 64'h0000_0000_0001_FF80;
    if (test_name == "index_collide") locator_start = 64'h0000_0000_FFFF_FFF0;
    case (test_name)
      "index_random": test_random();
      "index_one_bucket": begin
        // BUCKETS of 0 puts every digest into one chain
        bucket_bits = 0;
        test_random();
      end
      "index_merge": test_merge();
      "index_chain": test_chain();
      "index_free_empty": test_free_empty();
      "index_errors": test_errors();
      "index_collide": test_collide();
      "index_inflight": test_inflight(50);
      "index_inflight_miss": test_inflight(0);
      "index_reset": test_reset();
      "index_write_join": test_write_join();
      default: fail("unknown test");
    endcase
    $display("SD_TEST_RESULT: PASS %s", test_name);
    $finish;
  end

endmodule
