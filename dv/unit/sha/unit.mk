# SHA-256 bank unit bench
SHA_UNIT_DIR := $(BUILD)/sha/unit
SHA_UNIT_BIN := $(SHA_UNIT_DIR)/Vtb_sha_bank
SHA_UNIT_SRCS := $(shell cat rtl/sha/sha.f) dv/sva/sd_sha_checker.sv dv/unit/sha/tb_sha_bank.sv \
	dv/unit/sha/sd_sha_ref.c

UNIT_TESTS += unit-sha

$(SHA_UNIT_BIN): $(SHA_UNIT_SRCS) $(wildcard rtl/include/*.vh)
	@mkdir -p $(SHA_UNIT_DIR)
	$(VERILATOR) $(VSIM_FLAGS) +define+SD_BUILD_RABIN -Mdir $(SHA_UNIT_DIR) -o Vtb_sha_bank \
	  --top-module tb_sha_bank $(SHA_UNIT_SRCS) -LDFLAGS -lcrypto

.PHONY: unit-sha
unit-sha: $(SHA_UNIT_BIN)
	dv/bin/run_test.sh unit_sha 600 $(SHA_UNIT_BIN) +test=unit_sha +seed=1 +verilator+seed+1 +verilator+rand+reset+2
