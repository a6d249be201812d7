rtl/index/sd_index_rr.v
rtl/index/sd_index_free.v
rtl/index/sd_index_match.v
rtl/index/sd_index_probe.v
rtl/index/sd_index_wb.v
rtl/index/sd_index_rd.v
rtl/index/sd_index_wr.v
rtl/index/sd_index_post.v
rtl/index/sd_index.v
