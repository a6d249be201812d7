rtl/loop/sd_loop.v
rtl/loop/sd_loop_stage.v
