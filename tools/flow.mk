# ============================================================================
# flow.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# This file, a prerequisite of what its commands build
FLOW_MK := $(lastword $(MAKEFILE_LIST))

# ============================================================================
# Simulation
# ============================================================================
# $(call sim_cmd,FILELIST,C_SOURCES,TOP,SEED,ARGS,RANDSTATE_MODULE)
# SIM_ERROR_LIMIT, when set, ends a run at that many errors.
SIM_ERROR_LIMIT ?=
sim_cmd = poppy sim -f $(1) $(2) --top $(3) --seed $(4) \
          $(if $(strip $(6)),--two-state=random:$(4) --two-state-module $(strip $(6))) \
          $(if $(SIM_ERROR_LIMIT),--stop-after-errors $(SIM_ERROR_LIMIT)) \
          $(5)

# $(call sim_compile_cmd,FILELIST,TOP,ARGS): compile and elaborate, no run
sim_compile_cmd = poppy sim --lint-only -f $(1) --top $(2) $(3)

# Netlist runs: the cell models' specify blocks are dropped, so every cell has
# zero delay, and files without a timescale take that of the cell models.
SIM_GATES_OPTS := -nospecify --timescale 1ns/10ps

# $(call sim_gates_random,SEED): the netlist's flops start from random values.
# The two-state random start of sim_cmd needed over 4 GB on the netlist.
sim_gates_random = -initreg random:$(1)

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

# ============================================================================
# Synthesis
# ============================================================================
# ASAP7 slow corner, RVT. The standard cells come first because the first
# library sets the time unit (ps); the macros' libraries are in ns.
SYNTH_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_STD_LIBS := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS   := fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
                  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_LIBS     := $(addprefix $(SYNTH_LIB_DIR)/,$(SYNTH_STD_LIBS) $(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS  ?= 4
SYNTH_SCRIPT   := tools/synth.tcl

# $(call synth_cmd,OUT_DIR,SDC,FILELIST,TOP,PARAMS[,THREADS[,BOXES,BOX_LIBS[,STAGES]]]):
# PARAMS as NAME=VALUE words. BOXES are modules kept as hard blocks, timed by
# the Liberty files BOX_LIBS. STAGES is a folder for the inner stages that
# guide the equivalence check, with the register record beside the netlist.
# SYNTH_KEEP_REGISTERS keeps constant registers and registers equal to others,
# so that each register of the RTL that something reads has its own flop.
SYNTH_KEEP_REGISTERS ?=
synth_cmd = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
            SYNTH_THREADS=$(or $(6),$(SYNTH_THREADS)) SYNTH_BUILD_MARGIN='$(SYNTH_BUILD_MARGIN)' \
            SYNTH_KEEP_REGISTERS='$(SYNTH_KEEP_REGISTERS)' \
            SYNTH_BOXES='$(strip $(7))' SYNTH_BOX_LIBS='$(strip $(8))' SYNTH_STAGES='$(strip $(9))' \
            gatesyn $(SYNTH_SCRIPT) $(1) $(2) $(3) $(4) $(5)

# The whole design is built with 300 ps of setup margin and timed without
# it. gatesyn sizes the logic for its own layout estimate, in which nets of
# high fan-out are buffered, while its reports take wires by fan-out alone
# and leave those nets unbuffered, so a build without margin misses the clock
# in the reports by up to some 250 ps. The blocks of the layout are built
# without it, since the layout repairs those nets.
SYNTH_BUILD_MARGIN ?=
$(BUILD)/synth/%/results.rpt: SYNTH_BUILD_MARGIN = 300

# $(call synth_report_cmd,NAME=FOLDER..,OUTPUT,EXTRA_OPTIONS)
synth_report_cmd = python3 tools/synth_report.py $(1) --output $(2) $(3)

# Units kept as modules for the per-unit cell counts
SYNTH_UNITS    ?= evn_host evn_frontend evn_fetch evn_outwr evn_stats evn_amap evn_load \
                  evn_channel evn_sched evn_refresh evn_cmdarb evn_rob \
                  evn_pool evn_pool_in evn_pool_queue evn_pool_prep evn_pool_acc evn_pool_out

# $(call synth_units_cmd,OUT_DIR,SDC,FILELIST,PARAMS)
synth_units_cmd = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
                  SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_KEEP='$(SYNTH_UNITS)' \
                  gatesyn tools/synth_units.tcl $(1) $(2) $(3) $(4)

# $(call synth_units_report_cmd,FOLDER,OUTPUT)
synth_units_report_cmd = python3 tools/synth_units_report.py $(1) --output $(2)

# ============================================================================
# Layout
# ============================================================================
# Each block is synthesized alone by synth_cmd, then laid out by the stock
# flow with the router in place of openroad. Given SYNTH_NETLIST_FILES, the flow's
# synthesis step only copies the block's netlist and the SDC.
PNR_EXE   ?= $(shell command -v laypnr)
PNR_CORES ?= 3

# The router's own check of the routed wiring, run before the final report
PNR_WIRING_HOOK := tools/pnr_wiring.tcl

# $(call pnr_flow_cmd,WORK_HOME,CONFIG,TOP,NETLIST,UTILIZATION[,TARGET])
pnr_flow_cmd = $(MAKE) -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath $(2)) WORK_HOME=$(abspath $(1)) \
                 DESIGN_NAME=$(3) BLOCK_NETLIST=$(abspath $(4)) \
                 BLOCK_UTILIZATION=$(5) \
                 OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
                 PRE_FINAL_REPORT_TCL=$(abspath $(PNR_WIRING_HOOK)) $(or $(6),finish)

# $(call block_equiv_cmd,OUT_DIR,NETLIST,FILELIST,TOP,PARAMS[,RESET[,X[,BOXES[,UNSET[,HINTS]]]]]):
# RESET names an active-low reset, and the designs are compared after it.
# X any lets an x of the RTL match any value of the netlist. BOXES are
# modules laid out as hard blocks, compared at their pins. UNSET paired
# compares both designs after the reset, with each register that the reset
# leaves unset powering up equal to its partner in the other design. HINTS
# is the folder of stages from the block's synthesis.
BLOCK_EQUIV_SCRIPT := tools/block_eqcheck.sh
block_equiv_cmd = SYNTH_LIBS='$(SYNTH_LIBS)' EQCHECK_RESET='$(6)' EQCHECK_X='$(7)' \
                  EQCHECK_BOXES='$(strip $(8))' EQCHECK_UNSET='$(strip $(9))' \
                  EQCHECK_HINTS='$(strip $(10))' \
                  $(BLOCK_EQUIV_SCRIPT) $(1) $(2) $(3) $(4) $(5)

# $(call pnr_report_cmd,NAME=FOLDER..,OUTPUT): the clocks of every block are
# held against those of SYNTH_SDC
pnr_report_cmd = python3 tools/pnr_report.py $(1) --sdc $(SYNTH_SDC) --output $(2)
