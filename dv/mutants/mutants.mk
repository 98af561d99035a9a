# ============================================================================
# mutants.mk : mutation runs for units that have joined
# ============================================================================

# Units whose rows run in CI, out of host, amap, common, sched, cmdref, rob,
# pool and top
MUTANT_UNITS    ?= host amap common sched cmdref rob pool top
MUTANT_TABLE    := dv/mutants/mutants.tsv
MUTANT_DIR      := $(BUILD)/mutants
# A row with a ninth column is waived, and that column gives the reason.
MUTANT_ROWS      = $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
                     '!/^\#/ && index(units, " " $$2 " ") && $$9 == "" { print $$1 }' $(MUTANT_TABLE))
MUTANT_TESTS     = $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
                     '!/^\#/ && index(units, " " $$2 " ") && $$9 == "" { print $$8 }' $(MUTANT_TABLE) | sort -u)
MUTANT_WAIVED    = $(shell awk -F'\t' '!/^\#/ && $$9 != "" { print $$1 }' $(MUTANT_TABLE))

# Rows start in the order of their tests' base run times, longest first, so
# the run does not end on a long test started last.
.PHONY: mutants
mutants:
	@rows="$(strip $(MUTANT_ROWS))"; tests="$(strip $(MUTANT_TESTS))"; \
	[ -n "$$rows" ] || { echo "no unit has joined"; echo "0 killed, 0 survived"; exit 0; }; \
	$(MAKE) -s --no-print-directory -j $(JOBS) BUILD=$(MUTANT_DIR)/base \
	  $(foreach test,$(MUTANT_TESTS),$(MUTANT_DIR)/base/test/$(test).status) >/dev/null; \
	for test in $$tests; do \
	  [ "$$(cat $(MUTANT_DIR)/base/test/$$test.status)" = pass ] \
	    || { echo "$$test fails without a fault, so its rows cannot run"; exit 1; }; \
	done; \
	for row in $$rows; do \
	  test=$$(awk -F'\t' -v id="$$row" '!/^#/ && $$1 == id { print $$8 }' $(MUTANT_TABLE)); \
	  echo "$$(cat $(MUTANT_DIR)/base/test/$$test.time 2>/dev/null || echo 0) $$row"; \
	done | sort -rn | cut -d' ' -f2 \
	  | MUTANT_DIR=$(MUTANT_DIR) xargs -P $(JOBS) -n 1 dv/mutants/run.sh \
	  | sort >$(MUTANT_DIR)/results.txt; \
	cat $(MUTANT_DIR)/results.txt; \
	for row in $(MUTANT_WAIVED); do echo "$$row waived"; done; \
	killed=$$(grep -c ' killed ' $(MUTANT_DIR)/results.txt); \
	survived=$$(grep -c ' survived ' $(MUTANT_DIR)/results.txt); \
	echo "$$killed killed, $$survived survived"; \
	[ "$$killed" -eq "$$(echo $$rows | wc -w)" ]
