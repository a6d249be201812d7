rtl/record/sd_record_table.v
rtl/record/sd_record.v
rtl/record/sd_regs_counter.v
rtl/record/sd_regs.v
