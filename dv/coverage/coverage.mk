# ============================================================================
# coverage.mk : line, branch and cover-point coverage in Verilator
# ============================================================================

COV_DIR     := $(BUILD)/coverage
COV_JOBS    ?= 4
COV_OPT     ?= -O1
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_POINTS  := dv/coverage/cover_points.txt
COV_REPORT  := dv/coverage/report.py

# ============================================================================
# Tests and builds
# ============================================================================
# Every test with a file list runs, except the long performance runs of
# COV_SKIP, and a test run by a command of its own is left out. -G words of a
# test's arguments select its build, the others are passed at run time, so
# tests that differ only in plusargs share a build.
COV_SKIP     := perf_reads_per_bank perf_reads_no_refresh perf_reads_all_bank \
                perf_reads_round_robin perf_updates_per_bank perf_updates_no_refresh \
                perf_updates_all_bank perf_updates_round_robin perf_ratio_reads perf_ratio_updates \
                perf_sweep_faw5_rrd1 perf_sweep_faw10_rrd2 perf_sweep_faw30_rrd6 perf_sweep_refi78 \
                perf_sweep_rfcpb70 perf_sweep_faw30_rrd6_rfcpb70
cov_empty    :=
cov_space    := $(cov_empty) $(cov_empty)
COV_TESTS    := $(foreach test,$(filter-out $(COV_SKIP),$(TESTS)),$(if $($(test)_FILES),$(test)))
# Longest runs first, then the rest in the order of make test
COV_FIRST    := top_random_4ch_a top_random_4ch_b top_random_4ch_q32 top_random_4ch_b8 \
                top_sr_owed_4ch top_utilization top_self_refresh
COV_ORDER    := $(filter $(COV_TESTS),$(COV_FIRST)) $(filter-out $(COV_FIRST),$(COV_TESTS))
cov_args      = $(subst -G ,-G,$($(1)_ARGS))
cov_params    = $(sort $(filter -G%,$(call cov_args,$(1))))
cov_plusargs  = $(subst $(BUILD)/test/,$(COV_DIR)/run/,$(filter-out -G%,$(call cov_args,$(1))))
cov_key       = $(notdir $(basename $($(1)_FILES))).$($(1)_TOP)$(subst =,_,$(subst -G,.,$(subst $(cov_space),,$(call cov_params,$(1)))))
COV_KEYS     := $(sort $(foreach test,$(COV_TESTS),$(call cov_key,$(test))))
cov_first     = $(firstword $(foreach test,$(COV_TESTS),$(if $(filter $(1),$(call cov_key,$(test))),$(test))))

# Top-level testbench builds wait for one of the build slots, so that no
# more than two run at once.
COV_SLOTS    ?= $(COV_DIR)/slot0.lock $(COV_DIR)/slot1.lock
cov_slots     = $(if $(filter tb_top tb_perf_ratio,$(1)),$(COV_SLOTS))

# A top-level build holds only the processes of its own tests. A test
# without a process of its own runs in the shared one (TB_TEST_others).
TB_OWN_TESTS   := $(shell sed -n 's/^`ifdef TB_TEST_\([a-z0-9_]*\)$$/\1/p' dv/tb/tb_top.sv)
cov_test_name   = $(or $(patsubst +TEST=%,%,$(filter +TEST=%,$($(1)_ARGS))),smoke)
cov_test_define = +define+TB_TEST_$(if $(filter $(call cov_test_name,$(1)),$(TB_OWN_TESTS)),$(call cov_test_name,$(1)),others)
cov_defines     = $(if $(filter tb_top,$($(2)_TOP)),+define+TB_SOME_TESTS $(sort $(foreach test,$(3),$(if \
                    $(filter $(1),$(call cov_key,$(test))),$(call cov_test_define,$(test))))))

# The list of defines is rewritten only when it changes, so that a build
# is made again when a test joins it. It is written while the makefiles are
# read, because as a forced rule it was a job of its own, and a parallel make
# started the later tests ahead of every test that waited for it.
cov_write_defines = $(shell mkdir -p $(dir $(1)) && { [ -f $(1) ] && [ "$$(cat $(1))" = "$(2)" ] \
                      || echo "$(2)" > $(1); })

# $(call cov_build_rule,KEY,TEST,FOLDER,KIND,TESTS,OPTIMIZATION)
define cov_build_rule
$(call cov_write_defines,$(3)/$(1).defines,$(call cov_defines,$(1),$(2),$(5)))
$(3)/$(1)/sim: dv/coverage/coverage.vlt dv/coverage/build.sh $(3)/$(1).defines
	@rm -rf $(3)/$(1)
	@echo "$(4) build $(1)"
	@start=$$$$(date +%s); \
	COV_OPT=$(6) BUILD_KIND=$(4) BUILD_SLOTS='$(call cov_slots,$($(2)_TOP))' \
	  bash dv/coverage/build.sh $(3)/$(1) $($(2)_TOP) $($(2)_FILES) $(COV_JOBS) \
	  "$(call cov_params,$(2)) $(call cov_defines,$(1),$(2),$(5))" $($(2)_C) \
	  || { tail -40 $(3)/$(1)/build.log; echo "$(4) build $(1) failed"; exit 1; }; \
	echo "$(4) build $(1): $$$$(( $$$$(date +%s) - start )) s ($$$$(grep '^times:' $(3)/$(1)/build.log))"
endef

