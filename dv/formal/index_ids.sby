[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -Irtl/include rtl/index/sd_index_rr.v rtl/index/sd_index_rd.v sd_fv_index_ids.sv --top sd_fv_index_ids
prep -top sd_fv_index_ids
flatten
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_index_ids.sv
