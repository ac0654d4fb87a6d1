# Top-level verification targets, included by the Makefile after tools/flow.mk

DV_BUILD := build/dv
DV_FILES := dv/tb/files.f
DV_RUN := python3 dv/scripts/run_tests.py --out $(DV_BUILD) --known dv/tests/known_issues.txt \
  --cover dv/tests/cover_points.txt

# Writes of one tenant beside another tenant's field updates that miss in the translation cache
DV_CHURN_TESTS := \
  held_updates_churn:1

# Cold pages, demotion, promotion and the epoch scanner
DV_COLD_TESTS := \
  cold_read:1 \
  cold_write:1 \
  cold_queued_reads:1 \
  demote_write_phase:1 \
  relayout_behind_demotion:1 \
  demote_tokens:1 \
  epoch_skip:1 \
  both_buffers:1 \
  flush_cold:1 \
  cold_job_error:1 \
  marks_during_scan:1 \
  bg_window_cold:1 \
  quota_demotion:1 \
  reset_mid_job:1 \
  promote_preloaded:1 \
  promotion_skipped:1

# Page release
DV_RELEASE_TESTS := \
  release_quota:1 \
  release_queued:1 \
  release_migrating:1 \
  release_zero_range:1 \
  release_flush_reset:1 \
  release_refused:1 \
  release_buffers:1

# Epoch scanner with hot bits, and the demotion's stop window
DV_SCAN_TESTS := \
  scan_hot_during_scan:1 \
  scan_marks_every_cycle:1 \
  scan_tokens_mid_region:1 \
  scan_resume_point:1 \
  scan_abandoned_candidate:1 \
  scan_failed_candidate:1 \
  scan_flush_resume:1 \
  scan_init_restore:1 \
  scan_reset:1 \
  scan_epoch_mid_scan:1 \
  demote_window_close:1 \
  demote_window_open:1

# Traces beyond the formal proofs
DV_PROPS_TESTS := \
  same_id_full:1 \
  jobs_hammer:1 \
  alloc_churn:1 \
  grant_waits:1

# Job progress under a tenant's own load, and allocator write errors
DV_JOBS_TESTS := \
  job_starve_other:1 \
  job_starve_own:1 \
  alloc_write_error:1

# INIT at the top partition limit, RESTORE after allocator changes and after a commit written back
# before the close, APB around reset, SCAN_BUSY at an epoch's start, failed entry fills and all-raw
# COLD pages
DV_FAULTS_TESTS := \
  init_part_limit_max:1 \
  restore_after_changes:1 \
  restore_unchanged:1 \
  release_close_reset:1 \
  zero_demote_close_reset:1 \
  apb_in_reset:1 \
  epoch_scan_busy:1 \
  fill_error_count:1 \
  cold_all_raw:1

# Shares of the memory port's beats at the tenant weights
DV_WEIGHTS_TESTS := \
  weighted_lines_port:1 \
  weighted_lines_port70:1 \
  weighted_lines_port90:1 \
  weighted_lines_port95:1 \
  weighted_reads:1 \
  weighted_reads:2 \
  weighted_reads:3 \
  weighted_reads:4 \
  weighted_mixed:1 \
  weighted_lines:1 \
  weighted_short:1 \
  weighted_equal:1 \
  weighted_equal_mixed:1

# One tenant's field updates held by a late entry fill, beside another tenant's writes
DV_HELD_TESTS := \
  held_updates_top:1 \
  held_updates_two:1 \
  held_updates_reset:1

# Hot-page writes whose lookups and field updates wait on late entry fills, and a reset among them
DV_HELD_STRESS_TESTS := \
  held_stress:1 \
  held_stress_reset:1

# Regression list, NAME:SEED, with :random for a random start state. The longest tests go first.
DV_REGRESSION := \
  $(DV_PROPS_TESTS) \
  $(DV_JOBS_TESTS) \
  $(DV_WEIGHTS_TESTS) \
  $(DV_HELD_STRESS_TESTS) \
  smoke:1 \
  partition:1 \
  fixed_exclusive:1 \
  wrap_narrow:1 \
  wrap_narrow:2 \
  random:1 \
  random:2 \
  random:3 \
  back_to_back:1 \
  hot_spot:1 \
  hot_spot:2 \
  withheld_wdata:1 \
  tenant_isolation:1 \
  mem_error:1 \
  mem_error:8 \
  job_error:1 \
  reset_traffic:1 \
  reset_traffic:2 \
  random_init:1:random \
  random_init:2:random \
  overflow_reads:1 \
  zero_page:1 \
  slow_writes_reuse:1 \
  flush_during_relayout:1 \
  flush_restore:1 \
  bg_window:1 \
  fair_miss:1 \
  measure_latency:1 \
  model_read_after_write:1 \
  model_same_id_reads:1 \
  model_back_to_back_jobs:1 \
  model_repeated_parking:1 \
  min_bg_share:1 \
  quota_refusal:1 \
  space_exhausted:1 \
  low_space_irq:1 \
  class_empty:1 \
  fg_behind_bg:1 \
  update_hol:1 \
  $(DV_CHURN_TESTS) \
  err_memory_two_paths:1 \
  alloc_error_exact:1 \
  quota_race:1 \
  $(DV_COLD_TESTS) \
  $(DV_RELEASE_TESTS) \
  $(DV_SCAN_TESTS) \
  $(DV_FAULTS_TESTS) \
  $(DV_HELD_TESTS)

DV_SIM_COMMAND = $(SIM) $(SIM_FLAGS) -f $(DV_FILES) $(call SIM_TOP,tb_top)

