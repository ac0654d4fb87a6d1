# Formal proofs and their deliberate test bugs, included by the Makefile
PYTHON       ?= python3
FORMAL_JOBS  ?= $(shell nproc)

.PHONY: formal formal-proofs

# Every proof must pass, and every row of formal/bugs.tsv must fail its proof
formal:
	$(PYTHON) formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

formal-proofs:
	$(PYTHON) formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --no-bugs
