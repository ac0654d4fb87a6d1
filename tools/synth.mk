# Synthesis and first timing with gatesyn, ASAP7 slow corner (make synth, make synth-unit UNIT=name)

SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_VT       ?= RVT
SYNTH_THREADS  ?= $(shell nproc)
SYNTH_TIMEOUT  ?= 3600
SYNTH_SDC      ?= syn/imc.sdc
SYNTH_OUT      ?= $(BUILD)/syn
SYNTH_TOP      ?= imc_top
SYNTH_TOP_LIST ?= rtl/imc.f
PYTHON         ?= python3

# Arrays above this size must sit behind the RAM wrappers, as in the layout flow
SYNTH_MEMORY_MAX_BITS ?= 4096

# Share by which the paths between registers are lengthened while the netlist is built
SYNTH_DERATE ?= 0.1

SYNTH_UNITS := alloc memport regs hot xlat cold ingress migrate

# Slow corner libraries
# The platform calls the slow corner WC and its files SS. We read one threshold voltage, RVT
# unless SYNTH_VT says otherwise, and the macros have a single Liberty file for all corners.
SYNTH_LIB_DIR   = $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_VT_TAG    = $(patsubst %VT,%,$(SYNTH_VT))
SYNTH_CELL_LIBS = $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz
SYNTH_MACROS     = $(basename $(notdir $(shell cat rtl/macros.f)))
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_LEFS       = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                   $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_$(SYNTH_VT_TAG)_1x_220121a.lef \
                   $(foreach macro,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lef/$(macro).lef)
SYNTH_RC         = $(SYNTH_PLATFORM)/setRC.tcl

# Cells the layout flow keeps out of the design, as in the platform's DONT_USE_CELLS
SYNTH_DONT_USE  ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# One run, of the shell variables top and list
# The macro models of rtl/macros.f are taken out of the list, so each macro stays a black box
# timed by its Liberty file. The written netlist is then timed again in a second run of the
# tool, with the same libraries, wire model and constraints.
SYNTH_RUN = ( set -e; \
  out=$(SYNTH_OUT)/$$top; \
  test -f $$list || { echo "synthesis: $$list does not exist"; exit 1; }; \
  for file in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(SYNTH_LEFS) $(SYNTH_RC) $(SYNTH_SDC); do \
    test -f $$file || { echo "synthesis: $$file is missing"; exit 1; }; \
  done; \
  mkdir -p $$out; \
  rm -f $$out/*.txt $$out/$$top.v $$out/synth.log $$out/netlist_timing.log; \
  grep -vxF -f rtl/macros.f $$list > $$out/sources.f; \
  echo "synthesis: $$top from $$list, $(SYNTH_THREADS) threads"; \
  export TMPDIR=/tmp \
    SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" \
    SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
    SYNTH_LEFS="$(SYNTH_LEFS)" \
    SYNTH_RC="$(SYNTH_RC)" \
    SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
    SYNTH_DERATE="$(SYNTH_DERATE)"; \
  timeout $(SYNTH_TIMEOUT) $(SYNTH) tools/synth.tcl $$top $$out/sources.f $$out $(SYNTH_SDC) \
    $(SYNTH_THREADS) $(SYNTH_MEMORY_MAX_BITS) > $$out/synth.log 2>&1 \
  || { grep -E 'ERROR|^  at ' $$out/synth.log || true; \
       echo "synthesis: $$top failed, see $$out/synth.log"; exit 1; }; \
  echo "synthesis: timing the netlist of $$top again"; \
  timeout $(SYNTH_TIMEOUT) $(SYNTH) tools/netlist_timing.tcl $$top $$out/$$top.v $$out \
    $(SYNTH_SDC) $(SYNTH_THREADS) > $$out/netlist_timing.log 2>&1 \
  || { grep -E 'ERROR|^  at ' $$out/netlist_timing.log || true; \
       echo "synthesis: timing of the netlist of $$top failed, see $$out/netlist_timing.log"; \
       exit 1; }; \
  $(PYTHON) tools/synth_summary.py $$out $$list )

.PHONY: synth synth-unit synth-units

synth:
	@top=$(SYNTH_TOP); list=$(SYNTH_TOP_LIST); $(SYNTH_RUN)

synth-unit:
	@test -n "$(filter $(UNIT),$(SYNTH_UNITS))" || { echo "synth-unit: UNIT must be one of $(SYNTH_UNITS)"; exit 2; }
	@top=imc_$(UNIT); list=rtl/imc_$(UNIT).f; $(SYNTH_RUN)

# Every unit, each run whatever the one before gave
synth-units:
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
	  top=imc_$$unit; list=rtl/imc_$$unit.f; $(SYNTH_RUN) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synthesis: not met or not run:$$failed"; exit 1; fi
