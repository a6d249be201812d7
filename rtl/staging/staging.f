rtl/staging/sd_tag_pool.v
rtl/staging/sd_block_builder.v
rtl/staging/sd_dispatch.v
rtl/staging/sd_staging.v
