# ============================================================================
# Makefile : lint, test, elab, synthesis, layout and model targets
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
PERF_TESTS :=
-include $(sort $(wildcard dv/*/tests*.mk dv/unit/*/tests.mk))
KNOWN_FAIL := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

.PHONY: all lint test test-first elab model clean FORCE
all: lint test elab

# Longest tests first, by their CPU times measured in their simulator, so
# that a parallel run does not end on one long test. The rest follow in the
# order of their files. make test-times prints the times of the last run,
# and make test-first runs only the tests named here, which CI names ahead of
# the mutants so that they, and the builds they need, start first.
TEST_FIRST := top_refresh_ratio perf_reads_per_bank perf_reads_no_refresh perf_updates_per_bank \
              perf_updates_no_refresh top_sr_short_4ch top_utilization top_hist_wrap_4ch top_sr_owed_4ch \
              top_init_wait_4ch top_round_owed_4ch top_srx_limit_4ch top_owed_max_4ch \
              perf_reads_all_bank perf_reads_round_robin perf_updates_all_bank \
              perf_updates_round_robin perf_sweep_faw30_rrd6_rfcpb70 perf_sweep_faw30_rrd6 \
              perf_sweep_faw5_rrd1 perf_sweep_faw10_rrd2 perf_sweep_refi78 perf_sweep_rfcpb70
