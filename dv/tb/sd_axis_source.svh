// AXI4-Stream source of stream instances

// How one instance is cut into beats
class sd_seg_policy;
  int full_percent = 100;  // beats carrying min(8, left) bytes from lane 0
  int sparse_percent = 0;  // other beats with scattered lanes
  int null_percent = 0;  // beats with no kept byte
  int empty_last_percent = 0;  // TLAST on an extra empty beat
  int max_bytes = 8;  // kept bytes per beat when not full

  static function sd_seg_policy full();
    sd_seg_policy p = new();
    return p;
  endfunction

  static function sd_seg_policy mixed();
    sd_seg_policy p = new();
    p.full_percent = 60;
    p.sparse_percent = 50;
    p.null_percent = 5;
    p.empty_last_percent = 30;
    return p;
  endfunction

  static function sd_seg_policy random_policy();
    sd_seg_policy p = new();
    p.full_percent = $urandom_range(100, 0);
    p.sparse_percent = $urandom_range(100, 0);
    p.null_percent = $urandom_range(20, 0);
    p.empty_last_percent = $urandom_range(100, 0);
    p.max_bytes = $urandom_range(8, 1);
    return p;
  endfunction
endclass

class sd_instance;
  byte unsigned data[];
  bit           last = 1;
  sd_seg_policy policy;
  bit     [7:0] keeps[$];  // TKEEP of each beat in turn, overriding the policy
endclass

