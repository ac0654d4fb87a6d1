# Equivalence of netlists to the RTL with eqcheck
#   make equiv UNIT=name NETLIST=path [PARAMS="NAME=VALUE .."] [STAGES=dir] [EQ_NAME=run]
#   make equiv-synth UNIT=name [PARAMS=..]     netlist and stages for eqcheck
#   make equiv-units                            both, for every unit at shipped size

EQCHECK     ?= eqcheck
EQ_OUT      ?= $(BUILD)/eq
EQ_THREADS  ?= 4
EQ_WALL     ?= 3600
EQ_NAME     ?= $(UNIT)
EQ_UNITS    ?= $(SYNTH_UNITS)

# UNIT=top is the whole design
eq_top  = $(if $(filter top,$(1)),imc_top,imc_$(1))
eq_list = $(if $(filter top,$(1)),rtl/imc.f,rtl/imc_$(1).f)

EQ_MACRO_NAMES = $(basename $(notdir $(shell cat rtl/macros.f)))
EQ_PARAM_FLAGS = $(foreach setting,$(PARAMS),-G $(setting))
# The macros' Liberty files define them as cells without a function, so both designs keep them
# as boxes. The box file of the reference stays out of the job, because eqcheck refuses a module
# that a library also defines, and without the Liberty cells it cannot read the stages.
EQ_LIBS        = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# Reference: the unit's sources with the macro models as black boxes
# The macros are compared at their pins, so their models are read only for their ports.
EQ_REF = $(SYNTH) ref --top $(1) --ignore-assertions $(EQ_PARAM_FLAGS) \
  $(foreach macro,$(EQ_MACRO_NAMES),--blackbox $(macro)) \
  --findings $(2)/findings.txt -o $(2)/ref.v $(3) $(shell cat rtl/macros.f)

# Synthesis for the proof
# The libraries, constraints, cells kept out, polarity rule, memory limit and derate are those
# of make synth. The stages of the run guide eqcheck, so they are written beside the netlist.
EQ_SYNTH = TMPDIR=/tmp $(SYNTH) --top $(1) $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
  --sdc $(SYNTH_SDC) $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --same-polarity \
  --mem-max-bits $(SYNTH_MEMORY_MAX_BITS) --figures 'derate $(SYNTH_DERATE)' --ignore-assertions \
  --threads $(SYNTH_THREADS) $(EQ_PARAM_FLAGS) --stages $(2)/stages -o $(2)/$(1).v $(3)

.PHONY: equiv equiv-synth equiv-units

equiv-synth:
	@test -n "$(UNIT)" || { echo "equiv-synth: UNIT is not set"; exit 2; }
	@top=$(call eq_top,$(UNIT)); list=$(call eq_list,$(UNIT)); out=$(EQ_OUT)/synth/$(EQ_NAME); \
	test -f $$list || { echo "equiv-synth: $$list does not exist"; exit 2; }; \
	rm -rf $$out; mkdir -p $$out; grep -vxF -f rtl/macros.f $$list > $$out/sources.f; \
	echo "equiv-synth: $$top from $$list $(if $(PARAMS),with $(PARAMS),at shipped size)"; \
	start=$$(date +%s); \
	$(call EQ_SYNTH,$$top,$$out,-f $$out/sources.f) > $$out/synth.log 2>&1 \
	  || { tail -20 $$out/synth.log; echo "equiv-synth: $$top failed, see $$out/synth.log"; exit 1; }; \
	grep -h '^Note: \[FLOW-040\]' $$out/synth.log | sed 's/^Note: \[FLOW-040\] /equiv-synth: /'; \
	echo "equiv-synth: $$top written to $$out/$$top.v in $$(( $$(date +%s) - start )) s"

# The run folder holds the job and the copies of its inputs one folder below, because eqcheck
# refuses inputs in its own folder and paths through symbolic links.
equiv:
	@test -n "$(UNIT)" || { echo "equiv: UNIT is not set"; exit 2; }
	@test -n "$(NETLIST)" || { echo "equiv: NETLIST is not set"; exit 2; }
	@top=$(call eq_top,$(UNIT)); list=$(call eq_list,$(UNIT)); run=$(EQ_OUT)/$(EQ_NAME); \
	test -f $$list || { echo "equiv: $$list does not exist"; exit 2; }; \
	test -f "$(NETLIST)" || { echo "equiv: netlist $(NETLIST) does not exist"; exit 2; }; \
	for file in $(EQ_LIBS); do test -f $$file || { echo "equiv: $$file is missing"; exit 2; }; done; \
	rm -rf $$run; mkdir -p $$run/in; \
	python3 tools/equiv_netlist.py "$(NETLIST)" $$run/in/net.v || exit 1; \
	$(if $(STAGES),cp -rL "$(STAGES)" $$run/in/stages || exit 1;) \
	grep -vxF -f rtl/macros.f $$list > $$run/sources.f; \
	start=$$(date +%s); \
	$(call EQ_REF,$$top,$$run/in,-f $$run/sources.f) > $$run/ref.log 2>&1 \
	  || { tail -20 $$run/ref.log; echo "equiv: reference of $$top failed, see $$run/ref.log"; exit 1; }; \
	python3 tools/equiv_job.py --run $$run --top $$top --clock i_clk --threads $(EQ_THREADS) \
	  --wall $(EQ_WALL) $(if $(STAGES),--stages 1) $(foreach lib,$(EQ_LIBS),--lib $(lib)) || exit 1; \
	echo "equiv: $$top against $(NETLIST) $(if $(PARAMS),with $(PARAMS),at shipped size)"; \
	( cd $$run && timeout $$(( $(EQ_WALL) + 300 )) $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 ); rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -o 'Verdict: .*' $$run/eqcheck.log | tail -1); \
	echo "$$top exit $$rc in $$seconds s: $${verdict:-no verdict}" > $$run/result.txt; \
	cat $$run/result.txt; \
	if [ $$rc -ne 0 ]; then tail -20 $$run/eqcheck.log; echo "equiv: $$top FAILED (exit $$rc), see $$run/eqcheck.log"; exit 1; fi; \
	echo "equiv: $$top proved equal"

# Every unit, synthesized with stages and proved, each whatever the one before gave
equiv-units:
	@failed=""; \
	for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory equiv-synth UNIT=$$unit && \
	  $(MAKE) --no-print-directory equiv UNIT=$$unit NETLIST=$(EQ_OUT)/synth/$$unit/imc_$$unit.v \
	    STAGES=$(EQ_OUT)/synth/$$unit/stages || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv: not proved:$$failed"; exit 1; fi
