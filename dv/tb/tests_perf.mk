# ============================================================================
# tests_perf.mk : utilization, refresh cost and timing sweep
# ============================================================================

# $(call perf_test,NAME,SEED,ARGS[,LIST]): one measured run on the shipped
# build, joining LIST (TESTS unless given)
define perf_test
$(or $(4),TESTS) += $(1)
$(1)_FILES     := dv/tb/top.f
$(1)_TOP       := tb_top
$(1)_C         := dv/model/evn_model.c
$(1)_ARGS      := +TEST=perf $(3) -G NUM_CHANNELS=4
$(1)_SEED      := $(2)
$(1)_RANDSTATE := evn_top
endef

# $(call perf_ratio,NAME,TRAFFIC,MODES,LIST): the runs of MODES of one
# traffic against the same traffic without refresh. Each run is given by the
# stem of its log and its status file, which reads pass only when the
# simulator exited with status 0 and printed TEST PASSED.
perf_ratio_mode = $(if $(filter per_bank,$(1)),PER_BANK,$(if $(filter all_bank,$(1)),ALL_BANK,ROUND_ROBIN))
define perf_ratio
$(4) += $(1)
$(1)_FILES := dv/tb/perf_ratio.f
$(1)_TOP   := tb_perf_ratio
$(1)_SEED  := 1
$(1)_ARGS  := +RATIO_OFF=$(BUILD)/test/$(2)_no_refresh \
              $(foreach mode,$(3),+RATIO_$(call perf_ratio_mode,$(mode))=$(BUILD)/test/$(2)_$(mode))
$(BUILD)/test/$(1).status: $(addprefix $(BUILD)/test/$(2)_,$(addsuffix .status,no_refresh $(3)))
endef

# ============================================================================
# Gated: 200,000 measured cycles each
# ============================================================================
# perf_reads_per_bank carries the utilization target, and the refresh-cost
# ratios gate the per-bank runs against the runs without refresh.
$(eval $(call perf_test,perf_reads_per_bank,51,+PERF_REFRESH=per_bank +PERF_GATE))
$(eval $(call perf_test,perf_reads_no_refresh,51,+PERF_REFRESH=off))
$(eval $(call perf_test,perf_updates_per_bank,52,+PERF_REFRESH=per_bank +PERF_UPDATES=30))
$(eval $(call perf_test,perf_updates_no_refresh,52,+PERF_REFRESH=off +PERF_UPDATES=30))
$(eval $(call perf_ratio,perf_ratio_reads,perf_reads,per_bank,TESTS))
$(eval $(call perf_ratio,perf_ratio_updates,perf_updates,per_bank,TESTS))

# ============================================================================
# Printed only, outside CI (make perf)
# ============================================================================
# The all-bank and round-robin runs feed only the ratios' information lines,
# so they take the sweep's window of 40,000 cycles after the same warm-up.
$(eval $(call perf_test,perf_reads_all_bank,51,+PERF_REFRESH=all_bank +PERF_WINDOW=40000,PERF_TESTS))
$(eval $(call perf_test,perf_reads_round_robin,51,+PERF_REFRESH=round_robin +PERF_WINDOW=40000,PERF_TESTS))
$(eval $(call perf_test,perf_updates_all_bank,52,+PERF_REFRESH=all_bank +PERF_UPDATES=30 +PERF_WINDOW=40000,PERF_TESTS))
$(eval $(call perf_test,perf_updates_round_robin,52,+PERF_REFRESH=round_robin +PERF_UPDATES=30 +PERF_WINDOW=40000,PERF_TESTS))
$(eval $(call perf_ratio,perf_ratio_reads_modes,perf_reads,per_bank all_bank round_robin,PERF_TESTS))
$(eval $(call perf_ratio,perf_ratio_updates_modes,perf_updates,per_bank all_bank round_robin,PERF_TESTS))

# The gated reads with ECC records at D = 128, which take three bursts as
# plain records do. make perf prints its utilization beside the gated run's.
$(eval $(call perf_test,perf_reads_per_bank_ecc,51,+PERF_REFRESH=per_bank +PERF_ECC,PERF_TESTS))

$(eval $(call perf_test,perf_sweep_faw5_rrd1,53,+PERF_SWEEP +PERF_FAW=5 +PERF_RRD=1,PERF_TESTS))
$(eval $(call perf_test,perf_sweep_faw10_rrd2,53,+PERF_SWEEP +PERF_FAW=10 +PERF_RRD=2,PERF_TESTS))
$(eval $(call perf_test,perf_sweep_faw30_rrd6,53,+PERF_SWEEP +PERF_FAW=30 +PERF_RRD=6,PERF_TESTS))
$(eval $(call perf_test,perf_sweep_refi78,53,+PERF_SWEEP +PERF_REFI=6240,PERF_TESTS))
$(eval $(call perf_test,perf_sweep_rfcpb70,53,+PERF_SWEEP +PERF_RFCPB=70,PERF_TESTS))
$(eval $(call perf_test,perf_sweep_faw30_rrd6_rfcpb70,53,+PERF_SWEEP +PERF_FAW=30 +PERF_RRD=6 +PERF_RFCPB=70,PERF_TESTS))
