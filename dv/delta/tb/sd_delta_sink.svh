// Sinks of the delta and result streams with ready patterns

class sd_delta_sink;
  sd_delta_vif_t      vif;
  sd_delta_scoreboard sb;
  bit                 is_delta;

  sd_delta_ready_e    mode = READY_ALWAYS;
  int                 ready_percent = 50;
  // READY_STALLS: per mille chance per cycle to start a stall, and its length
  int                 stall_per_mille = 2;
  int                 stall_min = 100;
  int                 stall_max = 2000;
  // READY_BURSTS: lengths of the ready and not-ready phases
  int                 burst_max = 64;

  int                 stall_left;
  int                 phase_left;
  bit                 phase_ready;
  longint             beats_taken;
  longint             last_beat_cycle;
  longint             ready_low_cycles;

  function new(sd_delta_vif_t vif, sd_delta_scoreboard sb, bit is_delta);
    this.vif = vif;
    this.sb = sb;
    this.is_delta = is_delta;
    drive(1'b0);
  endfunction

  function void set_mode(sd_delta_ready_e mode);
    this.mode = mode;
    stall_left = 0;
    phase_left = 0;
  endfunction

  function void drive(bit ready);
    if (is_delta) vif.m_axis_delta_tready = ready;
    else vif.m_axis_result_tready = ready;
  endfunction

  function bit next_ready();
    case (mode)
      READY_ALWAYS: return 1'b1;
      READY_NEVER:  return 1'b0;
      READY_RANDOM: return chance(ready_percent);
      READY_STALLS: begin
        if (stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        if ($urandom % 1000 < stall_per_mille) begin
          stall_left = $urandom_range(stall_max, stall_min) - 1;
          return 1'b0;
        end
        return chance(90);
      end
      READY_BURSTS: begin
        if (phase_left == 0) begin
          phase_ready = !phase_ready;
          phase_left = $urandom_range(burst_max, 1);
        end
        phase_left--;
        return phase_ready;
      end
      default: return 1'b1;
    endcase
  endfunction

  task run();
    bit fire;
    bit [63:0] data;
    bit [7:0] keep, id;
    bit last;
    longint cycle;
    forever begin
      @(negedge vif.clk);
      if (is_delta) begin
        fire = vif.rst_n && vif.m_axis_delta_tvalid && vif.m_axis_delta_tready;
        data = vif.m_axis_delta_tdata;
        keep = vif.m_axis_delta_tkeep;
        id = vif.m_axis_delta_tid;
        last = vif.m_axis_delta_tlast;
        if (vif.rst_n && !vif.m_axis_delta_tready) ready_low_cycles++;
      end else begin
        fire = vif.rst_n && vif.m_axis_result_tvalid && vif.m_axis_result_tready;
        data = vif.m_axis_result_tdata;
        keep = 8'hFF;
        id = vif.m_axis_result_tid;
        last = vif.m_axis_result_tlast;
        if (vif.rst_n && !vif.m_axis_result_tready) ready_low_cycles++;
      end
      cycle = vif.cycle;
      @(posedge vif.clk);
      #1;
      if (fire) begin
        beats_taken++;
        last_beat_cycle = cycle;
        if (is_delta) sb.delta_beat_in(data, keep, id, last, cycle);
        else sb.record_beat_in(data, id, last, cycle);
      end
      drive(next_ready());
    end
  endtask
endclass
