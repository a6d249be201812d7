// Record stream sink with random backpressure

class sd_record_sink;
  sd_vif_t      vif;
  sd_scoreboard sb;

  int           ready_percent = 100;
  int           stall_percent = 0;  // chance per cycle to start a long stall
  int           stall_max = 200;

  bit    [63:0] beats[8];
  int           beat_count;
  int           record_stream;
  int           stall_left;
  longint       beats_taken;
  longint       records_taken;
  longint       last_beat_cycle;

  function new(sd_vif_t vif, sd_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    reset_state();
  endfunction

  function void reset_state();
    beat_count = 0;
    stall_left = 0;
    vif.m_axis_tready = 1'b0;
  endfunction

  function void take(bit [63:0] data, int tid, bit tlast, longint cycle);
    beats_taken++;
    last_beat_cycle = cycle;
    if (beat_count == 0) record_stream = tid;
    else if (tid != record_stream)
      fail($sformatf("TID changed from %0d to %0d inside a record", record_stream, tid));
    beats[beat_count] = data;
    if (tlast != (beat_count == SD_RECORD_BEATS - 1))
      fail($sformatf("TLAST %0d on beat %0d of a record of stream %0d", tlast, beat_count, tid));
    beat_count++;
    if (beat_count == SD_RECORD_BEATS) begin
      sd_record r = new();
      string problem = r.unpack(beats);
      beat_count = 0;
      records_taken++;
      if (problem != "") fail($sformatf("stream %0d record: %s", tid, problem));
      if (r.stream != tid)
        fail($sformatf("record of stream %0d sent with TID %0d", r.stream, tid));
      if (r.kind == SD_KIND_ABORT && !sd_model_abort_sent(tid, cycle))
        fail($sformatf("ABORT record of stream %0d in cycle %0d with no ABORT write outstanding", tid, cycle));
      sb.check(r);
    end
  endfunction

  task run();
    bit fire;
    bit [63:0] data;
    int tid;
    bit tlast;
    longint cycle;
    forever begin
      @(negedge vif.clk);
      fire = vif.rst_n && vif.m_axis_tvalid && vif.m_axis_tready;
      data = vif.m_axis_tdata;
      tid = int'(vif.m_axis_tid);
      tlast = vif.m_axis_tlast;
      cycle = vif.cycle;
      @(posedge vif.clk);
      #1;
      if (!vif.rst_n) begin
        reset_state();
        continue;
      end
      if (fire) take(data, tid, tlast, cycle);
      if (stall_left > 0) stall_left--;
      else if (chance(stall_percent)) stall_left = $urandom_range(stall_max, 1);
      vif.m_axis_tready = stall_left == 0 && chance(ready_percent);
    end
  endtask
endclass
