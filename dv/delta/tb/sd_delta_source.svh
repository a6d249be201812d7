// AXI4-Stream source of parts; every accepted beat goes to the model

class sd_delta_source;
  sd_delta_vif_t      vif;
  sd_delta_scoreboard sb;

  sd_delta_part       parts[$];
  int                 idle_percent = 0;
  bit                 hold;

  // the beat on the port
  bit                 presenting;
  sd_delta_beat_t     present;
  int                 beat_index;

  longint             beats_accepted;
  longint             bytes_accepted;
  longint             base_bytes_accepted;
  longint             target_bytes_accepted;
  longint             parts_accepted;
  longint             first_accept_cycle = -1;
  longint             last_accept_cycle;
  longint             stall_cycles;

  function new(sd_delta_vif_t vif, sd_delta_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.s_axis_tvalid = 1'b0;
    vif.s_axis_tdata = {$urandom, $urandom};
    vif.s_axis_tkeep = 8'($urandom);
    vif.s_axis_tuser = 1'($urandom);
    vif.s_axis_tid = 8'($urandom);
    vif.s_axis_tlast = 1'($urandom);
  endfunction

  function void send(sd_delta_part part);
    parts.push_back(part);
  endfunction

  // Drop every part not yet on the port, and the rest of the one that is.
  function void flush();
    parts.delete();
    presenting = 0;
    beat_index = 0;
    drive_idle();
  endfunction

  function bit busy();
    return presenting || parts.size() > 0;
  endfunction

  function void present_next();
    sd_delta_part part = parts[0];
    present = part.beats[beat_index];
    presenting = 1;
    vif.s_axis_tvalid = 1'b1;
    vif.s_axis_tdata = present.data;
    vif.s_axis_tkeep = present.keep;
    vif.s_axis_tuser = present.user;
    vif.s_axis_tid = present.id;
    vif.s_axis_tlast = present.last;
  endfunction

  function void accepted(longint cycle);
    int count = $countones(present.keep);
    sd_delta_part part = parts[0];
    if (first_accept_cycle < 0) first_accept_cycle = cycle;
    last_accept_cycle = cycle;
    beats_accepted++;
    bytes_accepted += count;
    if (part.is_base) base_bytes_accepted += count;
    else target_bytes_accepted += count;
    sd_dm_beat(int'(present.user), int'(present.id), present.data, int'(present.keep), int'(present.last));
    presenting = 0;
    beat_index++;
    if (present.last) begin
      if (beat_index != part.beats.size()) fail("part ended before its last beat");
      void'(parts.pop_front());
      beat_index = 0;
      parts_accepted++;
      if (!part.is_base) sb.jobs_grew();
    end
  endfunction

  task run();
    bit fire;
    longint cycle;
    forever begin
      @(negedge vif.clk);
      fire = vif.rst_n && vif.s_axis_tvalid && vif.s_axis_tready;
      if (vif.rst_n && vif.s_axis_tvalid && !vif.s_axis_tready) stall_cycles++;
      cycle = vif.cycle;
      @(posedge vif.clk);
      #1;
      if (!vif.rst_n) begin
        presenting = 0;
        beat_index = 0;
        drive_idle();
        continue;
      end
      if (fire && presenting) accepted(cycle);
      if (!presenting) begin
        if (parts.size() > 0 && !hold && !chance(idle_percent)) present_next();
        else drive_idle();
      end
    end
  endtask
endclass
