# ============================================================================
# Makefile : lint, test, elab, synthesis and model targets
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)

include tools/flow.mk

RTL_F      := rtl/rtl.f
MACRO_F    := rtl/macros/macros.f
MACRO_SV   := $(wildcard rtl/macros/*.sv)
LINT_WAIVE := rtl/lint_waivers.vlt

# Shipped build and the one-channel test build
BUILDS            := default one_channel
default_PARAMS    :=
one_channel_PARAMS := -GNUM_CHANNELS=1

# ============================================================================
# Tests
# ============================================================================
TESTS :=
-include $(sort $(wildcard dv/*/tests*.mk dv/unit/*/tests.mk))
KNOWN_FAIL := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

.PHONY: all lint test elab model clean FORCE
all: lint test elab

$(BUILD)/test/%.status: FORCE
	@mkdir -p $(@D)
	@if ( $(if $($*_CMD),$($*_CMD),$(call sim_cmd,$($*_FILES),$($*_C),$($*_TOP),$($*_SEED),$($*_ARGS),$($*_RANDSTATE))) ) \
	      > $(BUILD)/test/$*.log 2>&1 && grep -q '^TEST PASSED' $(BUILD)/test/$*.log; then \
	    echo pass > $@; echo "PASS $*"; \
	  else \
	    echo fail > $@; echo "FAIL $*  (log: $(BUILD)/test/$*.log)"; \
	  fi

test: $(addprefix $(BUILD)/test/,$(addsuffix .status,$(TESTS)))
	@pass=0; fail=0; known=0; \
	for name in $(TESTS); do \
	  if [ "$$(cat $(BUILD)/test/$$name.status)" = pass ]; then pass=$$((pass + 1)); \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$name "; then known=$$((known + 1)); \
	    echo "known failure: $$name"; \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$known known failures listed in the known-issues list"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# ============================================================================
# Lint
# ============================================================================
lint: $(addprefix lint-,$(BUILDS))

lint-%: FORCE
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module evn_top $($*_PARAMS) \
	  $(LINT_WAIVE) -f $(MACRO_F) -f $(RTL_F)
	slang --top evn_top $(subst -G,-G ,$($*_PARAMS)) -f $(MACRO_F) -f $(RTL_F) -Werror

# ============================================================================
# Elaboration
# ============================================================================
elab: $(addprefix elab-,$(BUILDS))

elab-%: FORCE
	@mkdir -p $(BUILD)/elab
	$(call elab_cmd,evn_top,$(RTL_F),$(MACRO_SV),$($*_PARAMS)) > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

# ============================================================================
# Synthesis, outside CI
# ============================================================================
SYNTH_SDC     := syn/evn.sdc
SYNTH_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*.f) $(RTL_F) $(SYNTH_SDC) $(SYNTH_SCRIPT)
SYNTH_RESULTS := $(addprefix $(BUILD)/synth/,$(addsuffix /results.rpt,$(BUILDS)))
SYNTH_BUILDS  := $(foreach name,$(BUILDS),$(name)=$(BUILD)/synth/$(name))

.PHONY: synth synth-timing
synth: $(SYNTH_RESULTS)
	$(call synth_report_cmd,$(SYNTH_BUILDS),$(BUILD)/synth/summary.txt)

# The same summary, failing when setup slack is negative
synth-timing: $(SYNTH_RESULTS)
	$(call synth_report_cmd,$(SYNTH_BUILDS),$(BUILD)/synth/summary.txt,--fail-on-negative-slack)

$(BUILD)/synth/%/results.rpt: $(SYNTH_SOURCES)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if $(call synth_cmd,$(@D),$(SYNTH_SDC),$(RTL_F),$(patsubst -G%,%,$($*_PARAMS))) \
	     > $(@D)/synth.log 2>&1; then \
	  echo "elapsed_s $$(( $$(date +%s) - start ))" > $(@D)/runtime.rpt; \
	  echo "synthesis $*: done in $$(( $$(date +%s) - start )) s"; \
	else \
	  rm -f $@; echo "synthesis $*: failed (log: $(@D)/synth.log)"; exit 1; \
	fi

# Cells by unit of the one-channel build, for partitioning the layout
.PHONY: synth-units
synth-units: $(BUILD)/synth/units_one_channel/unit_cells.rpt
	$(call synth_units_report_cmd,$(<D),$(BUILD)/synth/units_one_channel/units.txt)

$(BUILD)/synth/units_one_channel/unit_cells.rpt: $(SYNTH_SOURCES) tools/synth_units.tcl
	@mkdir -p $(@D)
	@if $(call synth_units_cmd,$(@D),$(SYNTH_SDC),$(RTL_F),$(patsubst -G%,%,$(one_channel_PARAMS))) \
	     > $(@D)/synth.log 2>&1; then \
	  echo "synthesis by unit: done"; \
	else \
	  rm -f $@; echo "synthesis by unit: failed (log: $(@D)/synth.log)"; exit 1; \
	fi

# ============================================================================
# Model checking, outside CI
# ============================================================================
-include dv/murphi/model.mk

# ============================================================================
# Formal proofs, outside CI
# ============================================================================
-include dv/formal/formal.mk

# ============================================================================
# Mutation testing
# ============================================================================
-include dv/mutants/mutants.mk

clean:
	rm -rf $(BUILD)

FORCE:
