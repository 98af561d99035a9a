# ============================================================================
# formal.mk : SymbiYosys proofs and bound-property compile check
# ============================================================================

FORMAL_DIR   := dv/formal
FORMAL_OUT   := $(abspath $(BUILD))/formal
FORMAL_JOBS  ?= 3
FORMAL_LIMIT ?= 1260
FORMAL_RUNS  := fv_rob-bmc fv_rob-cover fv_rob-prove fv_rob-track_prove \
                fv_refresh-prove_all_bank fv_refresh-prove_per_bank \
                fv_refresh-power_all_bank fv_refresh-power_per_bank \
                fv_refresh-cover \
                fv_sched-prove_read fv_sched-prove_write fv_sched-prove_hold fv_sched-cover

.PHONY: formal formal-sva $(addprefix formal-,$(FORMAL_RUNS))

# ============================================================================
# Proofs
# ============================================================================
# Every run must end in PASS. A failed, undecided or timed-out proof and an
# unreached cover all fail the target. Each .sby file limits its own runs, and
# FORMAL_LIMIT stops a run that hangs past that limit.
formal:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-runs; rc=$$?; \
	echo "formal: $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -ne 0 ]; then echo "formal: FAILED"; exit 1; fi
	@echo "formal: every proof and cover passed"

.PHONY: formal-runs
formal-runs: $(addprefix formal-,$(FORMAL_RUNS)) formal-sva

$(addprefix formal-,$(FORMAL_RUNS)):
	@mkdir -p $(FORMAL_OUT)
	@run=$(patsubst formal-%,%,$@); proof=$${run%-*}; task=$${run##*-}; \
	start=$$(date +%s); \
	( cd $(FORMAL_DIR) && timeout $(FORMAL_LIMIT) sby -f -d $(FORMAL_OUT)/$$run $$proof.sby $$task ) \
	  > $(FORMAL_OUT)/$$run.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_OUT)/$$run.log; then \
	  echo "PASS $$run ($$secs s)"; \
	else \
	  echo "FAIL $$run ($$secs s, log: $(FORMAL_OUT)/$$run.log)"; \
	  grep -E 'summary|DONE' $(FORMAL_OUT)/$$run.log | tail -8; exit 1; \
	fi

# ============================================================================
# Concurrent properties in the simulator
# ============================================================================
formal-sva:
	@mkdir -p $(FORMAL_OUT)
	@$(call sim_compile_cmd,$(FORMAL_DIR)/sva.f,evn_top,) > $(FORMAL_OUT)/sva.log 2>&1 \
	  || { cat $(FORMAL_OUT)/sva.log; exit 1; }
	@$(call sim_compile_cmd,$(FORMAL_DIR)/sva.f,evn_top,-GNUM_CHANNELS=1) \
	  > $(FORMAL_OUT)/sva_one_channel.log 2>&1 \
	  || { cat $(FORMAL_OUT)/sva_one_channel.log; exit 1; }
	@echo "formal-sva: bound properties compile"
