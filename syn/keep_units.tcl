# Keep the units of the top as modules so that stat can count each one.
# The slang frontend names every elaborated module after its instance path.
if {[info exists ::env(SD_TOP)] && $::env(SD_TOP) eq "sd_delta"} {
  foreach unit {sd_delta_ingress sd_delta_anchor sd_delta_sketch sd_delta_table sd_delta_store
                sd_delta_match sd_delta_emit sd_delta_result sd_delta_regs} {
    setattr -mod -set keep_hierarchy 1 "${unit}\$sd_delta.*"
  }
} else {
  foreach unit {sd_regs sd_ingress sd_issue sd_context sd_loop sd_staging sd_sha_bank sd_index sd_record} {
    setattr -mod -set keep_hierarchy 1 "${unit}\$sd_top.*"
  }
}
