rtl/staging/sd_staging.v
rtl/staging/sd_dispatch.v
