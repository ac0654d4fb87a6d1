# Line and branch coverage of the RTL and the test plan's cover points, over the top-level tests
# run in Verilator

COVERAGE_DIR := $(DV_BUILD)/coverage

.PHONY: coverage

coverage: test-top-verilator
	python3 dv/scripts/coverage.py --data '$(DV_BUILD)/verilator-runs/*/coverage.dat' \
	  --out $(COVERAGE_DIR) --exclusions dv/coverage_exclusions.txt --known dv/tests/known_issues.txt \
	  --cover-points dv/tests/cover_points.txt \
	  --runs $(DV_REGRESSION)