# Verilator runs the same testbench, for coverage. Its build is the longest step of CI, so it
# compiles with jobs of its own, one a core but no more than one per 3 GB of memory. MAKEFLAGS is
# cleared for it because Verilator's compile would otherwise queue for make's job slots. It runs
# in a session of its own, because the kernel shares the cores between sessions first, and its
# largest file would otherwise get a small part of a core among all the other jobs of CI.
DV_VERILATOR_DIR := $(DV_BUILD)/verilator
DV_VERILATOR_JOBS ?= $(shell awk -v cores=$$(nproc) '/^MemTotal/ { jobs = int($$2 / 3145728); \
  if (jobs > cores) jobs = cores; print (jobs > 0 ? jobs : 1) }' /proc/meminfo)
DV_VERILATOR_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --x-assign unique -j $(DV_VERILATOR_JOBS)
DV_VERILATOR_BIN := $(DV_VERILATOR_DIR)/Vtb_top

# The first part of the root holds the initial blocks with every test inlined into one coroutine
# of about 12 MB of C++. It is compiled without optimization, and without the precompiled header,
# whose flags must match, because gcc needs over 45 minutes of CPU time for it at -Os. Everything
# else, the design included, is compiled at the default level.
DV_VERILATOR_TESTS_OBJ := Vtb_top___024root__0.o

.PHONY: test-top test-top-verilator measure-latency measure-share measure-weights measure-churn-share \
  measure-churn-promote measure-scan measure-job-rate test-dv-selftest lint-dv

test-top:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" --random-state "$(call SIM_RANDOM_STATE,{seed},imc_top)" \
	  $(DV_REGRESSION)

$(DV_VERILATOR_BIN): $(DV_FILES) $(wildcard dv/tb/*.sv dv/tests/*.sv rtl/*.f rtl/*.sv rtl/*/*.sv)
	mkdir -p $(DV_VERILATOR_DIR)
	setsid --wait env -u MAKEFLAGS sh -c '$(VERILATOR) $(DV_VERILATOR_FLAGS) --top-module tb_top -f $(DV_FILES) \
	  -Mdir $(DV_VERILATOR_DIR) && \
	  $(MAKE) -C $(DV_VERILATOR_DIR) -f Vtb_top.mk Vtb_top__pch.h.fast.gch && \
	  $(MAKE) -C $(DV_VERILATOR_DIR) -f Vtb_top.mk OPT_FAST=-O0 VK_PCH_I_FAST= $(DV_VERILATOR_TESTS_OBJ) && \
	  $(MAKE) -C $(DV_VERILATOR_DIR) -f Vtb_top.mk -j $(DV_VERILATOR_JOBS) Vtb_top' \
	  > $(DV_VERILATOR_DIR)/build.log 2>&1 || (tail -40 $(DV_VERILATOR_DIR)/build.log; exit 1)

test-top-verilator: $(DV_VERILATOR_BIN)
	$(DV_RUN) --out $(DV_BUILD)/verilator-runs --sim "$(DV_VERILATOR_BIN) +verilator+error+limit+100000 \
	  +verilator+coverage+file+{out}/coverage.dat" \
	  --random-state "+verilator+rand+reset+2 +verilator+seed+{seed}" $(DV_REGRESSION)

measure-latency:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" measure_latency:1

measure-share:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" measure_share:1

measure-weights:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" $(DV_WEIGHTS_TESTS)

measure-churn-share:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" measure_churn_share:1

measure-churn-promote:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" measure_churn_promote:1

measure-scan:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" measure_scan:1

measure-job-rate:
	$(DV_RUN) --sim "$(DV_SIM_COMMAND)" measure_job_rate:1

# The testbench against itself: an in-order memory on port 0, the DRAM model on port 1, and a
# corrupted read beat that the checks must catch
DV_SELFTEST_DIR := $(DV_BUILD)/selftest
test-dv-selftest:
	mkdir -p $(DV_SELFTEST_DIR)
	$(SIM) $(SIM_FLAGS) -f dv/tb/selftest.f $(call SIM_TOP,tb_selftest) +test=loop +seed=1 \
	  +out=$(DV_SELFTEST_DIR) > $(DV_SELFTEST_DIR)/loop.log 2>&1
	$(SIM) $(SIM_FLAGS) -f dv/tb/selftest.f $(call SIM_TOP,tb_selftest) +test=dram +seed=1 \
	  +out=$(DV_SELFTEST_DIR) > $(DV_SELFTEST_DIR)/dram.log 2>&1
	! $(SIM) $(SIM_FLAGS) -f dv/tb/selftest.f $(call SIM_TOP,tb_selftest) +test=loop +seed=3 \
	  +corrupt=50 +out=$(DV_SELFTEST_DIR) > $(DV_SELFTEST_DIR)/corrupt.log 2>&1
	grep -q "RESULT: FAIL" $(DV_SELFTEST_DIR)/corrupt.log
	$(SIM) $(SIM_FLAGS) -f dv/tb/selftest.f $(call SIM_TOP,tb_selftest) +test=bounds +seed=1 \
	  +out=$(DV_SELFTEST_DIR) > $(DV_SELFTEST_DIR)/bounds.log 2>&1
	cd dv/scripts && python3 test_check_image.py
	@echo "dv self-test simulations: 4 passed, 0 failed"

# Lint of the testbench with the whole design, each waiver with its reason in its file
DV_LINT_WAIVERS := rtl/lint_waivers.vlt dv/tb/lint_waivers.vlt
lint-dv:
	$(VERILATOR) --lint-only -Wall --timing $(DV_LINT_WAIVERS) --top-module tb_top -f $(DV_FILES)
	$(VERILATOR) --lint-only -Wall --timing $(DV_LINT_WAIVERS) --top-module tb_selftest \
	  -f dv/tb/selftest.f
	$(SLANG) --top tb_top -f $(DV_FILES)
	$(SLANG) --top tb_selftest -f dv/tb/selftest.f