# A test that reads the logs of other tests, such as a refresh-cost ratio,
# reads their coverage runs' logs and waits for those runs.
cov_log_deps  = $(patsubst %.log,%.dat,$(filter $(COV_DIR)/run/%.log,$(subst =, ,$(call cov_plusargs,$(1)))))

# Each run records its CPU seconds, and a run past COV_TIME_LIMIT seconds of
# wall time is stopped and fails. Output is line-buffered, so that the log of
# a long or stopped run shows how far it got.
COV_TIME_LIMIT ?= 5400

define cov_run_rule
$(COV_DIR)/run/$(1).dat: $(COV_DIR)/build/$(call cov_key,$(1))/sim $(call cov_log_deps,$(1))
	@mkdir -p $(COV_DIR)/run
	@rm -f $$@ $$@.part $(COV_DIR)/run/$(1).cpu
	@start=$$$$(date +%s); \
	if timeout $(COV_TIME_LIMIT) /usr/bin/time -f '%U' -o $(COV_DIR)/run/$(1).cpu \
	     stdbuf -oL $$< +verilator+seed+$($(1)_SEED) $(if $(strip $($(1)_RANDSTATE)),+verilator+rand+reset+2) \
	     +verilator+coverage+file+$$@.part $(call cov_plusargs,$(1)) \
	     > $(COV_DIR)/run/$(1).log 2>&1 && grep -q '^TEST PASSED' $(COV_DIR)/run/$(1).log \
	     && [ -f $$@.part ]; then \
	  mv $$@.part $$@; \
	  echo "PASS $(1)  ($$$$(( $$$$(date +%s) - start )) s, $$$$(tail -1 $(COV_DIR)/run/$(1).cpu) s CPU)"; \
	else \
	  echo "FAIL $(1)  ($$$$(( $$$$(date +%s) - start )) s, log: $(COV_DIR)/run/$(1).log)"; \
	fi
endef

$(foreach key,$(COV_KEYS),$(eval $(call cov_build_rule,$(key),$(call cov_first,$(key)),$(COV_DIR)/build,coverage,$(COV_TESTS),$(COV_OPT))))

# Sources that each build read, written by the build
-include $(wildcard $(COV_DIR)/build/*/sources.mk)
$(foreach test,$(COV_TESTS),$(eval $(call cov_run_rule,$(test))))

# ============================================================================
# Performance runs of make test
# ============================================================================
# The performance runs of make test run in one Verilator build without
# coverage, each with its own seed, plusargs and pass rule, and the
# refresh-cost ratios read their logs as before. PERF_VERILATOR=0 runs them
# in the simulator of the other tests, which takes some two hours of CPU for
# a 200,000-cycle window. The model's C++ is optimized (PERF_OPT), because
# these builds run long and are few.
PERF_VERILATOR ?= 1
PERF_OPT       ?= -O1
FAST_TESTS   := $(if $(filter 1,$(PERF_VERILATOR)),$(filter perf_reads_% perf_updates_% perf_sweep_%,$(TESTS) $(PERF_TESTS)))
FAST_DIR     := $(BUILD)/verilator
FAST_KEYS    := $(sort $(foreach test,$(FAST_TESTS),$(call cov_key,$(test))))
fast_first    = $(firstword $(foreach test,$(FAST_TESTS),$(if $(filter $(1),$(call cov_key,$(test))),$(test))))
fast_sim      = $(FAST_DIR)/$(call cov_key,$(1))/sim

$(foreach key,$(FAST_KEYS),$(eval $(call cov_build_rule,$(key),$(call fast_first,$(key)),$(FAST_DIR),plain,$(FAST_TESTS),$(PERF_OPT))))
-include $(wildcard $(FAST_DIR)/*/sources.mk)
$(foreach test,$(FAST_TESTS),$(eval $(test)_CMD = $(call fast_sim,$(test)) +verilator+seed+$($(test)_SEED) \
  $(if $(strip $($(test)_RANDSTATE)),+verilator+rand+reset+2) $(filter-out -G%,$(call cov_args,$(test)))))
$(foreach test,$(FAST_TESTS),$(eval $(BUILD)/test/$(test).status: $(call fast_sim,$(test))))

# ============================================================================
# Targets
# ============================================================================
.PHONY: coverage coverage-builds coverage-runs coverage-report perf-build

# The performance runs' build alone, which CI makes beside lint
perf-build: $(foreach test,$(FAST_TESTS),$(call fast_sim,$(test)))

coverage-builds: $(addprefix $(COV_DIR)/build/,$(addsuffix /sim,$(COV_KEYS)))

coverage-runs: $(addprefix $(COV_DIR)/run/,$(addsuffix .dat,$(COV_ORDER)))

# A failed test leaves no data file, so the report fails on it.
coverage-report:
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/merged.info
	@found=$$(for test in $(COV_TESTS); do \
	  [ -f $(COV_DIR)/run/$$test.dat ] && echo $(COV_DIR)/run/$$test.dat; done); \
	if [ -n "$$found" ]; then \
	  verilator_coverage --write $(COV_DIR)/merged.dat $$found && \
	  verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat; \
	fi
	@python3 $(COV_REPORT) --data $(COV_DIR)/merged.dat --info $(COV_DIR)/merged.info \
	  --runs $(COV_DIR)/run --exclusions $(COV_EXCLUDE) --points $(COV_POINTS) \
	  --target 90 --known "$(KNOWN_FAIL)" $(COV_TESTS)

coverage:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory coverage-runs; \
	$(MAKE) --no-print-directory coverage-report; status=$$?; \
	echo "make coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status
