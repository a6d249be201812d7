rtl/sha/sd_sha_bank.v
rtl/sha/sd_sha_engine.v
