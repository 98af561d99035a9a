# ============================================================================
# gates.mk : runs of the synthesized one-channel netlist
# ============================================================================

GATES_DIR       := $(BUILD)/gates
GATES_SYNTH     := $(BUILD)/synth/one_channel
GATES_NETLIST   := $(GATES_SYNTH)/evn_top.v
GATES_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELL_SETS := AO INVBUF OA SEQ SIMPLE
GATES_CELLS     := $(foreach set,$(GATES_CELL_SETS),$(wildcard $(GATES_CELL_DIR)/asap7sc7p5t_$(set)_RVT_*.v)) \
                   $(wildcard $(GATES_CELL_DIR)/empty.v)
GATES_PARAMS    := $(subst -G,-G ,$(one_channel_PARAMS))
GATES_TIME_S    ?= 3600

# ============================================================================
# Runs
# ============================================================================
# _START is random (every flop of the netlist starts from a value drawn from
# the seed) or x (every flop starts unknown). The RAM models start unknown in
# both. The watchdog is far below the RTL default, so a hung netlist ends in
# minutes.
GATES_RUNS := gates_smoke gates_reset

# top_smoke with its own seed and plusargs, from a random start as in RTL
gates_smoke_FILES := dv/gates/tb_top_gates.f
gates_smoke_TOP   := tb_top
gates_smoke_C     := dv/model/evn_model.c
gates_smoke_ARGS  := $(top_smoke_ARGS) +MAX_CYCLES=20000
gates_smoke_SEED  := $(top_smoke_SEED)
gates_smoke_START := random

# Reset for the single edge the specification asks for, then idle inputs
gates_reset_FILES := dv/gates/tb_gates_reset.f
gates_reset_TOP   := tb_gates_reset
gates_reset_C     :=
gates_reset_ARGS  := +RESET_CYCLES=1 +IDLE_CYCLES=500
gates_reset_SEED  := 1
gates_reset_START := x

# top_smoke again, from unknown flops. Not part of the gates target.
gates_smoke_x_FILES := $(gates_smoke_FILES)
gates_smoke_x_TOP   := $(gates_smoke_TOP)
gates_smoke_x_C     := $(gates_smoke_C)
gates_smoke_x_ARGS  := $(gates_smoke_ARGS)
gates_smoke_x_SEED  := $(gates_smoke_SEED)
gates_smoke_x_START := x

.PHONY: gates gates-smoke gates-reset gates-smoke-x

gates: $(addprefix $(GATES_DIR)/,$(addsuffix .status,$(GATES_RUNS)))
	@fail=0; \
	for name in $(GATES_RUNS); do \
	  echo "$$(cat $(GATES_DIR)/$$name.status) $$name"; \
	  [ "$$(cat $(GATES_DIR)/$$name.status)" = pass ] || fail=1; \
	done; \
	[ $$fail -eq 0 ]

gates-smoke: $(GATES_DIR)/gates_smoke.status
	@[ "$$(cat $<)" = pass ]

gates-reset: $(GATES_DIR)/gates_reset.status
	@[ "$$(cat $<)" = pass ]

gates-smoke-x: $(GATES_DIR)/gates_smoke_x.status
	@[ "$$(cat $<)" = pass ]

# A missing netlist or cell model, a time-out or a crash fails the run
$(GATES_DIR)/%.status: $(GATES_SYNTH)/results.rpt FORCE
	@mkdir -p $(@D)
	@log=$(GATES_DIR)/$*.log; start=$$(date +%s); \
	if [ ! -f $(GATES_NETLIST) ]; then \
	  echo "missing netlist $(GATES_NETLIST)" > $$log; rc=1; \
	elif [ "$(words $(GATES_CELLS))" != "$(words $(GATES_CELL_SETS) empty)" ]; then \
	  echo "cell models missing under $(GATES_CELL_DIR)" > $$log; rc=1; \
	else \
	  ( timeout $(GATES_TIME_S) $(call sim_cmd,$($*_FILES),$($*_C),$($*_TOP),$($*_SEED), \
	      $(GATES_NETLIST) $(GATES_CELLS) $(SIM_GATES_OPTS) $(GATES_PARAMS) $($*_ARGS) \
	      $(if $(filter random,$($*_START)),$(call sim_gates_random,$($*_SEED))),) ) \
	    > $$log 2>&1; rc=$$?; \
	fi; \
	secs=$$(( $$(date +%s) - start )); echo "elapsed_s $$secs" >> $$log; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log; then \
	  echo pass > $@; echo "PASS $* ($$secs s)"; \
	else \
	  echo fail > $@; echo "FAIL $* ($$secs s, log: $$log)"; \
	fi
