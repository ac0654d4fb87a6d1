# Commands of the team's simulator and synthesis tool. Everything else in the build
# refers to these variables only.

SIM       ?= poppy sim
SIM_FLAGS ?= --error-exit 1 $(SIM_CACHE)

# Compiled designs are kept under the build folder, so the runs of one design compile it once.
# The random start state is applied at run time and is not part of the kept design.
SIM_CACHE ?= --cache $(BUILD)/sim-cache
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# Synthesis read of the whole design: no latch, loop, undriven or multiply driven net
ELAB      ?= gatesyn lint
ELAB_FLAGS = --rules chip --no-latches

SYNTH     ?= gatesyn
SIM_TOP   = --top $(1)
SIM_SEED  = --seed $(1)

# Elaboration check: macro models are read as trusted black boxes
ELAB_CMD = $(ELAB) --top $(1) $(ELAB_FLAGS) $(foreach model,$(shell cat rtl/macros.f),--ours $(model)) -f $(2)
