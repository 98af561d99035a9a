# ============================================================================
# formal.mk : SymbiYosys proofs and bound-property compile check
# ============================================================================

FORMAL_DIR  := dv/formal
FORMAL_OUT  := $(abspath $(BUILD))/formal
FORMAL_RUNS := fv_rob-bmc fv_rob-cover \
               fv_refresh-prove_all_bank fv_refresh-prove_fallback fv_refresh-cover \
               fv_sched-bmc fv_sched-cover

.PHONY: formal formal-sva $(addprefix formal-,$(FORMAL_RUNS))

# ============================================================================
# Proofs
# ============================================================================
# Every run must end in PASS. A failed, undecided or timed-out proof and an
# unreached cover all fail the target.
formal: $(addprefix formal-,$(FORMAL_RUNS)) formal-sva
	@echo "formal: every proof and cover passed"

$(addprefix formal-,$(FORMAL_RUNS)):
	@mkdir -p $(FORMAL_OUT)
	@run=$(patsubst formal-%,%,$@); proof=$${run%-*}; task=$${run##*-}; \
	start=$$(date +%s); \
	( cd $(FORMAL_DIR) && sby -f -d $(FORMAL_OUT)/$$run $$proof.sby $$task ) \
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
