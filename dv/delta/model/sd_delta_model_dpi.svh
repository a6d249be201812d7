// Delta engine reference model imports (C in dv/delta/model/sd_delta_model_dpi.c,
// linked from $(BUILD)/delta_model/libsd_delta_model.a of dv/delta/model.mk)
//
// sd_dm_reset     forget every job, the open part and the job's base; jobs
//                 count from 0 again, and the configuration returns to the
//                 reset values (ANCHOR_MASK 0x0F, DELTA_LIMIT 0x1FFFF), as a
//                 reset of the block does: call it at every reset of sd_delta
// sd_dm_config    ANCHOR_MASK (bits 7:0) and DELTA_LIMIT (bits 16:0) for the
//                 jobs that end from now on
// sd_dm_beat      one beat accepted on s_axis; a target part's TLAST completes
//                 a job, whose record and delta are then ready
// sd_dm_jobs      jobs completed since sd_dm_reset
// sd_dm_tag       job tag (the target's TID)
// sd_dm_record    record beat 0 to 7 as m_axis_result_tdata
// sd_dm_has_delta 1 for a delta job (HAS_BASE), which sends a delta
// sd_dm_delta_len delta bytes sent (DELTA_LEN), sd_dm_delta_byte byte index of
//                 them (-1 out of range)
// sd_dm_seen_*    collect the delta bytes the bench saw for the job;
//                 sd_dm_seen_decode returns 1 when they decode against the
//                 job's base, without a format error, to the job's target (its
//                 first 65,536 bytes) or, when the model's record has
//                 OVER_LIMIT, to a prefix of it; 0 otherwise, reason on stderr
// sd_dm_free      release the job's bytes; tag and record stay readable
import "DPI-C" function void sd_dm_reset();
import "DPI-C" function void sd_dm_config(input int anchor_mask, input int delta_limit);
import "DPI-C" function void sd_dm_beat(input int tuser, input int tid, input longint unsigned tdata,
                                        input int tkeep, input int tlast);
import "DPI-C" function int sd_dm_jobs();
import "DPI-C" function int sd_dm_tag(input int job);
import "DPI-C" function longint unsigned sd_dm_record(input int job, input int beat);
import "DPI-C" function int sd_dm_has_delta(input int job);
import "DPI-C" function int sd_dm_delta_len(input int job);
import "DPI-C" function int sd_dm_delta_byte(input int job, input int index);
import "DPI-C" function void sd_dm_seen_clear(input int job);
import "DPI-C" function void sd_dm_seen_byte(input int job, input int value);
import "DPI-C" function int sd_dm_seen_decode(input int job);
import "DPI-C" function void sd_dm_free(input int job);
