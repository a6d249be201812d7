rtl/index/sd_index.v
