rtl/sha/sd_sha_slot.v
rtl/sha/sd_sha_engine.v
rtl/sha/sd_sha_bank.v
