// AXI4 memory for the index

typedef enum int {
  READY_PERCENT,
  READY_TOGGLE,
  READY_STRETCH
} sd_ready_mode_e;

typedef enum int {
  ERROR_BEAT_ALL = -1,
  ERROR_BEAT_EDGES = -2,
  ERROR_BEAT_ANY = -3
} sd_error_beat_e;

class sd_axi_burst;
  int              id;
  longint unsigned addr;
  int              len;
  int              beat;
  bit              error;
  longint          ready_cycle;
  int              number;
  int              error_beat = ERROR_BEAT_ALL;
  bit      [1:0]   resp = 2'b10;
  longint          present_cycle;
  bit      [127:0] data[$];
  bit      [15:0]  strobes[$];
  longint unsigned old_control;
endclass

class sd_axi_memory extends sd_mem_view;
  sd_vif_t            vif;

  bit      [127:0]    lines        [longint unsigned];

  // timing
  int                 read_latency_min = 20;
  int                 read_latency_max = 20;
  int                 write_latency_min = 10;
  int                 write_latency_max = 10;
  bit                 in_order = 1;
  bit                 interleave_reads = 0;
  int                 ar_ready_percent = 100;
  int                 aw_ready_percent = 100;
  int                 w_ready_percent = 100;
  int                 r_valid_percent = 100;
  int                 b_valid_percent = 100;

  // error injection
  int                 read_error_permille = 0;
  int                 write_error_permille = 0;
  int                 read_error_numbers  [$];
  int                 write_error_numbers [$];
  bit                 error_drops_write = 0;

  // Optional modes, all off by default: a ready pattern per channel (AR, AW,
  // W, and the valid of R and B), read beats of different IDs switched at every beat, a read error on
  // one beat of the burst, DECERR as well as SLVERR, W beats taken
  // before their AW, and AWREADY raised only while AWVALID and WVALID are
  // both high, as AXI4 lets a slave do.
  sd_ready_mode_e     ready_mode   [5] = '{default: READY_PERCENT};
  int                 stretch_low_max = 1000;
  int                 stretch_high_max = 30;
  bit                 interleave_switch = 0;
  bit                 w_before_aw = 0;
  bit                 aw_waits_for_w = 0;
  bit                 aw_allowed;
  int                 read_error_beat = ERROR_BEAT_ALL;
  bit                 decode_errors = 0;
  bit                 ready_level  [5];
  int                 ready_left   [5];

  // outstanding work
  sd_axi_burst        reads        [$];
  sd_axi_burst        writes_data  [$];
  sd_axi_burst        responses    [$];
  sd_axi_burst        read_active;
  bit      [127:0]    held_data    [$];
  bit      [15:0]     held_strobe  [$];
  bit                 held_last    [$];
  sd_axi_burst        response_active;

  // what happened
  longint             read_bursts;
  longint             write_bursts;
  longint             link_writes;
  longint             read_errors;
  longint             write_errors;
  int                 max_reads_outstanding;
  int                 max_writes_outstanding;
  longint             interleaved_beats;
  longint             early_w_beats;
  longint             aw_waits_on_w;
  longint             reordered_reads;
  longint             reordered_responses;
  longint             stall_longest[5];
  int                 read_error_positions[8];
  longint             decode_error_count;
  longint             insert_errors;
  longint             bucket_errors;
  longint             link_errors;
  int                 read_error_buckets[longint unsigned];
  bit                 write_error_locators[longint unsigned];

  // port rules of the specification, checked as the transfers happen
  longint             aw_accepted;
  longint             w_bursts_done;
  int                 w_beats_in_burst;
  longint             aw_first_cycle;
  bit                 aw_waiting;
  int                 last_r_id = -1;
  bit                 last_r_open;
  longint unsigned    spill_locator[longint unsigned];
  longint             spill_done_cycle[longint unsigned];
  bit                 spill_failed[longint unsigned];
  bit                 hazard_checks = 1;
  longint             stall_run[5];

  // inserts and links written over a control word with reserved bits set
  longint             reserved_inserts;
  longint             reserved_links;

  function new(sd_vif_t vif);
    this.vif = vif;
    reset_state();
  endfunction

  // Outstanding transfers die with a reset of the block, memory stays.
  function void reset_state();
    reads.delete();
    writes_data.delete();
    held_data.delete();
    held_strobe.delete();
    held_last.delete();
    responses.delete();
    read_active = null;
    response_active = null;
    aw_accepted = 0;
    w_bursts_done = 0;
    w_beats_in_burst = 0;
    aw_waiting = 0;
    aw_allowed = 0;
    last_r_id = -1;
    last_r_open = 0;
    for (int c = 0; c < 5; c++) begin
      ready_level[c] = 0;
      ready_left[c] = 0;
      stall_run[c] = 0;
    end
    vif.m_axi_arready = 1'b0;
    vif.m_axi_awready = 1'b0;
    vif.m_axi_wready = 1'b0;
    vif.m_axi_rvalid = 1'b0;
    vif.m_axi_bvalid = 1'b0;
    vif.m_axi_rdata = '0;
    vif.m_axi_rid = '0;
    vif.m_axi_rresp = '0;
    vif.m_axi_rlast = 1'b0;
    vif.m_axi_bid = '0;
    vif.m_axi_bresp = '0;
  endfunction

  function void clear();
    lines.delete();
    spill_locator.delete();
    spill_done_cycle.delete();
    spill_failed.delete();
  endfunction

  virtual function longint unsigned read64(longint unsigned addr);
    bit [127:0] line = lines.exists(addr >> 4) ? lines[addr>>4] : '0;
    return addr[3] ? line[127:64] : line[63:0];
  endfunction

  function void write64(longint unsigned addr, longint unsigned data);
    bit [127:0] line = lines.exists(addr >> 4) ? lines[addr>>4] : '0;
    if (addr[3]) line[127:64] = data;
    else line[63:0] = data;
    lines[addr>>4] = line;
  endfunction

  function bit pick_error(int permille, ref int numbers[$], input int number);
    foreach (numbers[i]) if (numbers[i] == number) return 1;
    return ($urandom % 1000) < permille;
  endfunction

  function longint ready_at(longint now, int low, int high);
    return now + $urandom_range(high, low);
  endfunction

  // Ready of AR (0), AW (1) or W (2), or valid of R (3) or B (4), for the
  // next cycle. The percent mode
  // draws exactly as before, so tests that do not set a mode keep their stimulus.
  function bit ready_next(int channel, int percent);
    case (ready_mode[channel])
      READY_TOGGLE: ready_level[channel] = !ready_level[channel];
      READY_STRETCH: begin
        if (ready_left[channel] == 0) begin
          ready_level[channel] = !ready_level[channel];
          ready_left[channel] = ready_level[channel] ? $urandom_range(stretch_high_max, 1) :
                                                       $urandom_range(stretch_low_max, 1);
        end
        ready_left[channel]--;
      end
      default: return chance(percent);
    endcase
    return ready_level[channel];
  endfunction

  // longest run of cycles with VALID high and READY low, or for R and B
  // with a response ready and VALID low
  function void note_stall(int channel, bit valid, bit ready);
    if (valid && !ready) begin
      stall_run[channel]++;
      if (stall_run[channel] > stall_longest[channel]) stall_longest[channel] = stall_run[channel];
    end else stall_run[channel] = 0;
  endfunction

  function void pick_read_error(sd_axi_burst b);
    case (read_error_beat)
      ERROR_BEAT_ALL: b.error_beat = ERROR_BEAT_ALL;
      ERROR_BEAT_EDGES: begin
        int pick = $urandom % 3;
        b.error_beat = pick == 0 ? 0 : pick == 1 ? $urandom_range(b.len - 1, 1) : b.len;
      end
      ERROR_BEAT_ANY: b.error_beat = $urandom_range(b.len, 0);
      default: b.error_beat = read_error_beat;
    endcase
    if (decode_errors && chance(50)) b.resp = 2'b11;
    if (b.resp == 2'b11) decode_error_count++;
    if (b.error_beat >= 0) read_error_positions[b.error_beat]++;
    if (read_error_buckets.exists(b.addr)) read_error_buckets[b.addr]++;
    else read_error_buckets[b.addr] = 1;
  endfunction

  // A write counts as complete in the cycle its response is accepted.
  function bit response_taken(sd_axi_burst b);
    return vif.m_axi_bvalid && vif.m_axi_bready && b == response_active;
  endfunction

  function int writes_outstanding();
    return writes_data.size() + responses.size();
  endfunction

  // Rules at the address and data channels that hold in every cycle: a read
  // ID is not presented again before the RLAST of its read was accepted, a
  // write ID not before the B of its write, W never runs ahead of its AW, and
  // no read of a bucket overlaps a write to it.
  function void check_presented(bit ar_valid, int ar_id, longint unsigned ar_addr, bit aw_valid,
                                int aw_id, longint unsigned aw_addr, bit w_valid);
    if (ar_valid) begin
      foreach (reads[i])
        if (reads[i].id == ar_id)
          fail($sformatf("ARID %0d presented at %012h while read %0d at %012h with that ID is outstanding",
                         ar_id, ar_addr, reads[i].number, reads[i].addr));
      if (hazard_checks) begin
        foreach (writes_data[i])
          if (writes_data[i].addr >> 7 == ar_addr >> 7)
            fail($sformatf("bucket %012h read while write %0d to %012h has no response", ar_addr,
                           writes_data[i].number, writes_data[i].addr));
        foreach (responses[i])
          if (responses[i].addr >> 7 == ar_addr >> 7 && !response_taken(responses[i]))
            fail($sformatf("bucket %012h read while write %0d to %012h has no response", ar_addr,
                           responses[i].number, responses[i].addr));
      end
    end
    if (aw_valid) begin
      foreach (writes_data[i])
        if (writes_data[i].id == aw_id)
          fail($sformatf("AWID %0d presented while write %0d with that ID has no response", aw_id,
                         writes_data[i].number));
      foreach (responses[i])
        if (responses[i].id == aw_id && !response_taken(responses[i]))
          fail($sformatf("AWID %0d presented while write %0d with that ID has no response", aw_id,
                         responses[i].number));
      if (hazard_checks)
        foreach (reads[i])
          if (reads[i].addr >> 7 == aw_addr >> 7)
            fail($sformatf("bucket %012h written while read %0d of %012h is outstanding", aw_addr,
                           reads[i].number, reads[i].addr));
      if (!aw_waiting) aw_first_cycle = vif.cycle;
    end
    aw_waiting = aw_valid && !vif.m_axi_awready;
    if (w_valid && w_beats_in_burst == 0 && w_bursts_done >= aw_accepted + longint'(aw_valid))
      fail($sformatf("W burst %0d presented before its AW (%0d AW accepted)", w_bursts_done, aw_accepted));
    if (reads.size() > SD_READ_IDS)
      fail($sformatf("%0d reads outstanding", reads.size()));
    if (writes_outstanding() > SD_WB_ENTRIES)
      fail($sformatf("%0d writes outstanding", writes_outstanding()));
  endfunction

  // Contents of a whole write, checked at WLAST. A spill writes the new
  // bucket whole, an insert only the entry, its locator and the control word.
  function bit [15:0] insert_strobe(int entry, int beat);
    if (beat == 2 * entry || beat == 2 * entry + 1) return 16'hFFFF;
    if (beat == 6) return entry == 0 ? 16'h00FF : entry == 1 ? 16'hFF00 : 16'h0000;
    if (beat == 7) return entry == 2 ? 16'hFFFF : 16'hFF00;
    return 16'h0000;
  endfunction

  function void check_burst_data(sd_axi_burst b);
    string where = $sformatf("write %0d to %012h", b.number, b.addr);
    if (b.len == 0) begin
      longint unsigned control = b.data[0][127:64];
      longint unsigned next = control & 64'h0000_FFFF_FFFF_FF80;
      if (b.old_control[47:7] != 0)
        fail($sformatf("%s: link into a bucket that already links to %012h", where,
                       b.old_control & 64'h0000_FFFF_FFFF_FF80));
      if (control[1:0] != b.old_control[1:0])
        fail($sformatf("%s: link control word %016h over %016h", where, control, b.old_control));
      check_reserved(where, "link", control, b.old_control);
      if (spill_failed.exists(next))
        fail($sformatf("%s: links bucket %012h whose write failed", where, next));
      else if (!spill_done_cycle.exists(next))
        fail($sformatf("%s: links bucket %012h that was never written whole", where, next));
      else if (spill_done_cycle[next] > b.present_cycle)
        fail($sformatf("%s: link presented at cycle %0d, the write of bucket %012h ended at %0d", where,
                       b.present_cycle, next, spill_done_cycle[next]));
      return;
    end
    if (b.strobes.size() != 8) return;
    if (b.strobes[0] == 16'hFFFF && b.strobes[2] == 16'hFFFF) begin
      foreach (b.strobes[i])
        if (b.strobes[i] != 16'hFFFF) fail($sformatf("%s: bucket write beat %0d strobes %04h", where, i, b.strobes[i]));
      for (int i = 2; i < 6; i++)
        if (b.data[i] != 0) fail($sformatf("%s: new bucket entry bytes on beat %0d are %032h", where, i, b.data[i]));
      if (b.data[6][127:64] != 0 || b.data[7] != 128'h1 << 64)
        fail($sformatf("%s: new bucket beats 6 and 7 are %032h %032h", where, b.data[6], b.data[7]));
      spill_locator[b.addr] = b.data[6][63:0];
      return;
    end
    begin
      int entry = -1;
      bit [63:0] control = b.data[7][127:64];
      for (int e = 0; e < 3 && entry < 0; e++) begin
        bit match = 1;
        for (int i = 0; i < 8; i++) if (b.strobes[i] != insert_strobe(e, i)) match = 0;
        if (match) entry = e;
      end
      if (entry < 0)
        fail($sformatf("%s: insert strobes %04h %04h %04h %04h %04h %04h %04h %04h", where, b.strobes[0],
                       b.strobes[1], b.strobes[2], b.strobes[3], b.strobes[4], b.strobes[5], b.strobes[6],
                       b.strobes[7]));
      if (int'(b.old_control[1:0]) != entry || b.old_control[47:7] != 0)
        fail($sformatf("%s: insert into entry %0d of a bucket with control word %016h", where, entry,
                       b.old_control));
      if (control[1:0] != 2'(entry + 1) || control[47:7] != b.old_control[47:7])
        fail($sformatf("%s: control word %016h written over %016h", where, control, b.old_control));
      check_reserved(where, "insert", control, b.old_control);
    end
  endfunction

  // Bits 6:2 and 63:48 of every control word the block writes are 0, also
  // where software left them set in the word it overwrites.
  function void check_reserved(string where, string kind, bit [63:0] control, bit [63:0] old_control);
    bit [63:0] reserved = 64'hFFFF_0000_0000_007C;
    if ((control & reserved) != 0) begin
      if ((control & reserved) == (old_control & reserved))
        fail($sformatf("%s: %s control word %016h over %016h keeps reserved bits %016h", where, kind,
                       control, old_control, control & reserved));
      else
        fail($sformatf("%s: %s control word %016h over %016h sets reserved bits %016h", where, kind,
                       control, old_control, control & reserved));
    end
    if ((old_control & reserved) != 0) begin
      if (kind == "link") reserved_links++;
      else reserved_inserts++;
    end
  endfunction

  function longint unsigned burst_locator(sd_axi_burst b);
    if (b.len == 0) begin
      longint unsigned next = b.data[0][127:64] & 64'h0000_FFFF_FFFF_FF80;
      return spill_locator.exists(next) ? spill_locator[next] : 0;
    end
    if (b.strobes[0] == 16'hFFFF && b.strobes[2] == 16'hFFFF) return b.data[6][63:0];
    if (b.strobes[6][0]) return b.data[6][63:0];
    if (b.strobes[6][8]) return b.data[6][127:64];
    return b.data[7][63:0];
  endfunction

  // Write response: what a failed write leaves to check
  function void write_done(sd_axi_burst b);
    bit whole = b.len != 0 && b.strobes.size() == 8 && b.strobes[0] == 16'hFFFF && b.strobes[2] == 16'hFFFF;
    if (whole) begin
      if (b.error) spill_failed[b.addr] = 1;
      else spill_done_cycle[b.addr] = vif.cycle - 1;
    end
    if (!b.error) return;
    write_error_locators[burst_locator(b)] = 1;
    if (b.len == 0) link_errors++;
    else if (whole) bucket_errors++;
    else insert_errors++;
  endfunction

  // Address phase checks
  function void check_read(sd_axi_burst b, int size, int burst);
    if (b.len != SD_BKT_BURST_LEN || size != SD_BKT_BURST_SIZE || burst != SD_AXI_BURST_INCR)
      fail($sformatf("bucket read with ARLEN %0d ARSIZE %0d ARBURST %0d", b.len, size, burst));
    if (b.addr[6:0] != 0) fail($sformatf("bucket read at unaligned address %012h", b.addr));
  endfunction

  function void check_write(sd_axi_burst b, int size, int burst);
    if (size != SD_BKT_BURST_SIZE || burst != SD_AXI_BURST_INCR)
      fail($sformatf("write with AWSIZE %0d AWBURST %0d", size, burst));
    if (b.id >= SD_WB_ENTRIES) fail($sformatf("write with AWID %0d", b.id));
    if (b.len == SD_BKT_BURST_LEN) begin
      if (b.addr[6:0] != 0) fail($sformatf("bucket write at unaligned address %012h", b.addr));
    end else if (b.len == 0) begin
      if (b.addr[6:0] != 7'd112) fail($sformatf("link write at address %012h", b.addr));
      link_writes++;
    end else fail($sformatf("write with AWLEN %0d", b.len));
  endfunction

  function void write_beat(sd_axi_burst b, bit [127:0] data, bit [15:0] strobe, bit last);
    longint unsigned line_number = (b.addr >> 4) + b.beat;
    bit [127:0] line = lines.exists(line_number) ? lines[line_number] : '0;
    if (last != (b.beat == b.len))
      fail($sformatf("WLAST %0d on beat %0d of a %0d-beat write", last, b.beat, b.len + 1));
    if (b.len == 0 && strobe != 16'hFF00)
      fail($sformatf("link write with WSTRB %04h", strobe));
    if (b.beat == 0) b.old_control = read64((b.addr & ~64'h7F) + 120);
    b.data.push_back(data);
    b.strobes.push_back(strobe);
    if (last) check_burst_data(b);
    if (!(b.error && error_drops_write)) begin
      for (int i = 0; i < 16; i++) if (strobe[i]) line[8*i+:8] = data[8*i+:8];
      lines[line_number] = line;
    end
    b.beat++;
  endfunction

  function sd_axi_burst choose(ref sd_axi_burst list[$], input longint now);
    sd_axi_burst heads[$];
    bit seen[16];
    if (list.size() == 0) return null;
    if (in_order) return list[0].ready_cycle <= now ? list[0] : null;
    foreach (list[i]) begin
      if (!seen[list[i].id] && list[i].ready_cycle <= now) heads.push_back(list[i]);
      seen[list[i].id] = 1;
    end
    if (heads.size() == 0) return null;
    return heads[$urandom % heads.size()];
  endfunction

  // With interleave_switch the next beat comes from another ID whenever one
  // is ready, so the beats of two reads alternate.
  function sd_axi_burst choose_read(longint now);
    sd_axi_burst other[$];
    bit seen[16];
    if (!interleave_switch || last_r_id < 0) return choose(reads, now);
    foreach (reads[i]) begin
      if (!seen[reads[i].id] && reads[i].ready_cycle <= now && reads[i].id != last_r_id)
        other.push_back(reads[i]);
      seen[reads[i].id] = 1;
    end
    if (other.size() == 0) return choose(reads, now);
    return other[$urandom % other.size()];
  endfunction

  function void remove(ref sd_axi_burst list[$], input sd_axi_burst b);
    foreach (list[i])
      if (list[i] == b) begin
        list.delete(i);
        return;
      end
  endfunction

  function void drive_read(sd_axi_burst b);
    longint unsigned line_number = (b.addr >> 4) + b.beat;
    vif.m_axi_rvalid = 1'b1;
    vif.m_axi_rid = 4'(b.id);
    vif.m_axi_rresp = b.error && (b.error_beat < 0 || b.error_beat == b.beat) ? b.resp : 2'b00;
    vif.m_axi_rlast = b.beat == b.len;
    if (vif.m_axi_rresp != 2'b00) vif.m_axi_rdata = {random64(), random64()};
    else vif.m_axi_rdata = lines.exists(line_number) ? lines[line_number] : '0;
  endfunction

  task run();
    bit ar_fire, aw_fire, w_fire, r_fire, b_fire;
    bit w_early;
    sd_axi_burst ar, aw;
    int ar_size, ar_burst, aw_size, aw_burst;
    bit [127:0] w_data;
    bit [15:0] w_strobe;
    bit w_last;
    forever begin
      @(negedge vif.clk);

      // AWREADY is set from this cycle's AWVALID and WVALID, and the
      // handshakes are sampled a time unit later, after the block has seen it.
      if (aw_waits_for_w) begin
        if (w_before_aw) fail("bench memory set to take W before AW and to hold AW for W at once");
        vif.m_axi_awready = vif.rst_n && aw_allowed && vif.m_axi_awvalid && vif.m_axi_wvalid;
        if (vif.rst_n && vif.m_axi_awvalid && !vif.m_axi_wvalid) aw_waits_on_w++;
        #1;
      end

      ar_fire = vif.rst_n && vif.m_axi_arvalid && vif.m_axi_arready;
      aw_fire = vif.rst_n && vif.m_axi_awvalid && vif.m_axi_awready;
      w_fire = vif.rst_n && vif.m_axi_wvalid && vif.m_axi_wready;
      r_fire = vif.rst_n && vif.m_axi_rvalid && vif.m_axi_rready;
      b_fire = vif.rst_n && vif.m_axi_bvalid && vif.m_axi_bready;
      w_early = vif.rst_n && vif.m_axi_wvalid && writes_data.size() == 0 && !vif.m_axi_awvalid;
      note_stall(0, vif.rst_n && vif.m_axi_arvalid, vif.m_axi_arready);
      note_stall(1, vif.rst_n && vif.m_axi_awvalid, vif.m_axi_awready);
      note_stall(2, vif.rst_n && vif.m_axi_wvalid, vif.m_axi_wready);
      note_stall(3, vif.rst_n && read_active != null, vif.m_axi_rvalid);
      note_stall(4, vif.rst_n && response_active != null, vif.m_axi_bvalid);
      if (vif.rst_n)
        check_presented(vif.m_axi_arvalid, int'(vif.m_axi_arid), longint'(vif.m_axi_araddr),
                        vif.m_axi_awvalid, int'(vif.m_axi_awid), longint'(vif.m_axi_awaddr),
                        vif.m_axi_wvalid);
      if (ar_fire) begin
        ar = new();
        ar.id = int'(vif.m_axi_arid);
        ar.addr = longint'(vif.m_axi_araddr);
        ar.len = int'(vif.m_axi_arlen);
        ar_size = int'(vif.m_axi_arsize);
        ar_burst = int'(vif.m_axi_arburst);
      end
      if (aw_fire) begin
        aw = new();
        aw.id = int'(vif.m_axi_awid);
        aw.addr = longint'(vif.m_axi_awaddr);
        aw.len = int'(vif.m_axi_awlen);
        aw_size = int'(vif.m_axi_awsize);
        aw_burst = int'(vif.m_axi_awburst);
      end
      w_data = vif.m_axi_wdata;
      w_strobe = vif.m_axi_wstrb;
      w_last = vif.m_axi_wlast;
      if (aw_waits_for_w && aw_fire && !vif.m_axi_wvalid) fail("WVALID fell as AWREADY rose");
      @(posedge vif.clk);
      #1;
      if (!vif.rst_n) begin
        reset_state();
        continue;
      end
      if (w_early) fail("W beat presented before its AW");

      // address phases
      if (ar_fire) begin
        check_read(ar, ar_size, ar_burst);
        ar.number = int'(read_bursts);
        read_bursts++;
        ar.error = pick_error(read_error_permille, read_error_numbers, ar.number);
        if (ar.error) begin
          read_errors++;
          pick_read_error(ar);
        end
        foreach (reads[i]) if (reads[i].id == ar.id) fail($sformatf("ARID %0d accepted twice", ar.id));
        ar.ready_cycle = ready_at(vif.cycle, read_latency_min, read_latency_max);
        reads.push_back(ar);
        if (reads.size() > max_reads_outstanding) max_reads_outstanding = reads.size();
      end
      if (aw_fire) begin
        check_write(aw, aw_size, aw_burst);
        aw.number = int'(write_bursts);
        write_bursts++;
        aw.error = pick_error(write_error_permille, write_error_numbers, aw.number);
        if (aw.error) begin
          write_errors++;
          if (decode_errors && chance(50)) aw.resp = 2'b11;
          if (aw.resp == 2'b11) decode_error_count++;
        end
        aw.present_cycle = aw_first_cycle;
        aw_accepted++;
        writes_data.push_back(aw);
        if (writes_outstanding() > max_writes_outstanding) max_writes_outstanding = writes_outstanding();
      end

      // write data, in AW order, held here while its AW has not come
      if (w_fire) begin
        if (w_bursts_done >= aw_accepted) early_w_beats++;
        held_data.push_back(w_data);
        held_strobe.push_back(w_strobe);
        held_last.push_back(w_last);
        w_beats_in_burst++;
        if (w_last) begin
          w_bursts_done++;
          w_beats_in_burst = 0;
        end
      end
      while (held_data.size() > 0 && writes_data.size() > 0) begin
        sd_axi_burst b = writes_data[0];
        write_beat(b, held_data.pop_front(), held_strobe.pop_front(), held_last.pop_front());
        if (b.beat > b.len) begin
          void'(writes_data.pop_front());
          b.ready_cycle = ready_at(vif.cycle, write_latency_min, write_latency_max);
          responses.push_back(b);
        end
      end

      // read data
      if (r_fire) begin
        if (last_r_open && last_r_id != read_active.id) interleaved_beats++;
        last_r_id = read_active.id;
        read_active.beat++;
        last_r_open = read_active.beat <= read_active.len;
        if (read_active.beat > read_active.len) begin
          if (reads[0] != read_active) reordered_reads++;
          remove(reads, read_active);
        end
        vif.m_axi_rvalid = 1'b0;
        if (read_active.beat > read_active.len || interleave_reads) read_active = null;
      end
      if (!vif.m_axi_rvalid) begin
        if (read_active == null) read_active = choose_read(vif.cycle);
        if (ready_mode[3] == READY_PERCENT) begin
          if (read_active != null && chance(r_valid_percent)) drive_read(read_active);
        end else if (ready_next(3, r_valid_percent) && read_active != null) drive_read(read_active);
      end

      // write responses
      if (b_fire) begin
        if (responses[0] != response_active) reordered_responses++;
        write_done(response_active);
        remove(responses, response_active);
        response_active = null;
        vif.m_axi_bvalid = 1'b0;
      end
      if (!vif.m_axi_bvalid) begin
        if (response_active == null) response_active = choose(responses, vif.cycle);
        if (response_active != null && (ready_mode[4] == READY_PERCENT ? chance(b_valid_percent) :
                                        ready_next(4, b_valid_percent))) begin
          vif.m_axi_bvalid = 1'b1;
          vif.m_axi_bid = 4'(response_active.id);
          vif.m_axi_bresp = response_active.error ? response_active.resp : 2'b00;
        end
      end

      vif.m_axi_arready = ready_next(0, ar_ready_percent);
      if (aw_waits_for_w) begin
        aw_allowed = ready_next(1, aw_ready_percent);
        vif.m_axi_awready = 1'b0;
      end else vif.m_axi_awready = ready_next(1, aw_ready_percent);
      if (w_before_aw) vif.m_axi_wready = ready_next(2, w_ready_percent);
      else if (ready_mode[2] == READY_PERCENT)
        vif.m_axi_wready = (writes_data.size() > 0 || aw_fire) && chance(w_ready_percent);
      else vif.m_axi_wready = ready_next(2, w_ready_percent) && (writes_data.size() > 0 || aw_fire);

    end
  endtask
endclass
