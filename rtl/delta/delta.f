rtl/delta/sd_delta_ingress.v
rtl/delta/sd_delta_anchor.v
rtl/delta/sd_delta_sketch.v
rtl/delta/sd_delta_table.v
rtl/delta/sd_delta_store.v
rtl/delta/sd_delta_match_read.v
rtl/delta/sd_delta_match_out.v
rtl/delta/sd_delta_match.v
rtl/delta/sd_delta_emit.v
rtl/delta/sd_delta_result_fifo.v
rtl/delta/sd_delta_result.v
rtl/delta/sd_delta_regs_counter.v
rtl/delta/sd_delta_regs.v
