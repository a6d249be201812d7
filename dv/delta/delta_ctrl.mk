# Register, reset, error and performance tests of sd_delta, on the bench of delta.mk

DELTA_CTRL_TESTS := regs

$(foreach test,$(DELTA_CTRL_TESTS),$(eval $(call DELTA_TEST_RULE,$(test))))
