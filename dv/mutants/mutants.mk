# ============================================================================
# mutants.mk : mutation runs for units that have joined
# ============================================================================

# Units whose rows run in CI, out of host, amap, common, sched, cmdref, rob,
# pool, ecc and top
MUTANT_UNITS    ?= host amap common sched cmdref rob pool ecc top
MUTANT_TABLE    := dv/mutants/mutants.tsv
MUTANT_DIR      := $(BUILD)/mutants
# A row with a ninth column is waived, and that column gives the reason.
MUTANT_LIST     := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
                     '!/^\#/ && index(units, " " $$2 " ") && $$9 == "" { print $$1 ":" $$2 ":" $$8 }' $(MUTANT_TABLE))
MUTANT_ROWS     := $(foreach row,$(MUTANT_LIST),$(word 1,$(subst :, ,$(row))))
MUTANT_WAIVED   := $(shell awk -F'\t' '!/^\#/ && $$9 != "" { print $$1 }' $(MUTANT_TABLE))
MUTANT_RESULTS  := $(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(MUTANT_ROWS)))

# ============================================================================
# Rows
# ============================================================================
# A row waits for its test's run on the unchanged RTL, which is the run of
# make test, so make test mutants runs each test once on the RTL. A row
# whose test fails unchanged cannot run and is not killed.
define mutant_rule
$(MUTANT_DIR)/$(1).result: $(BUILD)/test/$(3).status FORCE
	@mkdir -p $$(@D)
	@start=$$$$(date +%s); \
	if [ "$$$$(cat $$<)" = pass ]; then \
	  MUTANT_DIR=$(MUTANT_DIR) dv/mutants/run.sh $(1) > $$@; \
	else \
	  echo "$(1) $(2) base-fails $(3)" > $$@; \
	fi; \
	echo "mutant $$$$(cat $$@)  ($$$$(( $$$$(date +%s) - start )) s)"
endef
mutant_field = $(word $(2),$(subst :, ,$(1)))
$(foreach row,$(MUTANT_LIST),$(eval $(call mutant_rule,$(call mutant_field,$(row),1),$(call mutant_field,$(row),2),$(call mutant_field,$(row),3))))

# ============================================================================
# Summary
# ============================================================================
.PHONY: mutants
mutants: $(MUTANT_RESULTS)
	@for row in $(MUTANT_WAIVED); do echo "$$row waived"; done; \
	rows=$(words $(MUTANT_ROWS)); \
	cat $(MUTANT_RESULTS) /dev/null | sort > $(MUTANT_DIR)/results.txt; \
	killed=$$(grep -c ' killed ' $(MUTANT_DIR)/results.txt); \
	other=$$(grep -vc ' killed ' $(MUTANT_DIR)/results.txt); \
	grep -v ' killed ' $(MUTANT_DIR)/results.txt; \
	echo "$$killed killed, $$other not killed"; \
	if [ "$$other" -eq 0 ] && [ "$$killed" -eq "$$rows" ]; then \
	  echo "mutants passed"; \
	else \
	  echo "mutants failed"; exit 1; \
	fi
