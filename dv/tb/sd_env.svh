// Bench environment: agents, configuration through APB and end checks

class sd_cfg;
  int              min_size = 2048;
  int              avg_size = 8192;
  int              max_size = 65536;
  longint unsigned mask_strict = 64'h7FFF_0000_0000_0000;
  longint unsigned mask_loose = 64'h7FF0_0000_0000_0000;
  longint unsigned index_base = 48'h0100_0000_0000;
  int              bucket_bits = 10;
  int              chain_limit = 8;
  longint unsigned locator_next = 64'h0000_1000_0000_0000;
  int              free_initial = SD_FREE_DEPTH;
  bit              free_refill = 1;
  bit              exact_index = 0;

  function void randomize_index();
    bucket_bits = $urandom_range(12, 4);
    index_base = {4'($urandom_range(14, 1)), 44'({$urandom, $urandom})} & ~48'h7F;
    locator_next = {$urandom, $urandom} >> 2;
  endfunction

  function string describe();
    return $sformatf("sizes %0d/%0d/%0d masks %016h/%016h base %012h buckets 2^%0d chain %0d locator %016h",
                     min_size, avg_size, max_size, mask_strict, mask_loose, index_base,
                     bucket_bits, chain_limit, locator_next);
  endfunction
endclass

class sd_env;
  sd_vif_t         vif;
  sd_apb_driver    apb;
  sd_scoreboard    sb;
  sd_axis_source   source;
  sd_record_sink   sink;
  sd_axi_memory    mem;
  sd_cfg           cfg;
  bit              gear_build;

  longint unsigned gear_table   [SD_GEAR_ENTRIES];
  longint unsigned next_free;
  longint          free_pushes;
  bit              free_lock;
  bit              irq_checks = 1;

  longint          watchdog_cycles = 100000;
  longint          cycle_limit = 20000000;

  function new(sd_vif_t vif);
    this.vif = vif;
`ifdef SD_BUILD_GEAR
    gear_build = 1;
`else
    gear_build = 0;
