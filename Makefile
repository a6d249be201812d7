# Stord-CDC build, lint and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := test

BUILD ?= build
BUILDS := rabin gear
JOBS ?= $(shell nproc)
export BUILD

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Simulation builds share one option set. It is expanded late, so a build
# can set its own BUILD_JOBS. The RTL has no timescale of its own, so it takes
# the benches' 1ns/1ps, and the C++ compile runs silent.
BUILD_JOBS = $(JOBS)
VSIM_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --timescale 1ns/1ps -O2 --build-jobs $(BUILD_JOBS) \
	-MAKEFLAGS -s -CFLAGS "-O2 -std=c++17" -Irtl/include
MODEL_SRCS := $(wildcard dv/model/*.c)
MODEL_CFLAGS := -O2 -Wall -Wextra -std=c11 -Idv/model
MODEL_LIBS := -lcrypto

TESTS :=
UNIT_TESTS :=

.PHONY: all help lint elab test test-model test-unit test-top synth synth-units model perf mutants clean
all: lint elab test

help:
	@echo "make test          model self-test, unit benches, top-level tests (the default)"
	@echo "make -j4 JOBS=2 test  the same in parallel, two compile jobs per build"
	@echo "make lint | elab | perf | formal | coverage | mutants | model"
	@echo "make synth | synth-units | pnr | netlist   sign-off of both blocks, need FLOW_HOME"
	@echo "make synth-delta | synth-units-delta   the delta engine alone, need FLOW_HOME"
	@echo "make coverage-delta | formal-delta | delta-mutants   the delta engine's coverage, proofs and planted faults"
	@echo "make -j2 JOBS=2 sweep-delta   the delta engine's random tests on seeds 2 to 20, not in CI"
	@echo "make delta-netlist | delta-netlist-x | delta-netlist-test   the delta engine's netlist tests, need FLOW_HOME"
	@echo "make clean         remove $(BUILD)"
	@echo "options: BUILD=<dir> (now $(BUILD)), JOBS=<n> (now $(JOBS)), TOP_SEED=<n>"
	@echo "unit tests: $(UNIT_TESTS)" | fold -s -w 80
	@echo "top-level tests: top_rabin_<name> and top_gear_<name>, for <name> in" \
	  $(PERF_TESTS) $(TOP_TESTS) | fold -s -w 80

# lint: Verilator -Wall and slang on each shipped build. Unused parameters are
# waived in both tools because every module includes the shared localparam
# files whole; rtl/lint/verilator.vlt holds the other waivers with reasons.
LINT_VERILATOR := --lint-only -Wall -Wno-UNUSEDPARAM rtl/lint/verilator.vlt
LINT_SLANG := -q -Weverything -Wno-unused-parameter --error-limit=0
# The layout harnesses under syn/pnr read the Rabin sources with every other
# top module, which slang would report as unused.
LINT_HARNESSES := sd_pnr_front sd_pnr_index_match sd_pnr_index_rd sd_pnr_index_wr sd_pnr_index_post
# A stand-in under syn/pnr/stand_in takes the place of a module in one layout
# run, so it is linted in that run's file list (run:top) at the full sizes.
LINT_STAND_INS := staging:sd_staging

lint:
	@for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) $(LINT_VERILATOR) -f rtl/sd_$$b.f --top-module sd_top; \
	  echo "lint: slang $$b"; \
	  $(SLANG) $(LINT_SLANG) -Werror -f rtl/sd_$$b.f --top sd_top; \
	done
	@echo "lint: verilator delta"
	@$(VERILATOR) $(LINT_VERILATOR) -f rtl/sd_delta.f --top-module sd_delta
	@echo "lint: slang delta"
	@$(SLANG) $(LINT_SLANG) -Werror -f rtl/sd_delta.f --top sd_delta
	@for top in $(LINT_HARNESSES); do \
	  echo "lint: layout harness $$top"; \
	  $(VERILATOR) $(LINT_VERILATOR) -f rtl/sd_rabin.f syn/pnr/*.v --top-module $$top; \
	  $(SLANG) $(LINT_SLANG) -Wno-unused-def -Werror -f rtl/sd_rabin.f syn/pnr/*.v --top $$top; \
	done
	@for run_top in $(LINT_STAND_INS); do \
	  run=$${run_top%:*}; top=$${run_top#*:}; list=$(BUILD)/lint/$$run.f; \
	  echo "lint: layout stand-in run $$run"; \
	  bash syn/pnr/run.sh -l $(BUILD)/lint/pnr $$run; \
	  sed "s|^$(CURDIR)/||" $(BUILD)/lint/pnr/$$run/files.txt > $$list; \
	  $(VERILATOR) $(LINT_VERILATOR) +define+SD_BUILD_RABIN -Irtl/include -f $$list --top-module $$top; \
	  $(SLANG) $(LINT_SLANG) -Wno-unused-def -Werror -DSD_BUILD_RABIN -Irtl/include -f $$list --top $$top; \
	done

# elab: Yosys reads each build whole and fails on latches, loops and bad nets
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$b.log -p "read_slang -f rtl/sd_$$b.f --top sd_top; script syn/elab.ys" \
	    || { echo "elab: $$b FAILED"; exit 1; }; \
	done
	@echo "elab: delta"
	@$(YOSYS) -q -l $(BUILD)/elab/delta.log -p "read_slang -f rtl/sd_delta.f --top sd_delta; script syn/elab.ys" \
	  || { echo "elab: delta FAILED"; exit 1; }

# The top-level builds are the longest jobs, so make starts them first.
test: test-top test-unit test-model
	@echo "test: every test passed, verdicts in $(BUILD)/results, logs in $(BUILD)/logs"

# reference model self-test
$(BUILD)/model/sd_model_selftest: $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	gcc $(MODEL_CFLAGS) -DSD_MODEL_SELFTEST -o $@ $(MODEL_SRCS) $(MODEL_LIBS)

test-model: $(BUILD)/model/sd_model_selftest
	dv/bin/run_test.sh model_selftest 120 $(BUILD)/model/sd_model_selftest

-include $(wildcard dv/unit/*/unit.mk)
-include $(wildcard dv/tests/*.mk)
-include $(sort $(wildcard dv/delta/*.mk))
-include $(sort $(wildcard dv/delta/unit/*/unit.mk))
-include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/netlist/netlist.mk

