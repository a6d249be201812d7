+incdir+rtl/include
-f rtl/common/common.f
-f rtl/delta/delta.f
rtl/sd_delta.v