`endif
    apb = new(vif);
    sb = new();
    source = new(vif, sb);
    sink = new(vif, sb);
    mem = new(vif);
    mem_view = mem;
    cfg = new();
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", cycle_limit));
  endfunction

  function void start();
    apb.idle();
    fork
      source.run();
      sink.run();
      mem.run();
      watchdog();
      free_refill();
    join_none
  endfunction

  // Reset

  // The agents look at rst_n one time unit after each rising edge. Raising
  // it two units after the edge keeps even a one-cycle reset visible to them.
  task reset_block(int low_cycles);
    @(posedge vif.clk);
    #3;
    reset_enter();
    repeat (low_cycles) @(posedge vif.clk);
    #2;
    reset_leave();
  endtask

  // The two halves of reset_block, for tests that place the edges themselves
  function void reset_enter();
    vif.rst_n = 1'b0;
    for (int s = 0; s < SD_NUM_STREAMS; s++) source.flush(s);
    sb.reset_streams();
  endfunction

  function void reset_leave();
    vif.rst_n = 1'b1;
    mem.read_bursts = 0;
    mem.write_bursts = 0;
    mem.link_writes = 0;
    mem.read_errors = 0;
    mem.write_errors = 0;
    free_pushes = 0;
  endfunction

  // Configuration, as software does it

  task wait_idle(int limit = 20000);
    bit [31:0] status;
    longint start = vif.cycle;
    forever begin
      apb.read_ok(SD_REG_STATUS, status);
      if (status[SD_STATUS_IDLE]) break;
      if (vif.cycle - start > limit)
        fail($sformatf("STATUS.IDLE still clear after %0d cycles (STATUS %08h)%s", limit, status,
                       sb.pending_summary()));
      repeat (20) @(posedge vif.clk);
    end
  endtask

  task write_sizes(int min_size, int avg_size, int max_size);
    apb.write_ok(SD_REG_MIN_SIZE, min_size);
    apb.write_ok(SD_REG_AVG_SIZE, avg_size);
    apb.write_ok(SD_REG_MAX_SIZE, max_size);
  endtask

  task load_gear_table();
    for (int i = 0; i < SD_GEAR_ENTRIES; i++) gear_table[i] = random64();
    apb.write_ok(SD_REG_GEAR_INDEX, 0);
    for (int i = 0; i < SD_GEAR_ENTRIES; i++) begin
      apb.write_ok(SD_REG_GEAR_DATA_LO, gear_table[i][31:0]);
      apb.write_ok(SD_REG_GEAR_DATA_HI, gear_table[i][63:32]);
      sd_model_gear_write(i, gear_table[i]);
    end
  endtask

  task push_free(output bit refused);
    bit slverr;
    while (free_lock) @(posedge vif.clk);
    free_lock = 1;
    apb.write_ok(SD_REG_FREE_PUSH_LO, next_free[31:0]);
    apb.write(SD_REG_FREE_PUSH_HI, {16'h0, next_free[47:32]}, slverr);
    refused = slverr;
    if (!slverr) begin
      sd_model_audit_allow(next_free);
      sb.free_backlog.push_back(next_free);
      next_free += 128;
      free_pushes++;
    end
    free_lock = 0;
  endtask

  task setup_index();
    bit refused;
    apb.write64(SD_REG_INDEX_BASE_LO, cfg.index_base);
    apb.write_ok(SD_REG_BUCKETS, cfg.bucket_bits);
    apb.write_ok(SD_REG_CHAIN_LIMIT, cfg.chain_limit);
    apb.write64(SD_REG_LOCATOR_NEXT_LO, cfg.locator_next);
    mem.clear();
    sd_model_index_config(cfg.index_base, cfg.bucket_bits, cfg.chain_limit, cfg.locator_next);
    sb.index_reset(cfg.locator_next);
    sb.index_base = cfg.index_base;
    sb.bucket_bits = cfg.bucket_bits;
    sb.exact_index = cfg.exact_index;
    next_free = cfg.index_base + (longint'(1) << cfg.bucket_bits) * 128 + 128 * 64;
    free_pushes = 0;
    for (int i = 0; i < cfg.free_initial; i++) begin
      push_free(refused);
      if (refused) begin
        bit [31:0] level;
        apb.read_ok(SD_REG_FREE_LEVEL, level);
        fail($sformatf("FREE_PUSH of %012h refused with %0d addresses pushed, FREE_LEVEL %0d", next_free,
                       i, level));
      end
    end
  endtask

  // Full configuration after reset: chunker, Gear table, index, then ENABLE.
  task configure(sd_cfg c);
    bit [31:0] value;
    cfg = c;
    note(cfg.describe());
    apb.read_ok(SD_REG_ID, value);
    if (value != (SD_ID_VALUE | 32'(gear_build)))
      fail($sformatf("ID reads %08h, build %0d", value, gear_build));
    apb.write_ok(SD_REG_CTRL, 0);
    wait_idle();

    sd_model_reset(gear_build);
    write_sizes(cfg.min_size, cfg.avg_size, cfg.max_size);
    apb.write64(SD_REG_MASK_STRICT_LO, cfg.mask_strict);
    apb.write64(SD_REG_MASK_LOOSE_LO, cfg.mask_loose);
    sd_model_config(cfg.min_size, cfg.avg_size, cfg.max_size, cfg.mask_strict, cfg.mask_loose);
    if (gear_build) load_gear_table();
    else apb.write_refused(SD_REG_GEAR_INDEX, 0);

    setup_index();
    apb.write_ok(SD_REG_IRQ_ENABLE, 32'h7);
    apb.write_ok(SD_REG_CTRL, 32'h1);
    apb.read_ok(SD_REG_STATUS, value);
    if (!value[SD_STATUS_ENABLED]) fail($sformatf("STATUS.ENABLED clear after enable (%08h)", value));
    apb.write_refused(SD_REG_MIN_SIZE, cfg.min_size);
  endtask

  // New sizes or masks between runs, with the block idle.
  task reconfigure(int min_size, int avg_size, int max_size, longint unsigned mask_strict,
                   longint unsigned mask_loose);
    apb.write_ok(SD_REG_CTRL, 0);
    wait_idle();
    cfg.min_size = min_size;
    cfg.avg_size = avg_size;
    cfg.max_size = max_size;
    cfg.mask_strict = mask_strict;
    cfg.mask_loose = mask_loose;
    write_sizes(min_size, avg_size, max_size);
    apb.write64(SD_REG_MASK_STRICT_LO, mask_strict);
    apb.write64(SD_REG_MASK_LOOSE_LO, mask_loose);
    sd_model_config(min_size, avg_size, max_size, mask_strict, mask_loose);
    apb.write_ok(SD_REG_CTRL, 32'h1);
    note(cfg.describe());
  endtask

  // Background work

  task free_refill();
    bit [31:0] level;
    bit refused;
    forever begin
      repeat (256) @(posedge vif.clk);
      if (!cfg.free_refill || !vif.rst_n || free_lock || !source.enabled) continue;
      apb.read_ok(SD_REG_FREE_LEVEL, level);
      for (int i = int'(level); i < SD_FREE_DEPTH; i++) begin
        push_free(refused);
        if (refused) fail($sformatf("FREE_PUSH refused after FREE_LEVEL read %0d", level));
      end
    end
  endtask

  task watchdog();
    longint access_start = 0;
    longint quiet_since = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.cycle > cycle_limit) fail($sformatf("cycle limit of %0d reached", cycle_limit));
      if (vif.psel && vif.penable) begin
        if (access_start == 0) access_start = vif.cycle;
        else if (vif.cycle - access_start > 1000 && vif.rst_n) fail("APB access without PREADY for 1000 cycles");
      end else access_start = 0;
      if (source.busy() || !sb.drained()) begin
        longint last = source.last_accept_cycle > sink.last_beat_cycle ?
                       source.last_accept_cycle : sink.last_beat_cycle;
        if (quiet_since > last) last = quiet_since;
        if (vif.cycle - last > watchdog_cycles)
          fail($sformatf("no input or record progress for %0d cycles, %0d instances not all taken,%s",
                         watchdog_cycles, source.queued_instances() + source.presenting,
                         sb.pending_summary()));
      end else quiet_since = vif.cycle;
    end
  endtask

  // Waiting

  task wait_drained();
    while (source.busy() || !sb.drained()) @(posedge vif.clk);
  endtask

  task wait_stream_drained(int s);
    while (source.stream_busy(s) || sb.expected[s].size() > 0 || sb.abort_snapshot[s].size() > 0)
      @(posedge vif.clk);
  endtask

  // End checks

  longint unsigned counters[SD_NUM_COUNTERS];

  task check_counters();
    longint unsigned value[SD_NUM_COUNTERS];
    bit [31:0] word;
    longint unsigned locator;
    for (int n = 0; n < SD_NUM_COUNTERS; n++) apb.read_counter(n, value[n]);
    counters = value;
    note($sformatf("counters: bytes %0d chunks %0d new %0d dup %0d merged %0d probes %0d reads %0d chain %0d spills %0d errors %0d aborts %0d free_empty %0d",
                   value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7],
                   value[8], value[9], value[10], value[11]));
    if (value[SD_CNT_BYTES_IN] != sb.bytes_in)
      fail($sformatf("BYTES_IN %0d, bench counted %0d", value[SD_CNT_BYTES_IN], sb.bytes_in));
    if (value[SD_CNT_CHUNKS] != sb.chunk_records)
      fail($sformatf("CHUNKS %0d, records %0d", value[SD_CNT_CHUNKS], sb.chunk_records));
    if (value[SD_CNT_NEW] != sb.new_records)
      fail($sformatf("NEW %0d, records %0d", value[SD_CNT_NEW], sb.new_records));
    if (value[SD_CNT_DUPLICATE] != sb.duplicate_records)
      fail($sformatf("DUPLICATE %0d, records %0d", value[SD_CNT_DUPLICATE], sb.duplicate_records));
    if (value[SD_CNT_INDEX_ERRORS] != sb.error_records)
      fail($sformatf("INDEX_ERRORS %0d, records %0d", value[SD_CNT_INDEX_ERRORS], sb.error_records));
    if (value[SD_CNT_ABORTS] != sb.abort_records)
      fail($sformatf("ABORTS %0d, records %0d", value[SD_CNT_ABORTS], sb.abort_records));
    if (value[SD_CNT_PROBES] + value[SD_CNT_MERGED] != sb.chunk_records)
      fail($sformatf("PROBES %0d + MERGED %0d, chunk records %0d", value[SD_CNT_PROBES],
                     value[SD_CNT_MERGED], sb.chunk_records));
    if (value[SD_CNT_BUCKET_READS] != mem.read_bursts)
      fail($sformatf("BUCKET_READS %0d, memory saw %0d", value[SD_CNT_BUCKET_READS], mem.read_bursts));
    if (value[SD_CNT_CHAIN_READS] > value[SD_CNT_BUCKET_READS])
      fail("CHAIN_READS above BUCKET_READS");
    if (value[SD_CNT_SPILLS] != mem.link_writes && mem.write_errors == 0)
      fail($sformatf("SPILLS %0d, link writes %0d", value[SD_CNT_SPILLS], mem.link_writes));
    if (cfg.exact_index && value[SD_CNT_MERGED] == 0) begin
      if (value[SD_CNT_SPILLS] != sd_model_count(SD_CNT_SPILLS) ||
          value[SD_CNT_BUCKET_READS] != sd_model_count(SD_CNT_BUCKET_READS) ||
          value[SD_CNT_CHAIN_READS] != sd_model_count(SD_CNT_CHAIN_READS))
        fail($sformatf("index counters differ from the model: spills %0d/%0d reads %0d/%0d chain %0d/%0d",
                       value[SD_CNT_SPILLS], sd_model_count(SD_CNT_SPILLS),
                       value[SD_CNT_BUCKET_READS], sd_model_count(SD_CNT_BUCKET_READS),
                       value[SD_CNT_CHAIN_READS], sd_model_count(SD_CNT_CHAIN_READS)));
    end

    apb.read_ok(SD_REG_FREE_LEVEL, word);
    if (longint'(word) != free_pushes - longint'(value[SD_CNT_SPILLS]))
      fail($sformatf("FREE_LEVEL %0d, pushed %0d, spills %0d", word, free_pushes, value[SD_CNT_SPILLS]));
    apb.read64(SD_REG_LOCATOR_NEXT_LO, locator);
    if (locator != sb.locator_base + longint'(sb.locators_used))
      fail($sformatf("LOCATOR_NEXT %016h, expected %016h", locator,
                     sb.locator_base + longint'(sb.locators_used)));

    if (irq_checks) begin
      apb.read_ok(SD_REG_IRQ_STATUS, word);
      if (word[SD_IRQ_INDEX_ERROR] != (sb.read_error_records + sb.write_error_records > 0) ||
          word[SD_IRQ_CHAIN_ERROR] != (sb.chain_error_records > 0) ||
          word[SD_IRQ_FREE_EMPTY] != (value[SD_CNT_FREE_EMPTY] > 0))
        fail($sformatf("IRQ_STATUS %08h with %0d read, %0d write, %0d chain errors, FREE_EMPTY %0d",
                       word, sb.read_error_records, sb.write_error_records,
                       sb.chain_error_records, value[SD_CNT_FREE_EMPTY]));
      if (vif.irq != (word[2:0] != 0)) fail($sformatf("irq %0d with IRQ_STATUS %08h", vif.irq, word));
    end
  endtask

  // The index image in memory must be well formed and hold every clean NEW
  // digest with its locator.
  function void audit_index();
    longint unsigned entries;
    int faults;
    int expected_entries = 0;
    bit clean_run = mem.write_errors == 0;
    faults = sd_model_index_audit(entries);
    if (faults != 0) fail($sformatf("index audit found %0d faults", faults));
    foreach (sb.book[key]) begin
      sd_index_entry entry = sb.book[key];
      longint unsigned locator;
      if (entry.news + entry.write_errors > 0 || entry.preloaded) expected_entries++;
      if (entry.news > 0 && entry.write_errors == 0) begin
        if (!sd_model_index_find(entry.digest[63:0], entry.digest[127:64], entry.digest[191:128],
                                 entry.digest[255:192], locator))
          fail($sformatf("NEW digest %s not found in the index image", digest_text(entry.digest)));
        if (locator != entry.locator)
          fail($sformatf("digest %s stored with locator %016h, reported %016h", digest_text(entry.digest),
                         locator, entry.locator));
      end
    end
    if (clean_run && entries != longint'(expected_entries))
      fail($sformatf("index image holds %0d digests, %0d were inserted", entries, expected_entries));
    if (cfg.exact_index && clean_run && sb.reordered_locators == 0)
      foreach (mem.lines[line])
        for (int half = 0; half < 2; half++) begin
          longint unsigned addr = (line << 4) + 8 * half;
          if (mem.read64(addr) != sd_model_mem_read64(addr))
            fail($sformatf("memory at %012h holds %016h, model %016h", addr, mem.read64(addr),
                           sd_model_mem_read64(addr)));
        end
    note($sformatf("index image: %0d digests, %0d faults, %0d locators taken out of record order",
                   entries, faults, sb.reordered_locators));
  endfunction

  task end_checks();
    bit [31:0] status;
    wait_drained();
    for (int s = 0; s < SD_NUM_STREAMS; s++)
      if (sd_model_pending(s) != 0) fail($sformatf("model still holds records of stream %0d", s));
    wait_idle();
    repeat (200) @(posedge vif.clk);
    if (sink.beat_count != 0) fail("a partial record is left on the record port");
    apb.read_ok(SD_REG_STATUS, status);
    if (!status[SD_STATUS_IDLE] || status[31:16] != 0)
      fail($sformatf("STATUS %08h at the end", status));
    while (free_lock) @(posedge vif.clk);
    free_lock = 1;
    check_counters();
    sb.index_final_checks();
    audit_index();
    note($sformatf("records: %0d chunks (%0d new, %0d dup, %0d errors), %0d END, %0d ABORT, %0d cycles, up to %0d bucket reads in flight",
                   sb.chunk_records, sb.new_records, sb.duplicate_records, sb.error_records,
                   sb.end_records, sb.abort_records, vif.cycle, mem.max_reads_outstanding));
    note($sformatf("reasons: match %0d max %0d end %0d, cut lanes %0d %0d %0d %0d %0d %0d %0d %0d",
                   sb.reason_count[1], sb.reason_count[2], sb.reason_count[3], sb.cut_lane[0],
                   sb.cut_lane[1], sb.cut_lane[2], sb.cut_lane[3], sb.cut_lane[4], sb.cut_lane[5],
                   sb.cut_lane[6], sb.cut_lane[7]));
  endtask

  task finish();
    end_checks();
    end_test();
  endtask

  function void end_test();
    pass();
    $finish;
  endfunction
endclass
