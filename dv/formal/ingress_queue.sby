[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -Irtl/include -f rtl/common/common.f rtl/ingress/sd_ingress.v sd_fv_ingress_queue.sv --top sd_fv_ingress_queue
prep -top sd_fv_ingress_queue
flatten
cutpoint w:u_ingress.mrg_valid_q w:u_ingress.mrg_live_q w:u_ingress.mrg_last_q w:u_ingress.mrg_tid_q w:u_ingress.mrg_total_q w:u_ingress.mrg_residue_len_q w:u_ingress.mrg_residue_q w:u_ingress.mrg_data_q
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_ingress_queue.sv
