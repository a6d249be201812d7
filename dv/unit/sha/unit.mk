# SHA-256 bank unit bench
SHA_BUILD := $(BUILD)/sha
SHA_UNIT_BIN := $(SHA_BUILD)/unit/Vtb_sha_bank
SHA_RTL := $(shell cat rtl/sha/sha.f)
SHA_TB := dv/sva/sd_sha_checker.sv dv/unit/sha/tb_sha_bank.sv

# The model is C, so we compile it with gcc and hand Verilator the archive.
$(SHA_BUILD)/libsd_model.a: $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(SHA_BUILD)/model
	@rm -f $(SHA_BUILD)/model/*.o $@
	for src in $(MODEL_SRCS); do \
	  gcc $(MODEL_CFLAGS) -c $$src -o $(SHA_BUILD)/model/$$(basename $$src .c).o; \
	done
	ar rcs $@ $(SHA_BUILD)/model/*.o

$(SHA_UNIT_BIN): $(SHA_RTL) $(SHA_TB) dv/model/sd_model_dpi.svh $(SHA_BUILD)/libsd_model.a \
		$(wildcard rtl/include/*.vh)
	$(VERILATOR) $(VSIM_FLAGS) -Idv/model +define+SD_BUILD_RABIN \
	  --top-module tb_sha_bank -Mdir $(SHA_BUILD)/unit -o Vtb_sha_bank \
	  $(SHA_RTL) $(SHA_TB) $(abspath $(SHA_BUILD)/libsd_model.a) -LDFLAGS -lcrypto

unit-sha: $(SHA_UNIT_BIN)
	dv/bin/run_test.sh unit_sha 300 $(SHA_UNIT_BIN) +test=unit_sha +seed=1 \
	  +verilator+rand+reset+2 +verilator+seed+1

UNIT_TESTS += unit-sha
.PHONY: unit-sha
