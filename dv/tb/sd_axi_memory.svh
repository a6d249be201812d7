// AXI4 memory for the index

class sd_axi_burst;
  int              id;
  longint unsigned addr;
  int              len;
  int              beat;
  bit              error;
  longint          ready_cycle;
  int              number;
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

  // outstanding work
  sd_axi_burst        reads        [$];
  sd_axi_burst        writes_data  [$];
  sd_axi_burst        responses    [$];
  sd_axi_burst        read_active;
  sd_axi_burst        response_active;

  // what happened
  longint             read_bursts;
  longint             write_bursts;
  longint             link_writes;
  longint             read_errors;
  longint             write_errors;
  int                 max_reads_outstanding;

  function new(sd_vif_t vif);
    this.vif = vif;
    reset_state();
  endfunction

  // Outstanding transfers die with a reset of the block, memory stays.
  function void reset_state();
    reads.delete();
    writes_data.delete();
    responses.delete();
    read_active = null;
    response_active = null;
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
    vif.m_axi_rresp = b.error ? 2'b10 : 2'b00;
    vif.m_axi_rlast = b.beat == b.len;
    if (b.error) vif.m_axi_rdata = {random64(), random64()};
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
      ar_fire = vif.rst_n && vif.m_axi_arvalid && vif.m_axi_arready;
      aw_fire = vif.rst_n && vif.m_axi_awvalid && vif.m_axi_awready;
      w_fire = vif.rst_n && vif.m_axi_wvalid && vif.m_axi_wready;
      r_fire = vif.rst_n && vif.m_axi_rvalid && vif.m_axi_rready;
      b_fire = vif.rst_n && vif.m_axi_bvalid && vif.m_axi_bready;
      w_early = vif.rst_n && vif.m_axi_wvalid && writes_data.size() == 0 && !vif.m_axi_awvalid;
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
        if (ar.error) read_errors++;
        ar.ready_cycle = ready_at(vif.cycle, read_latency_min, read_latency_max);
        reads.push_back(ar);
        if (reads.size() > max_reads_outstanding) max_reads_outstanding = reads.size();
      end
      if (aw_fire) begin
        check_write(aw, aw_size, aw_burst);
        aw.number = int'(write_bursts);
        write_bursts++;
        aw.error = pick_error(write_error_permille, write_error_numbers, aw.number);
        if (aw.error) write_errors++;
        writes_data.push_back(aw);
      end

      // write data, in AW order
      if (w_fire) begin
        sd_axi_burst b = writes_data[0];
        write_beat(b, w_data, w_strobe, w_last);
        if (b.beat > b.len) begin
          void'(writes_data.pop_front());
          b.ready_cycle = ready_at(vif.cycle, write_latency_min, write_latency_max);
          responses.push_back(b);
        end
      end

      // read data
      if (r_fire) begin
        read_active.beat++;
        if (read_active.beat > read_active.len) remove(reads, read_active);
        vif.m_axi_rvalid = 1'b0;
        if (read_active.beat > read_active.len || interleave_reads) read_active = null;
      end
      if (!vif.m_axi_rvalid) begin
        if (read_active == null) read_active = choose(reads, vif.cycle);
        if (read_active != null && chance(r_valid_percent)) drive_read(read_active);
      end

      // write responses
      if (b_fire) begin
        remove(responses, response_active);
        response_active = null;
        vif.m_axi_bvalid = 1'b0;
      end
      if (!vif.m_axi_bvalid) begin
        if (response_active == null) response_active = choose(responses, vif.cycle);
        if (response_active != null && chance(b_valid_percent)) begin
          vif.m_axi_bvalid = 1'b1;
          vif.m_axi_bid = 4'(response_active.id);
          vif.m_axi_bresp = response_active.error ? 2'b10 : 2'b00;
        end
      end

      vif.m_axi_arready = chance(ar_ready_percent);
      vif.m_axi_awready = chance(aw_ready_percent);
      vif.m_axi_wready = (writes_data.size() > 0 || aw_fire) && chance(w_ready_percent);
    end
  endtask
endclass
