# Mutant runs against the unit tests, and the one-time draw of the table
PYTHON             ?= python3
MUTANT_TABLE       ?= dv/mutants/mutants.tsv
MUTANT_JOBS        ?= $(shell nproc)
MUTANT_SEED        ?= 1
MUTANT_DRAW_UNITS  ?= alloc cold hot ingress memport migrate regs xlat

# The Makefile sets MUTANT_UNITS to the units whose own tests pass
MUTANT_UNITS ?=

.PHONY: mutants mutants-draw

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  $(if $(SIM_BUILD_ERROR),--build-error '$(SIM_BUILD_ERROR)') $(MUTANT_UNITS)

# Run once. Rows are added later by draw.sh with an explicit --count.
mutants-draw:
	@test ! -f $(MUTANT_TABLE) || { echo "mutants-draw: $(MUTANT_TABLE) exists"; exit 1; }
	dv/mutants/draw.sh --seed $(MUTANT_SEED) --out $(MUTANT_TABLE) $(MUTANT_DRAW_UNITS)
