rtl/common/sd_reset_sync.v
rtl/common/sd_ram_1p.v
rtl/common/sd_ram_1p_model.v
rtl/common/sd_ram_1r1w.v
rtl/common/sd_ram_1r1w_model.v
