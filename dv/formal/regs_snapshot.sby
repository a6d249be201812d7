[options]
mode prove

[engines]
abc pdr

[script]
read_slang -Irtl/include rtl/record/sd_regs_counter.v rtl/record/sd_regs.v sd_fv_regs_snapshot.sv --top sd_fv_regs_snapshot
prep -top sd_fv_regs_snapshot
flatten
cutpoint w:u_regs.g_counter*.u_counter.cnt_low w:u_regs.g_counter*.u_counter.cnt_high
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_regs_snapshot.sv