class sd_axis_source;
  sd_vif_t       vif;
  sd_scoreboard  sb;

  // traffic shape
  int            idle_percent = 0;
  int            max_burst = 1;
  bit            round_robin = 0;

  sd_instance    pending       [SD_NUM_STREAMS][$];
  int            cursor        [SD_NUM_STREAMS];
  bit            hold          [SD_NUM_STREAMS];
  bit            drop          [SD_NUM_STREAMS];
  longint        abort_cycle   [SD_NUM_STREAMS];

  // the beat at the port
  bit            presenting;
  int            present_stream;
  bit      [63:0] present_data;
  bit            present_last;
  int            present_bytes;
  longint unsigned present_packed;
  bit            present_ends_item;

  int            burst_stream;
  int            burst_left;

  // port monitor
  bit            enabled;
  longint        beats_accepted;
  longint        beats_dropped;
  longint        beats_dropped_at_abort;
  longint        beats_kept_at_abort;
  longint        beats_dropped_at_release;
  longint        abort_refusals;
  longint        last_accept_cycle;
  longint        release_cycle [SD_NUM_STREAMS];
  longint        accept_count  [SD_NUM_STREAMS];
  bit            log_accepts;
  longint        accept_cycles [SD_NUM_STREAMS][$];

  function new(sd_vif_t vif, sd_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    reset_state();
  endfunction

  function void reset_state();
    for (int s = 0; s < SD_NUM_STREAMS; s++) begin
      pending[s].delete();
      cursor[s] = 0;
      hold[s] = 0;
      drop[s] = 0;
    end
    presenting = 0;
    burst_left = 0;
    enabled = 0;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.s_axis_tvalid = 1'b0;
    vif.s_axis_tdata = random64();
    vif.s_axis_tkeep = 8'($urandom);
    vif.s_axis_tid = 4'($urandom);
    vif.s_axis_tlast = 1'($urandom);
  endfunction

  function void send(int s, sd_instance item);
    if (item.policy == null) item.policy = sd_seg_policy::full();
    pending[s].push_back(item);
  endfunction

  // Drop everything queued for a stream that has not reached the port.
  function void flush(int s);
    pending[s].delete();
    cursor[s] = 0;
    if (burst_stream == s) burst_left = 0;
  endfunction

  function int queued_instances();
    int total = 0;
    for (int s = 0; s < SD_NUM_STREAMS; s++) total += pending[s].size();
    return total;
  endfunction

  function bit busy();
    return presenting || queued_instances() > 0;
  endfunction

  function bit stream_busy(int s);
    return pending[s].size() > 0 || (presenting && present_stream == s);
  endfunction

  // Build the next beat of stream s from its head instance.
  function void build_beat(int s);
    sd_instance item = pending[s][0];
    sd_seg_policy p = item.policy;
    int left = item.data.size() - cursor[s];
    int take;
    bit [7:0] keep = 0;
    bit listed = item.keeps.size() > 0;

    if (listed) begin
      keep = item.keeps.pop_front();
      take = $countones(keep);
      if (take > left)
        fail($sformatf("TKEEP %08b of stream %0d asks for %0d bytes, %0d are left", keep, s, take, left));
    end else if (left == 0) take = 0;
    else if (chance(p.null_percent)) take = 0;
    else if (chance(p.full_percent)) take = left < 8 ? left : 8;
    else begin
      int most = left < p.max_bytes ? left : p.max_bytes;
      take = $urandom_range(most, 1);
    end

    // pick the kept lanes, taken in lane order
    if (!listed && take > 0 && take < 8 && chance(p.sparse_percent)) begin
      int placed = 0;
      while (placed < take) begin
        int lane = $urandom % 8;
        if (!keep[lane]) begin
          keep[lane] = 1'b1;
          placed++;
        end
      end
    end else if (!listed) begin
      for (int i = 0; i < take; i++) keep[i] = 1'b1;
    end

    present_data = random64();
    present_packed = 0;
    begin
      int k = 0;
      for (int lane = 0; lane < 8; lane++)
        if (keep[lane]) begin
          present_data[8*lane+:8] = item.data[cursor[s]+k];
          present_packed[8*k+:8] = item.data[cursor[s]+k];
          k++;
        end
    end
    cursor[s] += take;

    present_last = 0;
    present_ends_item = 0;
    if (cursor[s] == item.data.size() && item.keeps.size() == 0) begin
      if (!item.last) present_ends_item = 1;
      else if (listed || take == 0 || !chance(p.empty_last_percent)) begin
        present_last = 1;
        present_ends_item = 1;
      end
    end

    presenting = 1;
    present_stream = s;
    present_bytes = take;
    if (present_ends_item) begin
      void'(pending[s].pop_front());
      cursor[s] = 0;
    end

    vif.s_axis_tvalid = 1'b1;
    vif.s_axis_tdata = present_data;
    vif.s_axis_tkeep = keep;
    vif.s_axis_tid = 4'(s);
    vif.s_axis_tlast = present_last;
  endfunction

  function int pick_stream();
    int candidates[$];
    if (burst_left > 0 && pending[burst_stream].size() > 0 && !hold[burst_stream]) begin
      burst_left--;
      return burst_stream;
    end
    if (round_robin) begin
      for (int step = 1; step <= SD_NUM_STREAMS; step++) begin
        int s = (burst_stream + step) % SD_NUM_STREAMS;
        if (pending[s].size() > 0 && !hold[s]) begin
          burst_stream = s;
          return s;
        end
      end
      return -1;
    end
    for (int s = 0; s < SD_NUM_STREAMS; s++)
      if (pending[s].size() > 0 && !hold[s]) candidates.push_back(s);
    if (candidates.size() == 0) return -1;
    burst_stream = candidates[$urandom % candidates.size()];
    burst_left = $urandom_range(max_burst, 1) - 1;
    return burst_stream;
  endfunction

  // An accepted beat goes to the model unless the stream is dropping.
  function void accepted(longint cycle);
    int s = present_stream;
    beats_accepted++;
    last_accept_cycle = cycle;
    accept_count[s]++;
    if (!enabled) fail($sformatf("beat of stream %0d accepted while CTRL.ENABLE is clear", s));
    if (drop[s]) begin
      beats_dropped++;
      if (cycle == abort_cycle[s]) beats_dropped_at_abort++;
      note($sformatf("beat of stream %0d with %0d bytes, TLAST %0d, accepted in the drop state at cycle %0d (abort cycle %0d)",
                     s, present_bytes, present_last, cycle, abort_cycle[s]));
    end else begin
      if (log_accepts) accept_cycles[s].push_back(cycle);
      sb.accept(s, present_packed, present_bytes, present_last);
    end
    presenting = 0;
  endfunction

  // An ABORT write is accepted or refused as the model predicts from the
  // ABORT records outstanding, and a read of ABORT_FULL must return the
  // model's value.
  function bit abort_outcome(bit apb_access, bit setup_valid, bit write, bit [11:0] addr,
                             bit [31:0] wdata, bit [3:0] strb, bit [31:0] rdata, bit slverr,
                             longint cycle);
    int full;
    if (!apb_access || !setup_valid) return 0;
    if (write && addr == SD_REG_ABORT && strb == 4'hF) begin
      bit accept = sd_model_abort_write(int'(wdata[15:0]), cycle) != 0;
      if (accept == slverr)
        fail($sformatf("ABORT write of %04h in cycle %0d %s, the model %s it (ABORT_FULL %04h)",
                       wdata[15:0], cycle, slverr ? "refused" : "accepted",
                       accept ? "accepts" : "refuses", sd_model_abort_full(cycle)));
      if (!accept) abort_refusals++;
      return accept;
    end
    if (!write && addr == SD_REG_ABORT_FULL) begin
      full = sd_model_abort_full(cycle);
      if (slverr || rdata != 32'(full))
        fail($sformatf("ABORT_FULL reads %08h%s in cycle %0d, the model has %04h", rdata,
                       slverr ? " with PSLVERR" : "", cycle, full));
    end
    return 0;
  endfunction

  // An ABORT or RELEASE write acts from the cycle after its access phase,
  // so a beat taken in the access phase is booked before the write.
  task run();
    bit beat_fire;
    bit apb_fire;
    bit abort_fire;
    bit apb_access;
    bit setup_valid = 0;
    bit [11:0] apb_addr;
    bit [31:0] apb_data;
    longint beat_cycle;
    int beat_stream;
    forever begin
      @(negedge vif.clk);
      beat_fire = vif.rst_n && vif.s_axis_tvalid && vif.s_axis_tready;
      apb_access = vif.rst_n && vif.psel && vif.penable && vif.pready;
      apb_fire = apb_access && vif.pwrite && !vif.pslverr && vif.pstrb == 4'hF;
      apb_addr = vif.paddr;
      apb_data = vif.pwdata;
      beat_cycle = vif.cycle;
      abort_fire = abort_outcome(apb_access, setup_valid, vif.pwrite, vif.paddr, vif.pwdata,
                                 vif.pstrb, vif.prdata, vif.pslverr, beat_cycle);
      if (vif.psel && !vif.penable) setup_valid = vif.rst_n;
      @(posedge vif.clk);
      #1;

      if (!vif.rst_n) begin
        presenting = 0;
        enabled = 0;
        for (int s = 0; s < SD_NUM_STREAMS; s++) drop[s] = 0;
        sd_model_abort_clear();
        drive_idle();
        continue;
      end

      beat_stream = present_stream;
      if (beat_fire) begin
        if (drop[beat_stream] && apb_fire && apb_addr == SD_REG_RELEASE && apb_data[beat_stream])
          beats_dropped_at_release++;
        accepted(beat_cycle);
      end

      // register writes that change what the port does
      if (apb_fire && apb_addr == SD_REG_CTRL) enabled = apb_data[SD_CTRL_ENABLE];
      if (abort_fire)
        for (int s = 0; s < SD_NUM_STREAMS; s++)
          if (apb_data[s]) begin
            if (beat_fire && beat_stream == s && !drop[s]) beats_kept_at_abort++;
            drop[s] = 1;
            abort_cycle[s] = beat_cycle + 1;
            sb.abort(s);
          end
      if (apb_fire && apb_addr == SD_REG_RELEASE)
        for (int s = 0; s < SD_NUM_STREAMS; s++)
          if (apb_data[s] && drop[s]) begin
            drop[s] = 0;
            release_cycle[s] = beat_cycle + 1;
          end

      // next beat, or hold the one not yet taken
      if (!presenting) begin
        int s = -1;
        if (!chance(idle_percent)) s = pick_stream();
        if (s >= 0) build_beat(s);
        else drive_idle();
      end
    end
  endtask
endclass
