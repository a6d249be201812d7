// Throughput tests of sd_delta and the instruction count of one substitution

// Input bytes per cycle between the first beats of two jobs. The sizes are
// those of every part sent, in order, and parts_per_job is 1 for sketch
// jobs and 2 for delta jobs.
function automatic real ctrl_rate(int sizes[$], int parts_per_job, int first_job, int end_job,
                                  output longint bytes, output longint cycles);
  int first = first_job * parts_per_job;
  int last = end_job * parts_per_job;
  if (ctrl_part_starts.size() != sizes.size())
    fail($sformatf("%0d parts started, %0d sent", ctrl_part_starts.size(), sizes.size()));
  bytes = 0;
  for (int i = first; i < last; i++) bytes += sizes[i];
  cycles = ctrl_part_starts[last] - ctrl_part_starts[first];
  return real'(bytes) / real'(cycles);
endfunction

task automatic ctrl_perf_start();
  ctrl_reset();
  env.enable();
  env.set_ready(READY_ALWAYS, READY_ALWAYS);
  env.source.idle_percent = 0;
  ctrl_part_starts.delete();
endtask

// Random 8 KiB sketch jobs. The window runs from the first beat of job 8 to
// the first beat of job 40: the input of 32 whole jobs with the gaps between
// them, once the pipeline is full.
task automatic ctrl_perf_sketch();
  int sizes[$];
  longint bytes, cycles;
  real rate;
  ctrl_perf_start();
  for (int job = 0; job < 48; job++) begin
    ctrl_send(1'b0, 8'(job), ctrl_random(8192));
    sizes.push_back(8192);
  end
  ctrl_wait_done();
  rate = ctrl_rate(sizes, 1, 8, 40, bytes, cycles);
  note($sformatf("perf: sketch jobs of random 8 KiB chunks, %0.3f input bytes per cycle (%0d bytes in %0d cycles), target 7.5",
                 rate, bytes, cycles));
  if (rate < 7.5) error($sformatf("sketch rate %0.3f below 7.5 bytes per cycle", rate));
endtask

// Delta jobs of a random 8 KiB base and a target made from it. The window
// runs from the first base beat of job 4 to that of job 24: the base and
// target bytes of 20 whole jobs and every cycle between them.
task automatic ctrl_perf_delta(bit one_percent);
  int sizes[$];
  longint bytes, cycles, delta_bytes;
  real rate;
  ctrl_perf_start();
  for (int job = 0; job < 28; job++) begin
    ctrl_bytes_t base = ctrl_random(8192);
    ctrl_bytes_t target = one_percent ? ctrl_spread_substitutions(base, 82) : ctrl_edit(base, 8, 64);
    ctrl_send_job(base, target, 8'(job));
    sizes.push_back(base.size());
    sizes.push_back(target.size());
  end
  ctrl_wait_done();
  rate = ctrl_rate(sizes, 2, 4, 24, bytes, cycles);
  delta_bytes = 0;
  for (int job = 4; job < 24; job++) delta_bytes += sd_dm_record(job, SD_DELTA_REC_STATUS) >> 32;
  if (one_percent)
    note($sformatf("perf: delta jobs with 1%% single-byte substitutions, %0.3f input bytes per cycle (%0d bytes in %0d cycles, %0d delta bytes), no target",
                   rate, bytes, cycles, delta_bytes));
  else begin
    note($sformatf("perf: delta jobs with 8 edits, %0.3f input bytes per cycle (%0d bytes in %0d cycles, %0d delta bytes), target 7.0",
                   rate, bytes, cycles, delta_bytes));
    if (rate < 7.0) error($sformatf("delta rate %0.3f below 7.0 bytes per cycle", rate));
  end
endtask

// count bytes changed at distinct places
function automatic ctrl_bytes_t ctrl_spread_substitutions(ctrl_bytes_t data, int count);
  ctrl_bytes_t edited = data;
  bit changed[int];
  while (changed.size() < count) begin
    int pos = $urandom_range(data.size() - 1, 0);
    if (changed.exists(pos)) continue;
    changed[pos] = 1;
    edited[pos] ^= 8'($urandom_range(255, 1));
  end
  return edited;
endfunction

// One substituted byte at s in a random 8 KiB target gives COPY 0 s,
// INSERT of 1, COPY s+1 8191-s: 13 bytes.
task automatic ctrl_substitution();
  int positions[$];
  byte unsigned values[$];
  byte unsigned seen[$];
  int job = 0;
  int three = 0;
  ctrl_perf_start();
  env.sb.keep_log = 1;
  ctrl_delta_beats.delete();
  for (int i = 0; i < 16; i++) begin
    ctrl_bytes_t base = ctrl_random(8192);
    ctrl_bytes_t target = base;
    int s = $urandom_range(7936, 256);
    target[s] ^= 8'($urandom_range(255, 1));
    positions.push_back(s);
    values.push_back(target[s]);
    ctrl_send_job(base, target, 8'(i));
  end
  ctrl_wait_done();

  foreach (ctrl_delta_beats[i]) begin
    for (int lane = 0; lane < 8; lane++)
      if (ctrl_delta_beats[i].keep[lane]) seen.push_back(ctrl_delta_beats[i].data[8*lane+:8]);
    if (!ctrl_delta_beats[i].last) continue;
    begin
      int s = positions[job];
      byte unsigned want[$] = '{8'h40, 8'h00, 8'h00, 8'(s - 1), 8'((s - 1) >> 8), 8'h00, 8'h00, values[job],
                                8'h40, 8'(s + 1), 8'((s + 1) >> 8), 8'(8190 - s), 8'((8190 - s) >> 8)};
      bit [63:0] counts = ctrl_record_beat(job, SD_DELTA_REC_COUNTS);
      bit [63:0] bytes = ctrl_record_beat(job, SD_DELTA_REC_BYTES);
      if (counts[31:0] + counts[63:32] == 3) three++;
      if (counts[31:0] != 2 || counts[63:32] != 1 || bytes[31:0] != 8191 || bytes[63:32] != 1)
        error($sformatf("job %0d, byte %0d substituted: %0d COPYs, %0d INSERTs, %0d and %0d bytes, expected COPY, INSERT 1, COPY",
                        job, s, counts[31:0], counts[63:32], bytes[31:0], bytes[63:32]));
      if (seen != want) error($sformatf("job %0d, byte %0d substituted: delta %p, expected %p", job, s, seen, want));
      counts = sd_dm_record(job, SD_DELTA_REC_COUNTS);
      if (counts != 64'h1_0000_0002)
        error($sformatf("job %0d: the model gives %0d COPYs and %0d INSERTs", job, counts[31:0], counts[63:32]));
    end
    seen.delete();
    job++;
  end
  if (job != 16) error($sformatf("%0d deltas seen for 16 jobs", job));
  note($sformatf("perf: one substituted byte in a random 8 KiB target, exactly 3 instructions in %0d of %0d jobs, target all",
                 three, job));
endtask

task automatic run_perf_test(input string name, output bit found);
  found = 1;
  case (name)
    "perf_sketch": ctrl_perf_sketch();
    "perf_delta": ctrl_perf_delta(1'b0);
    "perf_edits1": ctrl_perf_delta(1'b1);
    "substitution": ctrl_substitution();
    default: found = 0;
  endcase
endtask
