# Keep the units of sd_top as modules so that stat can count each one.
# The slang frontend names every elaborated module after its instance path.
foreach unit {sd_regs sd_ingress sd_issue sd_context sd_loop sd_staging sd_sha_bank sd_index sd_record} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$sd_top.*"
}
