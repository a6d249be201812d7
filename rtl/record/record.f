rtl/record/sd_record.v
rtl/record/sd_regs.v
