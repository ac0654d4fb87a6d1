# Sunstone-IMC build targets
SHELL := /bin/bash
BUILD ?= build
SEED  ?= 1

include tools/flow.mk
-include tools/synth.mk
-include tools/pnr.mk
-include tools/gate.mk

RTL_F       := rtl/imc.f
VERILATOR   ?= verilator
SLANG       ?= slang

-include model/model.mk
-include dv/unit/*/*.mk
-include dv/dv.mk
-include dv/coverage.mk
-include dv/mutants/mutants.mk
-include formal/formal.mk

.PHONY: all lint test elab ci

all: lint test elab

# Lint each shipped build with Verilator and slang
LINT_BUILDS := imc_top:rtl/imc.f imc_cold:rtl/imc_cold.f

lint:
	@mkdir -p $(BUILD)/lint
	@for pair in $(LINT_BUILDS); do \
	  top=$${pair%%:*}; list=$${pair#*:}; log=$(BUILD)/lint/$$top; \
	  $(VERILATOR) --lint-only -Wall --top-module $$top rtl/lint_waivers.vlt -f $$list -f rtl/macros.f \
	    > $$log.verilator.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || grep -q '%Warning\|%Error' $$log.verilator.log; then \
	    cat $$log.verilator.log; echo "lint: $$top FAILED (Verilator)"; exit 1; fi; \
	  $(SLANG) -q --top $$top -f $$list -f rtl/macros.f > $$log.slang.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || grep -q 'warning\|error' $$log.slang.log; then \
	    cat $$log.slang.log; echo "lint: $$top FAILED (slang)"; exit 1; fi; \
	  echo "lint: $$top clean"; \
	done

MUTANT_UNITS := alloc cold hot ingress memport migrate regs xlat

# Top-level tests in the simulator and in Verilator, and the testbench's own checks
test: test-top test-top-verilator test-dv-selftest
lint: lint-dv

# Make starts prerequisites in their order, so the longest chains come first: the top-level
# Verilator build ahead of its runs and coverage, the migration unit's Verilator build, then the
# proofs and the simulator's runs
ci: $(DV_VERILATOR_BIN) test-migrate-verilator formal test-top mutants lint test elab coverage

# Synthesis read of the whole design and of the codec, which joins the top later
elab:
	@mkdir -p $(BUILD)/elab
	@for pair in imc_top:rtl/imc.f imc_cold:rtl/imc_cold.f; do \
	  top=$${pair%%:*}; list=$${pair#*:}; log=$(BUILD)/elab/$$top.log; \
	  $(call ELAB_CMD,$$top,$$list) > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || grep -q -i '^warning\|^error' $$log; then cat $$log; echo "elab: $$top FAILED"; exit 1; fi; \
	  echo "elab: $$top clean"; \
	done
