[options]
mode prove

[engines]
abc pdr

[script]
read_slang -Irtl/include -f rtl/sha/sha.f sd_fv_sha_engine.sv --top sd_fv_sha_engine
prep -top sd_fv_sha_engine
setundef -anyseq

[files]
rtl
dv/formal/sd_fv_sha_engine.sv
