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
bound: smtbmc bitwuzla
tight: smtbmc bitwuzla

[script]
bound: read_slang -Irtl/include rtl/ingress/sd_issue.v sd_fv_issue_fair.sv --top sd_fv_issue_fair -G WAIT_MAX=22
tight: read_slang -Irtl/include rtl/ingress/sd_issue.v sd_fv_issue_fair.sv --top sd_fv_issue_fair -G WAIT_MAX=21 -G STRENGTHEN=0
prep -top sd_fv_issue_fair
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_issue_fair.sv
