[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -Irtl/include -f rtl/common/common.f -f rtl/staging/staging.f sd_fv_grant_order.sv --top sd_fv_grant_order
prep -top sd_fv_grant_order
flatten
cutpoint w:u_dispatch.bld_slot_free
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_grant_order.sv
