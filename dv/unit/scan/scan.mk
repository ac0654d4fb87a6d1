# Epoch scanner unit testbench, in the simulator and in Verilator
BUILD       ?= build
VERILATOR   ?= verilator
SCAN_SEEDS  ?= 1 2 3 4
SCAN_FILES  := dv/unit/scan/files.f
SCAN_BUILD  := $(BUILD)/scan
SCAN_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -j 2

.PHONY: test-scan test-scan-sim test-scan-verilator

test: test-scan

test-scan: test-scan-sim test-scan-verilator

# The last run starts the unit from a random state before its reset
test-scan-sim:
	@test -n "$(SIM)" || { echo "test-scan: SIM is not set"; exit 1; }
	@mkdir -p $(SCAN_BUILD)
	@for seed in $(SCAN_SEEDS) random; do \
	  log=$(SCAN_BUILD)/sim_seed$$seed.log; \
	  if [ $$seed = random ]; then \
	    extra="$(call SIM_SEED,5) $(call SIM_RANDOM_STATE,5,imc_migrate_scan)"; \
	  else \
	    extra="$(call SIM_SEED,$$seed)"; \
	  fi; \
	  $(SIM) $(SIM_FLAGS) -f $(SCAN_FILES) $(call SIM_TOP,tb_scan) $$extra > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^tb_scan PASSED' $$log; then \
	    tail -20 $$log; echo "test-scan: simulator seed $$seed FAILED"; exit 1; fi; \
	  echo "test-scan: simulator seed $$seed passed"; \
	done

test-scan-verilator:
	@mkdir -p $(SCAN_BUILD)
	@$(VERILATOR) $(SCAN_VFLAGS) --top-module tb_scan -f $(SCAN_FILES) \
	  -Mdir $(SCAN_BUILD)/verilator -o tb_scan > $(SCAN_BUILD)/verilator_build.log 2>&1 || \
	  { tail -20 $(SCAN_BUILD)/verilator_build.log; echo "test-scan: Verilator build FAILED"; exit 1; }
	@for seed in $(SCAN_SEEDS); do \
	  log=$(SCAN_BUILD)/verilator_seed$$seed.log; \
	  $(SCAN_BUILD)/verilator/tb_scan +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^tb_scan PASSED' $$log || grep -q '%Error' $$log; then \
	    tail -20 $$log; echo "test-scan: Verilator seed $$seed FAILED"; exit 1; fi; \
	  echo "test-scan: Verilator seed $$seed passed"; \
	done

# Line and branch coverage of the scanner from the Verilator runs (not part of test)
SCAN_COV := $(SCAN_BUILD)/coverage

.PHONY: coverage-scan

coverage-scan:
	@rm -rf $(SCAN_COV) && mkdir -p $(SCAN_COV)
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line -j 2 \
	  --top-module tb_scan -f $(SCAN_FILES) -Mdir $(SCAN_COV)/obj -o tb_scan \
	  > $(SCAN_COV)/build.log 2>&1 || { tail -20 $(SCAN_COV)/build.log; exit 1; }
	@for seed in $(SCAN_SEEDS); do \
	  $(SCAN_COV)/obj/tb_scan +verilator+seed+$$seed \
	    +verilator+coverage+file+$(SCAN_COV)/seed$$seed.dat > $(SCAN_COV)/seed$$seed.log 2>&1; \
	  grep -q '^tb_scan PASSED' $(SCAN_COV)/seed$$seed.log || \
	    { tail -20 $(SCAN_COV)/seed$$seed.log; echo "coverage-scan: seed $$seed FAILED"; exit 1; }; \
	done
	@verilator_coverage --write-info $(SCAN_COV)/scan.info $(SCAN_COV)/seed*.dat
	@awk -F'[:,]' '/^SF:/ { file = $$2 } \
	  /^DA:/ && file ~ /rtl\/migrate\/imc_migrate_(scan|access|hot)/ { lines[file]++; if ($$3 > 0) hit[file]++ } \
	  /^BRDA:/ && file ~ /rtl\/migrate\/imc_migrate_(scan|access|hot)/ { branches[file]++; if ($$5 != "-" && $$5 > 0) taken[file]++ } \
	  END { for (f in lines) { printf "%-36s lines %4d/%-4d branches %4d/%d\n", f, hit[f], lines[f], \
	    taken[f], branches[f]; all += lines[f]; allhit += hit[f]; br += branches[f]; brhit += taken[f] } \
	    printf "%-36s lines %4d/%-4d branches %4d/%d\n", "scanner", allhit, all, brhit, br }' \
	  $(SCAN_COV)/scan.info
