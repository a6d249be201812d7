`verilator_config
// Waivers for the lint target, each with its reason.

// The synchronizer's last stage is the block's reset, so its flops are both
// data to the next stage and the asynchronous reset of everything else.
lint_off -rule SYNCASYNCNET -file "rtl/common/sd_reset_sync.v"
