# ============================================================================
# flow.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# ============================================================================
# Simulation
# ============================================================================
# $(call sim_cmd,FILELIST,C_SOURCES,TOP,SEED,ARGS,RANDSTATE_MODULE)
sim_cmd = poppy sim -f $(1) $(2) --top $(3) --seed $(4) \
          $(if $(strip $(6)),--two-state=random:$(4) --two-state-module $(strip $(6))) \
          $(5)

# $(call sim_compile_cmd,FILELIST,TOP,ARGS): compile and elaborate, no run
sim_compile_cmd = poppy sim --lint-only -f $(1) --top $(2) $(3)

# ============================================================================
# Elaboration check
# ============================================================================
# $(call elab_cmd,TOP,FILELIST,MODEL_FILES,PARAMS)
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches --check-all \
           $(foreach model,$(3),--ours $(model)) $(4) -f $(2)

# ============================================================================
# Presence of the team's tools
# ============================================================================
.PHONY: tool-check
tool-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
