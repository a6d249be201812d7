[tasks]
bound
tight

[options]
bound: mode prove
bound: depth 2
tight: mode bmc
tight: depth 40
tight: expect fail

[engines]
smtbmc bitwuzla

[script]
bound: read_slang -Irtl/include -f rtl/common/common.f -f rtl/record/record.f sd_fv_record_fair.sv --top sd_fv_record_fair -G PASS_MAX=15
tight: read_slang -Irtl/include -f rtl/common/common.f -f rtl/record/record.f sd_fv_record_fair.sv --top sd_fv_record_fair -G PASS_MAX=14 -G STRENGTHEN=0
prep -top sd_fv_record_fair
flatten
cutpoint w:u_record.stream_ready w:u_record.read_dropped w:u_record.read_kind
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_record_fair.sv
