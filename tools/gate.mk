# Checks of the synthesized and routed netlists: equivalence, gate-level test, reset from X
include tools/equiv.mk

GATE_NETLIST ?= $(SYNTH_OUT)/imc_top/imc_top.v
GATE_OUT     ?= $(BUILD)/gate
GATE_TESTS   ?= partition:1 cold_read:1
GATE_TIMEOUT ?= 7200

# ASAP7 cell models, typical corner, without their timing checks
# The simulator starts every flop of these models at x, so a run is a start from unknown state.
GATE_CELL_DIR    = $(SYNTH_PLATFORM)/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELL_DIR)/*_$(SYNTH_VT)_*.v) $(GATE_CELL_DIR)/empty.v
# GATE_INIT=known starts every cell flop at a random value and every macro word at 0, in place of x
GATE_INIT ?= x
GATE_INIT_FLAGS = $(if $(filter known,$(GATE_INIT)),-initreg random:$(SEED) --x-initial 0)
GATE_SIM = $(SIM) --error-exit 1 --cache $(GATE_OUT)/sim-cache -nospecify --timescale 1ns/1ps \
  $(GATE_INIT_FLAGS) $(GATE_NETLIST) $(GATE_CELL_MODELS)

.PHONY: gate-test gate-reset gate-netlist-exists

gate-netlist-exists:
	@test -f $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) does not exist (make synth)"; exit 2; }
	@for file in $(GATE_CELL_MODELS); do test -f $$file || { echo "gate: $$file is missing"; exit 2; }; done

# Top-level tests on the netlist, without the bound checkers, which name RTL instances
# A test given as NAME:SEED:random starts the netlist from random two-state values, not from x.
gate-test: gate-netlist-exists
	python3 dv/scripts/run_tests.py --out $(GATE_OUT)/runs --jobs 1 --timeout $(GATE_TIMEOUT) \
	  --sim "$(GATE_SIM) -f dv/gate/files.f $(call SIM_TOP,tb_top)" \
	  --random-state "$(call SIM_RANDOM_STATE,{seed},imc_top)" $(GATE_TESTS)

# Reset from x: the RTL without any reset must fail the check, the netlist after reset must pass
gate-reset: gate-netlist-exists
	@mkdir -p $(GATE_OUT)/reset
	@! $(SIM) $(SIM_FLAGS) -f rtl/imc.f -f rtl/macros.f dv/gate/tb_gate_reset.sv \
	  $(call SIM_TOP,tb_gate_reset) +reset_cycles=0 > $(GATE_OUT)/reset/rtl_no_reset.log 2>&1 \
	  || { echo "gate-reset: the check saw no unknown output without reset"; exit 1; }
	@grep -q "RESULT: FAIL reset_x" $(GATE_OUT)/reset/rtl_no_reset.log \
	  || { echo "gate-reset: no result in $(GATE_OUT)/reset/rtl_no_reset.log"; exit 1; }
	@start=$$(date +%s); \
	$(GATE_SIM) -f rtl/macros.f rtl/imc_pkg.sv dv/gate/tb_gate_reset.sv $(call SIM_TOP,tb_gate_reset) \
	  > $(GATE_OUT)/reset/netlist.log 2>&1; rc=$$?; \
	echo "gate-reset: netlist run exit $$rc in $$(( $$(date +%s) - start )) s"; \
	grep "reset_x\|RESULT" $(GATE_OUT)/reset/netlist.log | head -20; \
	test $$rc -eq 0 && grep -q "RESULT: PASS reset_x" $(GATE_OUT)/reset/netlist.log \
	  || { echo "gate-reset: FAILED, see $(GATE_OUT)/reset/netlist.log"; exit 1; }
