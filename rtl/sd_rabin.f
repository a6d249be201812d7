+define+SD_BUILD_RABIN
+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ingress/ingress.f
rtl/loop/sd_rabin_step.v
-f rtl/loop/loop.f
-f rtl/staging/staging.f
-f rtl/sha/sha.f
-f rtl/index/index.f
-f rtl/record/record.f
rtl/sd_top.v
