[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -Irtl/include rtl/staging/sd_tag_pool.v sd_fv_tag_pool.sv --top sd_fv_tag_pool
prep -top sd_fv_tag_pool

[files]
rtl
dv/formal/sd_fv_tag_pool.sv
