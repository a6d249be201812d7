[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -Irtl/include -f rtl/common/common.f rtl/ingress/sd_ingress.v sd_fv_ingress_merge.sv --top sd_fv_ingress_merge
prep -top sd_fv_ingress_merge
flatten
cutpoint w:u_ingress.mrg_stall
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_ingress_merge.sv
