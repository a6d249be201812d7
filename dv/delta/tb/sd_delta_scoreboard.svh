// Delta and record checks against the reference model

// One job as it left the block, kept when the scoreboard logs
class sd_delta_result;
  int          job;
  bit   [ 7:0] tag;
  bit   [63:0] record[SD_DELTA_RECORD_BEATS];
  int          delta_len;
  byte unsigned delta[$];
  longint      record_cycle;
endclass

class sd_delta_scoreboard;
  typedef struct {
    bit [63:0] data;
    bit [7:0]  keep;
    bit [7:0]  id;
    bit        last;
    longint    cycle;
  } out_beat_t;

  out_beat_t      delta_beats     [$];
  out_beat_t      record_beats    [$];

  // record side: next job and beat
  int             record_job;
  int             record_beat;
  bit [63:0]      record_data     [SD_DELTA_RECORD_BEATS];

  // delta side: the job being checked (-1 between deltas) and the next job to look at
  int             delta_job;
  int             delta_scan;
  int             delta_pos;
  int             delta_len;
  int             delta_beat;
  bit             delta_bad;

  bit             record_done     [int];
  bit             delta_done      [int];

  // tallies of the records checked, in counter order
  longint unsigned totals         [SD_DELTA_NUM_COUNTERS];
  longint         records_checked;
  longint         deltas_checked;
  longint         delta_bytes_checked;
  longint         last_output_cycle;
  int             status_seen     [SD_DELTA_STATUS_W];
  int             last_keep_seen  [9];

  bit             keep_log;
  sd_delta_result results         [$];
  sd_delta_result result_of_job   [int];

  function new();
    clear();
  endfunction

  // After a reset of the block, or with the model reset, everything starts over.
  function void clear();
    delta_beats.delete();
    record_beats.delete();
    record_job = 0;
    record_beat = 0;
    delta_job = -1;
    delta_scan = 0;
    delta_pos = 0;
    delta_beat = 0;
    delta_bad = 0;
    record_done.delete();
    delta_done.delete();
    result_of_job.delete();
    foreach (totals[i]) totals[i] = 0;
  endfunction

  function string job_text(int job);
    return $sformatf("job %0d tag %0d", job, sd_dm_tag(job));
  endfunction

  function void release_job(int job);
    if (record_done.exists(job) && delta_done.exists(job)) begin
      record_done.delete(job);
      delta_done.delete(job);
      sd_dm_free(job);
    end
  endfunction

  // Logged jobs in the order their first output was checked
  function sd_delta_result log_entry(int job);
    if (!result_of_job.exists(job)) begin
      sd_delta_result result = new();
      result.job = job;
      result.tag = 8'(sd_dm_tag(job));
      result_of_job[job] = result;
      results.push_back(result);
    end
    return result_of_job[job];
  endfunction

  // Output side, called by the sinks

  function void delta_beat_in(bit [63:0] data, bit [7:0] keep, bit [7:0] id, bit last, longint cycle);
    out_beat_t beat = '{data, keep, id, last, cycle};
    delta_beats.push_back(beat);
    last_output_cycle = cycle;
    check_deltas();
  endfunction

  function void record_beat_in(bit [63:0] data, bit [7:0] id, bit last, longint cycle);
    out_beat_t beat = '{data, 8'hFF, id, last, cycle};
    record_beats.push_back(beat);
    last_output_cycle = cycle;
    check_records();
  endfunction

  // Input side: the model has framed more jobs
  function void jobs_grew();
    check_deltas();
    check_records();
  endfunction

  // Sketch jobs send no delta, so the delta side skips them.
  function void skip_sketch_jobs();
    int jobs = sd_dm_jobs();
    while (delta_job < 0 && delta_scan < jobs && !sd_dm_has_delta(delta_scan)) begin
      delta_done[delta_scan] = 1;
      release_job(delta_scan);
      delta_scan++;
    end
  endfunction

  function void check_deltas();
    while (delta_beats.size() > 0) begin
      out_beat_t beat;
      int count;
      int tag;
      bit expect_last;
      skip_sketch_jobs();
      if (delta_job < 0) begin
        if (delta_scan >= sd_dm_jobs()) break;
        delta_job = delta_scan++;
        delta_len = sd_dm_delta_len(delta_job);
        delta_pos = 0;
        delta_beat = 0;
        delta_bad = 0;
        sd_dm_seen_clear(delta_job);
      end
      beat = delta_beats.pop_front();
      tag = sd_dm_tag(delta_job);
      count = $countones(beat.keep);
      expect_last = delta_len - delta_pos < 8;

      if (beat.id != tag && !delta_bad) begin
        error($sformatf("delta beat %0d of %s has TID %0d", delta_beat, job_text(delta_job), beat.id));
        delta_bad = 1;
      end
      if (beat.last) begin
        if (beat.keep & (beat.keep + 8'd1) || beat.keep == 8'hFF)
          error($sformatf("last delta beat of %s has TKEEP %08b", job_text(delta_job), beat.keep));
        last_keep_seen[count]++;
      end else if (beat.keep != 8'hFF)
        error($sformatf("delta beat %0d of %s has TKEEP %08b without TLAST", delta_beat,
                        job_text(delta_job), beat.keep));
      if (beat.last != expect_last && !delta_bad) begin
        error($sformatf("delta of %s: TLAST %0d on beat %0d at byte %0d, the model's delta is %0d bytes",
                        job_text(delta_job), beat.last, delta_beat, delta_pos, delta_len));
        delta_bad = 1;
      end
      for (int lane = 0; lane < 8; lane++) begin
        bit [7:0] value = beat.data[8*lane+:8];
        if (!beat.keep[lane]) begin
          if (value != 0) begin
            error($sformatf("delta beat %0d of %s: unkept lane %0d holds %02h", delta_beat,
                            job_text(delta_job), lane, value));
          end
          continue;
        end
        if (!delta_bad) begin
          int want = sd_dm_delta_byte(delta_job, delta_pos);
          if (want != int'(value)) begin
            error($sformatf("delta of %s: byte %0d (beat %0d lane %0d) is %02h, the model has %s",
                            job_text(delta_job), delta_pos, delta_beat, lane, value,
                            want < 0 ? "no byte there" : $sformatf("%02h", want)));
            delta_bad = 1;
          end
        end
        sd_dm_seen_byte(delta_job, value);
        if (keep_log) log_entry(delta_job).delta.push_back(value);
        delta_pos++;
      end
      delta_beat++;
      delta_bytes_checked += count;

      if (beat.last) begin
        if (delta_pos != delta_len && !delta_bad)
          error($sformatf("delta of %s ends after %0d bytes, the model's is %0d", job_text(delta_job),
                          delta_pos, delta_len));
        if (!sd_dm_seen_decode(delta_job))
          error($sformatf("delta of %s (%0d bytes) does not decode to the target against its base",
                          job_text(delta_job), delta_pos));
        deltas_checked++;
        if (keep_log) void'(log_entry(delta_job));
        delta_done[delta_job] = 1;
        release_job(delta_job);
        delta_job = -1;
      end
    end
    skip_sketch_jobs();
  endfunction

  function string field_text(int beat, bit [63:0] seen, bit [63:0] want);
    string names[SD_DELTA_RECORD_BEATS][2] = '{
        '{"STATUS", "DELTA_LEN"},
        '{"BASE_LEN", "TARGET_LEN"},
        '{"COPIES", "INSERTS"},
        '{"COPY_BYTES", "INSERT_BYTES"},
        '{"ANCHORS", "bits 63:32"},
        '{"SF0 low", "SF0 high"},
        '{"SF1 low", "SF1 high"},
        '{"SF2 low", "SF2 high"}
    };
    string text = "";
    for (int half = 0; half < 2; half++)
      if (seen[32*half+:32] != want[32*half+:32])
        text = {text, $sformatf(" %s %0d (%08h), model %0d (%08h)", names[beat][half],
                                seen[32*half+:32], seen[32*half+:32], want[32*half+:32],
                                want[32*half+:32])};
    return text;
  endfunction

  function void check_records();
    while (record_beats.size() > 0 && record_job < sd_dm_jobs()) begin
      out_beat_t beat = record_beats.pop_front();
      bit [63:0] want = sd_dm_record(record_job, record_beat);
      int tag = sd_dm_tag(record_job);
      if (beat.id != tag)
        error($sformatf("record beat %0d of %s has TID %0d", record_beat, job_text(record_job), beat.id));
      if (beat.last != (record_beat == SD_DELTA_RECORD_BEATS - 1))
        error($sformatf("record beat %0d of %s has TLAST %0d", record_beat, job_text(record_job),
                        beat.last));
      if (beat.data != want) begin
        error($sformatf("record beat %0d of %s:%s", record_beat, job_text(record_job),
                        field_text(record_beat, beat.data, want)));
      end
      record_data[record_beat] = beat.data;
      record_beat++;
      if (record_beat == SD_DELTA_RECORD_BEATS) begin
        record_closed(beat.cycle);
        record_beat = 0;
            record_job++;
      end
    end
  endfunction

  function void record_closed(longint cycle);
    bit [63:0] r[SD_DELTA_RECORD_BEATS];
    bit [15:0] status;
    for (int b = 0; b < SD_DELTA_RECORD_BEATS; b++) r[b] = sd_dm_record(record_job, b);
    status = r[SD_DELTA_REC_STATUS][15:0];
    totals[SD_DELTA_CNT_JOBS] += 1;
    totals[SD_DELTA_CNT_BASE_BYTES] += r[SD_DELTA_REC_LENGTHS][31:0];
    totals[SD_DELTA_CNT_TARGET_BYTES] += r[SD_DELTA_REC_LENGTHS][63:32];
    totals[SD_DELTA_CNT_DELTA_BYTES] += r[SD_DELTA_REC_STATUS][63:32];
    totals[SD_DELTA_CNT_COPIES] += r[SD_DELTA_REC_COUNTS][31:0];
    totals[SD_DELTA_CNT_INSERTS] += r[SD_DELTA_REC_COUNTS][63:32];
    totals[SD_DELTA_CNT_COPY_BYTES] += r[SD_DELTA_REC_BYTES][31:0];
    totals[SD_DELTA_CNT_OVER_LIMIT] += status[SD_DELTA_ST_OVER_LIMIT];
    totals[SD_DELTA_CNT_TOO_LONG] += status[SD_DELTA_ST_BASE_TOO_LONG] | status[SD_DELTA_ST_TARGET_TOO_LONG];
    for (int b = 0; b < SD_DELTA_STATUS_W; b++) status_seen[b] += status[b];
    records_checked++;
    if (keep_log) begin
      sd_delta_result result = log_entry(record_job);
      result.record = record_data;
      result.delta_len = int'(r[SD_DELTA_REC_STATUS][63:32]);
      result.record_cycle = cycle;
    end
    record_done[record_job] = 1;
    release_job(record_job);
  endfunction

  // Every job the model framed has its record and, for a delta job, its
  // delta checked, and no beat waits for a job.
  function bit drained();
    skip_sketch_jobs();
    return record_job == sd_dm_jobs() && record_beat == 0 && delta_job < 0 &&
           delta_scan == sd_dm_jobs() && delta_beats.size() == 0 && record_beats.size() == 0;
  endfunction

  function string pending_summary();
    return $sformatf("model jobs %0d, records checked to job %0d beat %0d, deltas to job %0d (open %0d at byte %0d), %0d delta and %0d record beats waiting for a job",
                     sd_dm_jobs(), record_job, record_beat, delta_scan, delta_job, delta_pos,
                     delta_beats.size(), record_beats.size());
  endfunction
endclass
