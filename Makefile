# ============================================================================
# Makefile : lint, test, elab and model targets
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

# ============================================================================
# Line, branch and cover-point coverage
# ============================================================================
-include dv/coverage/coverage.mk

clean:
	rm -rf $(BUILD)

FORCE:
