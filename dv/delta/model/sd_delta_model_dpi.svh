// Delta engine reference model imports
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
