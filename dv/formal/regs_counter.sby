[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -Irtl/include rtl/record/sd_regs_counter.v sd_fv_regs_counter.sv --top sd_fv_regs_counter
prep -top sd_fv_regs_counter

[files]
rtl
dv/formal/sd_fv_regs_counter.sv
