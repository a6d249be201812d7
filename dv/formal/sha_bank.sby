[options]
mode prove

[engines]
abc pdr

[script]
read_slang -Irtl/include -f rtl/sha/sha.f sd_fv_sha_bank.sv --top sd_fv_sha_bank
prep -top sd_fv_sha_bank
flatten
cutpoint w:u_bank.sha_engine_dig_valid w:u_bank.sha_engine_dig_slot w:u_bank.sha_engine_dig_tag
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_sha_bank.sv