test-unit: $(UNIT_TESTS)

test-top: $(TESTS)

# synth: the stock flow on each build of sd_top and on the delta engine in
# turn, one at a time to bound memory. synth-units keeps the units as modules
# to count their cells.
SD_BUILD ?= $(BUILDS) delta

synth:
	@status=0; for b in $(SD_BUILD); do \
	  bash syn/synth.sh $(BUILD)/synth/$$b $$b flat || status=1; \
	done; exit $$status

synth-units:
	@status=0; for b in $(SD_BUILD); do \
	  bash syn/synth.sh $(BUILD)/synth_units/$$b $$b units || status=1; \
	done; exit $$status

# the delta engine, a block of its own
.PHONY: synth-delta synth-units-delta
synth-delta:
	bash syn/synth.sh $(BUILD)/synth/delta delta flat

synth-units-delta:
	bash syn/synth.sh $(BUILD)/synth_units/delta delta units

model:
	bash dv/murphi/run.sh $(BUILD)/murphi $(JOBS)

# Unit layouts of both blocks on ASAP7, then the netlist tests of both builds
# and of the delta engine on the netlists of make synth. Hours long, so not
# part of CI. Every part runs, and any failure fails the target.
# A netlist must come from the committed RTL of HEAD, and a netlist test on
# the known-failures list fails here too, because run_test.sh lets it pass.
.PHONY: pnr
pnr:
	@status=0; \
	bash syn/pnr/run.sh $(BUILD)/pnr || status=1; \
	for b in $(BUILDS) delta; do \
	  commit=$$(sed -n 's/^commit //p' $(BUILD)/synth/$$b/summary_$${b}_flat.txt 2>/dev/null || true); \
	  git diff --quiet "$${commit:-none}" HEAD -- rtl 2>/dev/null \
	    || { echo "pnr: the $$b netlist is not of the RTL at HEAD ($${commit:-no summary}), run make synth"; status=1; }; \
	done; \
	mkdir -p $(BUILD)/results; touch $(BUILD)/results/pnr_netlist.start; \
	for b in $(BUILDS); do $(MAKE) --no-print-directory netlist NETLIST_BUILD=$$b || status=1; done; \
	$(MAKE) --no-print-directory delta-netlist || status=1; \
	for verdict in $$(find $(BUILD)/results -name 'netlist_*' -newer $(BUILD)/results/pnr_netlist.start); do \
	  grep -q '^PASS ' $$verdict || { echo "pnr: $$(cat $$verdict) does not sign off"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
