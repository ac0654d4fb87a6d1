# Place and route with laypnr under the stock OpenROAD flow (make pnr, make pnr-unit UNIT=name)
# Each unit is synthesized with gatesyn at its layout size, then laid out from syn/pnr/config.mk.

include syn/pnr/units.mk

LAYPNR       ?= $(shell command -v laypnr)
PNR_CONFIG   ?= syn/pnr/config.mk
PNR_OUT      ?= $(BUILD)/pnr
PNR_CORES    ?= 4
PNR_PARALLEL ?= 2
PNR_TIMEOUT  ?= 10800
PNR_SUMMARY  ?= $(PYTHON) syn/pnr/summary.py

# One unit, of the shell variable unit and the pattern stem
# The netlist and its constraints are put in place as the flow's synthesis results, and
# make is told to keep them, so the flow starts at reading the netlist. The flow's make must not
# inherit make pnr's -j and -k, because its steps write files that no rule names.
PNR_RUN = ( set -e; \
  top=imc_$$unit; list=rtl/imc_$$unit.f; out=$(abspath $(PNR_OUT))/$$unit; \
  results=$$out/results/asap7/$$top/base; \
  test -f $$list || { echo "layout: $$list does not exist"; exit 1; }; \
  test -n "$(LAYPNR)" || { echo "layout: laypnr is not on PATH"; exit 1; }; \
  test -f $(FLOW_HOME)/Makefile || { echo "layout: no flow at FLOW_HOME ($(FLOW_HOME))"; exit 1; }; \
  rm -rf $$out; mkdir -p $$out/syn $$results; \
  grep -vxF -f rtl/macros.f $$list > $$out/syn/sources.f; \
  echo "layout: $$top, parameters: $(if $(strip $(PNR_PARAMETERS_$*)),$(strip $(PNR_PARAMETERS_$*)),shipped)" \
    | tee $$out/size.txt; \
  start=$$(date +%s); \
  TMPDIR=/tmp \
  SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" \
  SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
  SYNTH_LEFS="$(SYNTH_LEFS)" \
  SYNTH_RC="$(SYNTH_RC)" \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  SYNTH_DERATE="$(SYNTH_DERATE)" \
  SYNTH_PARAMETERS="$(PNR_PARAMETERS_$*)" \
  timeout $(SYNTH_TIMEOUT) $(SYNTH) tools/synth.tcl $$top $$out/syn/sources.f $$out/syn $(SYNTH_SDC) \
    $(PNR_CORES) $(SYNTH_MEMORY_MAX_BITS) > $$out/syn/synth.log 2>&1 \
  || { echo "layout: synthesis of $$top failed, see $$out/syn/synth.log"; exit 1; }; \
  cp $$out/syn/$$top.v $$results/1_2_yosys.v; \
  cp $(SYNTH_SDC) $$results/1_2_yosys.sdc; \
  MAKEFLAGS= timeout $(PNR_TIMEOUT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$$out FLOW_HOME=$(FLOW_HOME) \
    PNR_TOP=$$top PNR_NETLIST=$$out/syn/$$top.v PNR_ROOT=$(CURDIR) \
    OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish > $$out/flow.log 2>&1 \
  || { tail -20 $$out/flow.log; echo "layout: $$top failed, see $$out/flow.log"; \
       echo "wall_clock_s $$(( $$(date +%s) - start ))" > $$out/wall_clock.txt; exit 1; }; \
  echo "wall_clock_s $$(( $$(date +%s) - start ))" > $$out/wall_clock.txt; \
  cp $$results/6_final.v $$out/final.v; \
  $(PNR_SUMMARY) $$out )

.PHONY: pnr pnr-unit

# Every unit, PNR_PARALLEL at a time, each run whatever the others gave
pnr:
	@$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-,$(PNR_UNITS)); rc=$$?; \
	$(PNR_SUMMARY) $(addprefix $(PNR_OUT)/,$(PNR_UNITS)) || rc=1; exit $$rc

pnr-unit:
	@test -n "$(filter $(UNIT),$(PNR_UNITS))" || { echo "pnr-unit: UNIT must be one of $(PNR_UNITS)"; exit 2; }
	@$(MAKE) --no-print-directory pnr-$(UNIT)

pnr-%:
	@unit=$*; $(PNR_RUN)