TEST_ORDER := $(filter $(TESTS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(TESTS))

# A run starts only when TEST_MEMORY_GB of memory is free, or after ten
# minutes of waiting, because a four-channel run in the simulator grows to 3
# GB and a parallel make with proofs beside it can otherwise run out.
TEST_MEMORY_GB ?= 4
wait_memory = waited=0; \
  while [ $$(awk '/^MemAvailable/ { print int($$2 / 1048576) }' /proc/meminfo) -lt $(TEST_MEMORY_GB) ] \
        && [ $$waited -lt 600 ]; do sleep 5; waited=$$((waited + 5)); done

# CPU seconds, user and system, of the waited children of a shell, from the
# second line of its times. times runs in the recipe's own shell, because in
# a pipeline it would count only the children of a subshell.
cpu_seconds = awk 'NR == 2 { total = 0; \
  for (i = 1; i <= 2; i++) { split($$i, part, "m"); sub("s", "", part[2]); total += part[1] * 60 + part[2] } \
  printf "%.0f\n", total }'

$(BUILD)/test/%.status: FORCE
	@mkdir -p $(@D)
	@$(wait_memory); \
	start=$$(date +%s); \
	if ( $(if $($*_CMD),$($*_CMD),$(call sim_cmd,$($*_FILES),$($*_C),$($*_TOP),$($*_SEED),$($*_ARGS),$($*_RANDSTATE))) ) \
	      > $(BUILD)/test/$*.log 2>&1 && grep -q '^TEST PASSED' $(BUILD)/test/$*.log; then \
	    result=pass; \
	  else \
	    result=fail; \
	  fi; \
	seconds=$$(( $$(date +%s) - start )); \
	times > $(BUILD)/test/$*.times; \
	$(cpu_seconds) $(BUILD)/test/$*.times > $(BUILD)/test/$*.cpu; \
	echo $$seconds > $(BUILD)/test/$*.time; \
	echo $$result > $@; \
	if [ $$result = pass ]; then echo "PASS $*  ($$seconds s, $$(cat $(BUILD)/test/$*.cpu) s CPU)"; \
	else echo "FAIL $*  ($$seconds s, log: $(BUILD)/test/$*.log)"; fi

test-first: $(addprefix $(BUILD)/test/,$(addsuffix .status,$(filter $(TESTS),$(TEST_FIRST))))

test: $(addprefix $(BUILD)/test/,$(addsuffix .status,$(TEST_ORDER)))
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

# Printed performance runs, outside CI: the all-bank and round-robin runs,
# the ratios with their information lines, the timing sweep and the gated
# reads with ECC records, whose lowest channel is printed beside the gated
# run's (a run of the ratios' inputs)
.PHONY: perf
perf: $(addprefix $(BUILD)/test/,$(addsuffix .status,$(PERF_TESTS)))
	@pass=0; fail=0; \
	for name in $(PERF_TESTS); do \
	  if [ "$$(cat $(BUILD)/test/$$name.status)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	grep -h 'throughput ratio\|utilization' $(addprefix $(BUILD)/test/,$(addsuffix .log,$(filter perf_ratio_%,$(PERF_TESTS)))); \
	for name in perf_reads_per_bank perf_reads_per_bank_ecc; do \
	  line=$$(grep -h 'lowest channel' $(BUILD)/test/$$name.log 2>/dev/null); \
	  if [ -n "$$line" ]; then echo "$$name: $$line"; \
	  else echo "$$name: no utilization line"; fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Test times of the last run, wall and CPU seconds, longest first
.PHONY: test-times
test-times:
	@for name in $(TESTS); do \
	  [ -f $(BUILD)/test/$$name.time ] && \
	    echo "$$(cat $(BUILD)/test/$$name.time) $$(cat $(BUILD)/test/$$name.cpu 2>/dev/null) $$name"; \
	done | sort -rn

# ============================================================================
# Lint
# ============================================================================
FORMAT_FILES := $(sort $(wildcard rtl/*/*.sv dv/*/*.sv dv/unit/*/*.sv))

lint: $(addprefix lint-,$(BUILDS)) lint-format

# Every source must come out of the formatter unchanged. A file the formatter
# cannot parse prints to standard error, which fails the check too.
lint-format: FORCE
	@mkdir -p $(BUILD)/lint
	@bad=0; \
	for file in $(FORMAT_FILES); do \
	  if ! verible-verilog-format --verify $$file > /dev/null 2> $(BUILD)/lint/format.err \
	     || [ -s $(BUILD)/lint/format.err ]; then \
	    echo "not formatted: $$file"; head -3 $(BUILD)/lint/format.err; bad=1; \
	  fi; \
	done; \
	[ $$bad -eq 0 ] && echo "format: $(words $(FORMAT_FILES)) files unchanged by the formatter"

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
SYNTH_TOP     ?= evn_top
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
	if $(call synth_cmd,$(@D),$(SYNTH_SDC),$(RTL_F),$(SYNTH_TOP),$(patsubst -G%,%,$($*_PARAMS))) \
	     > $(@D)/synth.log 2>&1; then \
	  echo "elapsed_s $$(( $$(date +%s) - start ))" > $(@D)/runtime.rpt; \
	  echo "synthesis $*: done in $$(( $$(date +%s) - start )) s"; \
	else \
	  rm -f $@; echo "synthesis $*: failed (log: $(@D)/synth.log)"; exit 1; \
	fi

# Netlist of the one-channel build in the simulator
include dv/gates/gates.mk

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
# Layout, outside CI
# ============================================================================
# The one-channel build exceeds 40,000 cells, so the layout runs unit by
# unit. Each block is a unit of the one-channel build at that build's sizes,
# except those below. The scheduler and the channel take the tested sizes
# (8 banks, queues of 16), because at the shipped sizes the scheduler alone
# has about 220,000 cells. The accumulator stage, its slice and the pooling
# unit are laid out at one chunk (D up to 128, where the build has 512),
# because the accumulator's element registers and drain buffer grow by a
# chunk for every 128 elements. The other pooling stages have no size
# parameter. The accumulator is laid out as one slice of its lanes
# (pool_acc_slice). The
# host unit and the channel at the tested sizes are also laid out whole,
# which covers the logic between their units.
#
# The pooling unit at one chunk (pool) is laid out around its input stage,
# its two row preparations and the accumulator's eight slices, which are
# placed whole from their own layouts as hard blocks (NAME_PNR_HARD). Its
# output stage, laid out alone as pool_out, is placed flat in it, because
# as a hard block its pins on every edge drew the drain nets round it and
# detailed routing did not close beside it. The pooling unit's own layout
# also takes the accumulator's bias sum and bag record, so it lays out every
# cell between the stages: job geometry, pair scheduler, step pipeline,
# chunk read and the release registers. The slices abut in two facing rows,
# with its own cells in the channel between, the row preparations beside the
# channel and the input stage to their right (slice_row.tcl). Its channel is
# twice the stage's. Laid out flat it has about 470,000 cells and ran out of
# memory in global placement, and the accumulator laid out flat (some
# 479,000 cells) took hours. The top level has no block, since at one
# channel it holds no logic of its own: its one gate, the AND of the
# channels' init_done bits, takes a single bit.
PNR_CONFIG := syn/pnr/config.mk
PNR_HOOKS  := syn/pnr/corner_report.tcl
PNR_BLOCKS ?= rob ecc amap load sched cmdarb refresh latency frontend fetch outwr stats pool_prep \
              pool_in pool_acc_slice pool_acc pool_out host channel pool

# The reorder buffer is compared after one edge of reset, and an x of its RTL
# may match any value. Synthesis takes the reset to be on at the start, and
# the output FIFO of three entries has a read index that can pass its end
# before reset. From every power-up state, or after reset with x taken
# strictly, the proof ends with no answer.
rob_PNR_TOP        := evn_rob
rob_PNR_PARAMS     := NUM_CHANNELS=1 ROB_LINES=1024
rob_PNR_UTIL       := 40
rob_PNR_EQ_RESET   := i_rst_n
rob_PNR_EQ_X       := any
# The check stage's comparison is guided by the stages of its synthesis.
# Without them it ended with no answer after 1,800 s, where it had proved
# earlier versions in 8 to 13 minutes. With them it proved in under 2.
ecc_PNR_TOP        := evn_ecc
ecc_PNR_EQ_STAGES  := yes
amap_PNR_TOP       := evn_amap
amap_PNR_PARAMS    := NUM_CHANNELS=1 NUM_BANKS=16 RQ_DEPTH=64 ROB_LINES=1024
load_PNR_TOP       := evn_load
load_PNR_PARAMS    := NUM_CHANNELS=1 NUM_BANKS=16 WQ_DEPTH=64
# The scheduler and the channel are compared after one edge of reset. Their
# queue entries' data fields take no reset, so each register that the reset
# leaves unset powers up equal to its partner in the other design, and one
# without a partner must never reach an output or a macro pin. Their synthesis
# keeps constant and equal registers and writes its stages, which guide the
# comparison to each register's partner.
sched_PNR_TOP      := evn_sched
sched_PNR_PARAMS   := NUM_BANKS=8 RQ_DEPTH=16 WQ_DEPTH=16
sched_PNR_EQ_RESET := i_rst_n
sched_PNR_EQ_UNSET := paired
sched_PNR_EQ_STAGES := yes
$(BUILD)/pnr/sched/synth/runtime.rpt: SYNTH_KEEP_REGISTERS = yes
# The arbiter has over 3,200 ports, so its die is sized by the pins
cmdarb_PNR_TOP     := evn_cmdarb
cmdarb_PNR_PARAMS  := NUM_BANKS=16
cmdarb_PNR_UTIL    := 25
refresh_PNR_TOP    := evn_refresh
refresh_PNR_PARAMS := NUM_BANKS=16
latency_PNR_TOP    := evn_latency
latency_PNR_PARAMS := PART_LINES=1024
latency_PNR_UTIL   := 40
frontend_PNR_TOP   := evn_frontend
frontend_PNR_PARAMS := NUM_CHANNELS=1 NUM_BANKS=16 RQ_DEPTH=64 ROB_KBYTES=32 DIM_LIMIT=512
fetch_PNR_TOP      := evn_fetch
outwr_PNR_TOP      := evn_outwr
stats_PNR_TOP      := evn_stats
stats_PNR_PARAMS   := NUM_CHANNELS=1 NUM_BANKS=16
pool_prep_PNR_TOP  := evn_pool_prep
pool_in_PNR_TOP    := evn_pool_in
# The accumulator is laid out as one slice of 16 lanes, with the settings
# that the whole stage needed. Hold padding at its inputs lands on nets that
# setup paths share, so the repair keeps 30 ps of setup in hand. Without M6
# and M7 its routing demand of M2 to M5 rises by about two fifths, so it is
# placed at a lower density than other blocks. Its die is fixed, with the
# netlist's cells filling about a third of the core and every pin on the top
# edge, on M3 and M5. Its sides are whole steps of the track grid that
# slice_row.tcl places blocks on, so that slices abut in a parent.
#
# The stage alone (pool_acc) places its eight slices in the same two facing
# rows, with its own logic (bias sum and bag record) in the channel between.
# Every input of the stage and of the pooling unit reaches a register at the
# end of the clock tree, so that hold at the port budget's 50 ps takes long
# buffer chains, which outgrow even the channel's buffer allowance.
#
# The clock tree of either parent meets the slices' clock pins and its own
# registers at the same time, and leaves the slices' own trees out of the
# balance. Balanced against them, it put the stage's registers 627 ps behind
# the slices' pins, at up to 997 ps, and every port of the stage then needed
# that much hold delay.
POOL_CTS_ARGS   := -sink_clustering_enable -repair_clock_nets -no_insertion_delay
POOL_SLICE_DIE  := 0 0 169.344 116.64
POOL_SLICE_CORE := 2.16 2.16 167.184 114.48
POOL_ACC_DIE    := 0 0 684.288 311.04
POOL_ACC_CORE   := 3.456 4.32 680.832 306.72
POOL_DIE        := 0 0 990.144 406.08
POOL_CORE       := 3.456 4.32 986.688 401.76
pool_acc_slice_PNR_TOP    := evn_pool_acc_slice
pool_acc_slice_PNR_PARAMS := MAX_CHUNKS=1 LANES=16
pool_acc_slice_PNR_VARS   := SETUP_SLACK_MARGIN=30 PLACE_DENSITY=0.50 CORE_UTILIZATION= \
                             DIE_AREA='$(POOL_SLICE_DIE)' CORE_AREA='$(POOL_SLICE_CORE)' \
                             IO_CONSTRAINTS=$(abspath syn/pnr/top_pins.tcl) IO_PLACER_V='M3 M5'
pool_acc_PNR_TOP          := evn_pool_acc
pool_acc_PNR_PARAMS       := MAX_CHUNKS=1
pool_acc_PNR_HARD         := pool_acc_slice
pool_acc_PNR_VARS         := CORE_UTILIZATION= DIE_AREA='$(POOL_ACC_DIE)' CORE_AREA='$(POOL_ACC_CORE)' \
                             MACRO_PLACEMENT_TCL=$(abspath syn/pnr/slice_row.tcl) CTS_ARGS='$(POOL_CTS_ARGS)'
pool_acc_PNR_POST_CTS     := syn/pnr/hold_repair_pool.tcl
pool_out_PNR_TOP   := evn_pool_out
pool_PNR_TOP       := evn_pool
pool_PNR_PARAMS    := DIM_LIMIT=128
pool_PNR_HARD      := pool_in pool_prep pool_acc_slice
pool_PNR_VARS      := CORE_UTILIZATION= DIE_AREA='$(POOL_DIE)' CORE_AREA='$(POOL_CORE)' \
                      MACRO_PLACEMENT_TCL=$(abspath syn/pnr/slice_row.tcl) CTS_ARGS='$(POOL_CTS_ARGS)'
pool_PNR_POST_CTS  := syn/pnr/hold_repair_pool.tcl
host_PNR_TOP       := evn_host
host_PNR_PARAMS    := NUM_CHANNELS=1 NUM_BANKS=16 RQ_DEPTH=64 ROB_KBYTES=32 DIM_LIMIT=512
channel_PNR_TOP    := evn_channel
channel_PNR_PARAMS := NUM_BANKS=8 RQ_DEPTH=16 WQ_DEPTH=16 PART_LINES=1024
# The channel registers its configuration at its input, so some 5,000 inputs
# reach a register or macro pin directly and each needs hold buffers.
channel_PNR_POST_CTS := syn/pnr/hold_repair.tcl
channel_PNR_EQ_RESET := i_rst_n
channel_PNR_EQ_UNSET := paired
channel_PNR_EQ_STAGES := yes
$(BUILD)/pnr/channel/synth/runtime.rpt: SYNTH_KEEP_REGISTERS = yes

# The summary takes the hard blocks of every listed block as well, each once
# and ahead of its parent, so that a parent laid out alone shows them too
pnr_with_hard = $(foreach block,$(1),$(call pnr_with_hard,$($(block)_PNR_HARD)) $(block))
pnr_unique    = $(if $(1),$(firstword $(1)) $(call pnr_unique,$(filter-out $(firstword $(1)),$(1))))
PNR_SUMMARY := $(strip $(call pnr_unique,$(call pnr_with_hard,$(PNR_BLOCKS))))
PNR_RESULTS := $(foreach block,$(PNR_SUMMARY),$(BUILD)/pnr/$(block)/flow.rpt \
                 $(BUILD)/pnr/$(block)/eq/result.rpt)
PNR_LIST    := $(foreach block,$(PNR_SUMMARY),$(block)=$(BUILD)/pnr/$(block))

# Hard blocks: a block that a parent places whole keeps its power grid below
# M6, and its abstract views (LEF and a Liberty model per corner) are written
# from its routed layout. The parent's layout reads them.
PNR_HARD_BLOCKS  = $(sort $(foreach name,$(filter %_PNR_HARD,$(.VARIABLES)),$($(name))))
pnr_config      = $(if $($(1)_PNR_HARD),syn/pnr/parent.mk,$(if $(filter $(1),$(PNR_HARD_BLOCKS)),syn/pnr/hard_block.mk,$(PNR_CONFIG)))
pnr_results     = $(abspath $(BUILD)/pnr/$(1)/flow/results/asap7/$($(1)_PNR_TOP)/base)
pnr_hard_stems  = $(foreach block,$($(1)_PNR_HARD),$(call pnr_results,$(block))/$($(block)_PNR_TOP))
pnr_hard_tops   = $(sort $(foreach block,$($(1)_PNR_HARD),$($(block)_PNR_TOP)))
pnr_var_scripts = $(filter %.tcl,$(subst =, ,$($(1)_PNR_VARS)))

.PHONY: pnr
.PRECIOUS: $(BUILD)/pnr/%/synth/netlist.v $(BUILD)/pnr/%/synth/runtime.rpt $(BUILD)/pnr/%/abstract.rpt
pnr: $(PNR_RESULTS)
	$(call pnr_report_cmd,$(PNR_LIST),$(BUILD)/pnr/summary.txt)

# The netlist is replaced only when its logic changed, so that a change in
# another unit leaves the block's layout standing. Its first line names the
# build of the synthesis tool and is left out of the comparison. A parent is
# built with its hard blocks as instances, timed by their slow-corner models.
.SECONDEXPANSION:
$(BUILD)/pnr/%/synth/runtime.rpt: $(SYNTH_SOURCES) $$(foreach block,$$($$*_PNR_HARD),$(BUILD)/pnr/$$(block)/abstract.rpt)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if $(call synth_cmd,$(@D),$(SYNTH_SDC),$(RTL_F),$($*_PNR_TOP),$($*_PNR_PARAMS),$(PNR_CORES),$(call pnr_hard_tops,$*),$(addsuffix _WC.lib,$(call pnr_hard_stems,$*)),$(if $($*_PNR_EQ_STAGES),$(@D)/stages)) \
	     > $(@D)/synth.log 2>&1; then \
	  if [ -f $(@D)/netlist.v ] && \
	     [ "$$(tail -n +2 $(@D)/$($*_PNR_TOP).v | cksum)" = "$$(tail -n +2 $(@D)/netlist.v | cksum)" ]; then \
	    rm $(@D)/$($*_PNR_TOP).v; echo "synthesis $*: netlist unchanged"; \
	  else \
	    mv $(@D)/$($*_PNR_TOP).v $(@D)/netlist.v; echo "synthesis $*: done in $$(( $$(date +%s) - start )) s"; \
	  fi; \
	  echo "elapsed_s $$(( $$(date +%s) - start ))" > $@; \
	else \
	  rm -f $@; echo "synthesis $*: failed (log: $(@D)/synth.log)"; exit 1; \
	fi

$(BUILD)/pnr/%/synth/netlist.v: $(BUILD)/pnr/%/synth/runtime.rpt ;

# The flow folder keeps a checksum of its inputs. With the same inputs a
# finished layout stands and an unfinished one resumes at its failed stage;
# the flow's own synthesis results are then marked old, or the flow would
# redo every stage. A failed layout leaves its reports missing, so the
# summary fails on it. The flow's own make runs serially, because its
# floorplan stage stops on a missing SDC when make -j hands it job slots.
PNR_FLOW_RESULTS = $(call pnr_results,$*)
PNR_FLOW_KEEP    = -o $(PNR_FLOW_RESULTS)/1_2_yosys.v -o $(PNR_FLOW_RESULTS)/1_2_yosys.sdc

# A block may name a script of its own to run after clock tree synthesis
# (NAME_PNR_POST_CTS) and set flow variables of its own (NAME_PNR_VARS, as
# NAME=VALUE words). Both join its checksum, as do the report hooks (the
# wiring check among them), the scripts that its variables name, a parent's
# settings and the abstract views of its hard blocks. Each is also a
# prerequisite, with a hard block's abstract.rpt standing for its views. A
# change to this file reruns the comparison, which leaves a layout with
# unchanged inputs standing.
$(BUILD)/pnr/%/flow.rpt: $(BUILD)/pnr/%/synth/netlist.v $(PNR_CONFIG) $(PNR_HOOKS) $(PNR_WIRING_HOOK) \
                         $(SYNTH_SDC) $$($$*_PNR_POST_CTS) $$(call pnr_config,$$*) Makefile \
                         $$(call pnr_var_scripts,$$*) \
                         $$(foreach block,$$($$*_PNR_HARD),$(BUILD)/pnr/$$(block)/abstract.rpt)
	@inputs="$$(tail -n +2 $< | cat - $(PNR_CONFIG) $(PNR_HOOKS) $(PNR_WIRING_HOOK) $(SYNTH_SDC) | cksum) $(strip \
	  $($*_PNR_UTIL) $($*_PNR_VARS) $(if $($*_PNR_POST_CTS),$$(cksum < $($*_PNR_POST_CTS))) \
	  $(foreach script,$(call pnr_var_scripts,$*),$$(cksum < $(script))) \
	  $(if $(filter-out $(PNR_CONFIG),$(call pnr_config,$*)),$$(cat $(call pnr_config,$*) \
	    $(foreach stem,$(call pnr_hard_stems,$*),$(stem).lef $(stem)_WC.lib $(stem)_BC.lib) | cksum)))"; \
	if [ "$$inputs" = "$$(cat $(@D)/flow/inputs.sum 2>/dev/null)" ]; then \
	  if [ -f $@ ]; then echo "layout $*: inputs unchanged"; exit 0; fi; \
	else \
	  rm -rf $(@D)/flow; mkdir -p $(@D)/flow; echo "$$inputs" > $(@D)/flow/inputs.sum; \
	  rm -f $(@D)/flow.log; \
	fi; \
	resume=""; \
	if [ -f $(PNR_FLOW_RESULTS)/1_2_yosys.v ]; then \
	  resume="$(PNR_FLOW_KEEP)"; \
	fi; \
	start=$$(date +%s); \
	if ( $(call pnr_flow_cmd,$(@D)/flow,$(call pnr_config,$*),$($*_PNR_TOP),$<,$($*_PNR_UTIL)) -j1 \
	       $($*_PNR_VARS) \
	       $(if $($*_PNR_POST_CTS),POST_CTS_TCL=$(abspath $($*_PNR_POST_CTS))) \
	       $(if $($*_PNR_HARD),HARD_BLOCKS='$(call pnr_hard_stems,$*)') $$resume ) \
	     >> $(@D)/flow.log 2>&1; then \
	  echo "elapsed_s $$(( $$(date +%s) - start ))" > $@; \
	  echo "layout $*: done in $$(( $$(date +%s) - start )) s"; \
	else \
	  rm -f $@; echo "layout $*: failed (log: $(@D)/flow.log)"; \
	fi

# Abstract views of a hard block, from its routed layout. Both corners are
# written in one run, because the layout's SDC names the slow library in its
# driving cells and a run that loads the BC corner alone stops reading it.
$(BUILD)/pnr/%/abstract.rpt: $(BUILD)/pnr/%/flow.rpt
	@if [ ! -f $< ]; then echo "abstract $*: no finished layout"; exit 1; fi
	@rm -f $(@D)/abstract_*.log $(@D)/abstract_*.rc
	@if $(call pnr_flow_cmd,$(@D)/flow,$(call pnr_config,$*),$($*_PNR_TOP),$(BUILD)/pnr/$*/synth/netlist.v,$($*_PNR_UTIL),generate_abstract) \
	      -j1 $(PNR_FLOW_KEEP) $($*_PNR_VARS) > $(@D)/abstract.log 2>&1 && \
	     [ "$$(tail -n 1 $(PNR_FLOW_RESULTS)/$($*_PNR_TOP).lef)" = "END LIBRARY" ] && \
	     for view in _WC.lib _BC.lib; do \
	       [ -s $(PNR_FLOW_RESULTS)/$($*_PNR_TOP)$$view ] || exit 1; done; then \
	  cksum $(PNR_FLOW_RESULTS)/$($*_PNR_TOP).lef $(PNR_FLOW_RESULTS)/$($*_PNR_TOP)_*.lib > $@; \
	  echo "abstract $*: written"; \
	else \
	  rm -f $@; echo "abstract $*: failed (log: $(@D)/abstract.log)"; exit 1; \
	fi

# The routed netlist against the RTL of the same block, whose reference is
# written again from the RTL
$(BUILD)/pnr/%/eq/result.rpt: $(BUILD)/pnr/%/flow.rpt $(SYNTH_SOURCES) $(BLOCK_EQUIV_SCRIPT) \
                              $(FLOW_MK) Makefile
	@if $(call block_equiv_cmd,$(@D),$(BUILD)/pnr/$*/flow/results/asap7/$($*_PNR_TOP)/base/6_final.v,$(RTL_F),$($*_PNR_TOP),$($*_PNR_PARAMS),$($*_PNR_EQ_RESET),$($*_PNR_EQ_X),$(call pnr_hard_tops,$*),$($*_PNR_EQ_UNSET),$(if $($*_PNR_EQ_STAGES),$(BUILD)/pnr/$*/synth/stages)); then \
	  echo "equivalence $*: $$(head -1 $@)"; \
	else \
	  echo "equivalence $*: not run ($$(head -1 $@))"; \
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

# ============================================================================
# Line, branch and cover-point coverage
# ============================================================================
-include dv/coverage/coverage.mk

clean:
	rm -rf $(BUILD)

FORCE:
