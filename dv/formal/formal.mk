# Formal proofs, one SymbiYosys run per .sby file in dv/formal

FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := tag_pool ingress_merge ingress_queue issue_fair record_fair sha_engine sha_bank \
	grant_order regs_counter regs_snapshot index_ids
FORMAL_TIMEOUT ?= 600
SBY ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: all proofs passed"

# sby exits with 0 only when every task of the file ends as expected, so an
# error, a failed or undecided proof and the timeout all fail the target.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); rc=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_BUILD)/$* dv/formal/$*.sby \
	  >$(FORMAL_BUILD)/$*.log 2>&1 || rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ]; then \
	  echo "PASS formal_$* $${secs}s"; \
	else \
	  echo "FAIL formal_$* $${secs}s, status $$rc, log $(FORMAL_BUILD)/$*.log"; \
	  grep -E "summary|DONE|ERROR" $(FORMAL_BUILD)/$*.log | tail -n 8; \
	  exit 1; \
	fi
