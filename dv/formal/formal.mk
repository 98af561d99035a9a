# ============================================================================
# formal.mk : SymbiYosys proofs and bound-property compile check
# ============================================================================

FORMAL_DIR   := dv/formal
FORMAL_OUT   := $(abspath $(BUILD))/formal
FORMAL_JOBS  ?= 3
FORMAL_LIMIT ?= 420
# Longest runs first, as last measured, so the short ones fill in beside them
FORMAL_RUNS  := fv_rob-prove fv_refresh-power_per_bank fv_sched_cause-bmc \
                fv_sched-bmc_high fv_sched-bmc_low fv_sched-prove_read \
                fv_refresh-power_all_bank fv_sched_cause-prove \
                fv_sched-prove_write fv_rob-reuse_bmc fv_rob-bmc \
                fv_refresh-prove_per_bank fv_rob-cover fv_sched_refresh-forced \
                fv_sched_refresh-fair fv_refresh-prove_all_bank fv_rob-reuse \
                fv_refresh-cover fv_sched-prove_grants fv_sched_open-prove \
                fv_sched-prove_offer fv_sched-prove_hold fv_sched_timers-prove \
                fv_sched_timers-no_refresh fv_sched-cover fv_sched_pick-prove \
                fv_sched_refresh-fair_power fv_sched_queue-read \
                fv_sched_queue-write fv_sched_bank-prove fv_cmdarb-prove \
                fv_cmdarb-cover fv_sched_order-prove fv_sched_hold-prove fv_ecc-prove

# Deeper bounded runs past the five-minute limit, kept out of make formal
FORMAL_LONG       := fv_sched_cause-hold fv_sched_cause-hold_reach
FORMAL_LONG_LIMIT ?= 1900

.PHONY: formal formal-sva $(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_LONG))

# ============================================================================
# Proofs
# ============================================================================
# Every run must end in PASS. A failed, undecided or timed-out proof and an
# unreached cover all fail the target, except a run named in the list of
# known failures, which is reported apart. Each .sby file limits its own
# runs, and FORMAL_LIMIT stops a run that hangs past that limit. sby is kept
# off make's jobserver: under it a run was seen to hang after its summary and
# runs waited for solver slots, so FORMAL_JOBS bounds the runs instead.
formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_OUT)/*.status
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-runs; sva=$$?; \
	echo "formal: $$(( $$(date +%s) - start )) s"; \
	failed=0; known=0; \
	for run in $(FORMAL_RUNS); do \
	  status=$$(cat $(FORMAL_OUT)/$$run.status 2>/dev/null); \
	  if [ "$$status" = pass ]; then continue; fi; \
	  if echo " $(KNOWN_FAIL) " | grep -q " $$run "; then \
	    known=$$((known + 1)); echo "known failure: $$run"; \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ -f $(FORMAL_OUT)/sva.status ] || failed=$$((failed + 1)); \
	echo "formal: $$known known failures listed in the known-issues list"; \
	if [ $$failed -ne 0 ]; then echo "formal: FAILED, $$failed runs"; exit 1; fi
	@echo "formal: every other proof and cover passed"

.PHONY: formal-runs
formal-runs: $(addprefix formal-,$(FORMAL_RUNS)) formal-sva

$(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_LONG)):
	@mkdir -p $(FORMAL_OUT)
	@run=$(patsubst formal-%,%,$@); proof=$${run%-*}; task=$${run##*-}; \
	limit=$(if $(filter $(patsubst formal-%,%,$@),$(FORMAL_LONG)),$(FORMAL_LONG_LIMIT),$(FORMAL_LIMIT)); \
	rm -f $(FORMAL_OUT)/$$run.status; \
	start=$$(date +%s); \
	( cd $(FORMAL_DIR) && timeout $$limit env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	    sby -f -d $(FORMAL_OUT)/$$run $$proof.sby $$task ) \
	  > $(FORMAL_OUT)/$$run.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_OUT)/$$run.log; then \
	  echo pass > $(FORMAL_OUT)/$$run.status; \
	  echo "PASS $$run ($$secs s)"; \
	else \
	  echo fail > $(FORMAL_OUT)/$$run.status; \
	  echo "FAIL $$run ($$secs s, log: $(FORMAL_OUT)/$$run.log)"; \
	  grep -E 'summary|DONE' $(FORMAL_OUT)/$$run.log | tail -8; exit 1; \
	fi

# ============================================================================
# Concurrent properties in the simulator
# ============================================================================
formal-sva:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_OUT)/sva.status
	@$(call sim_compile_cmd,$(FORMAL_DIR)/sva.f,evn_top,) > $(FORMAL_OUT)/sva.log 2>&1 \
	  || { cat $(FORMAL_OUT)/sva.log; exit 1; }
	@$(call sim_compile_cmd,$(FORMAL_DIR)/sva.f,evn_top,-GNUM_CHANNELS=1) \
	  > $(FORMAL_OUT)/sva_one_channel.log 2>&1 \
	  || { cat $(FORMAL_OUT)/sva_one_channel.log; exit 1; }
	@echo pass > $(FORMAL_OUT)/sva.status
	@echo "formal-sva: bound properties compile"
