# ============================================================================
# tests.mk : top-level tests
# ============================================================================

TESTS += top_smoke
top_smoke_FILES := dv/tb/top.f
top_smoke_TOP   := tb_top
top_smoke_C     := dv/model/evn_model.c
top_smoke_ARGS  := +TEST=smoke
top_smoke_SEED  := 11
top_smoke_RANDSTATE := evn_top

TESTS += top_empty
top_empty_FILES := dv/tb/top.f
top_empty_TOP   := tb_top
top_empty_C     := dv/model/evn_model.c
top_empty_ARGS  := +TEST=empty
top_empty_SEED  := 12
top_empty_RANDSTATE := evn_top

TESTS += top_long_bag
top_long_bag_FILES := dv/tb/top.f
top_long_bag_TOP   := tb_top
top_long_bag_C     := dv/model/evn_model.c
top_long_bag_ARGS  := +TEST=longbag -G ROB_KBYTES=8
top_long_bag_SEED  := 13
top_long_bag_RANDSTATE := evn_top

TESTS += top_backpressure
top_backpressure_FILES := dv/tb/top.f
top_backpressure_TOP   := tb_top
top_backpressure_C     := dv/model/evn_model.c
top_backpressure_ARGS  := +TEST=backpressure
top_backpressure_SEED  := 14
top_backpressure_RANDSTATE := evn_top

TESTS += top_errors_skip
top_errors_skip_FILES := dv/tb/top.f
top_errors_skip_TOP   := tb_top
top_errors_skip_C     := dv/model/evn_model.c
top_errors_skip_ARGS  := +TEST=errors +POLICY=skip
top_errors_skip_SEED  := 15
top_errors_skip_RANDSTATE := evn_top

TESTS += top_errors_abort
top_errors_abort_FILES := dv/tb/top.f
top_errors_abort_TOP   := tb_top
top_errors_abort_C     := dv/model/evn_model.c
top_errors_abort_ARGS  := +TEST=errors +POLICY=abort
top_errors_abort_SEED  := 16
top_errors_abort_RANDSTATE := evn_top

TESTS += top_reset
top_reset_FILES := dv/tb/top.f
top_reset_TOP   := tb_top
top_reset_C     := dv/model/evn_model.c
top_reset_ARGS  := +TEST=reset
top_reset_SEED  := 17
top_reset_RANDSTATE := evn_top

TESTS += top_fence
top_fence_FILES := dv/tb/top.f
top_fence_TOP   := tb_top
top_fence_C     := dv/model/evn_model.c
top_fence_ARGS  := +TEST=fence
top_fence_SEED  := 18
top_fence_RANDSTATE := evn_top

TESTS += top_nine_row
top_nine_row_FILES := dv/tb/top.f
top_nine_row_TOP   := tb_top
top_nine_row_C     := dv/model/evn_model.c
top_nine_row_ARGS  := +TEST=nine_row
top_nine_row_SEED  := 19
top_nine_row_RANDSTATE := evn_top

TESTS += top_bag_error
top_bag_error_FILES := dv/tb/top.f
top_bag_error_TOP   := tb_top
top_bag_error_C     := dv/model/evn_model.c
top_bag_error_ARGS  := +TEST=bag_error
top_bag_error_SEED  := 20
top_bag_error_RANDSTATE := evn_top

TESTS += top_host_abort
top_host_abort_FILES := dv/tb/top.f
top_host_abort_TOP   := tb_top
top_host_abort_C     := dv/model/evn_model.c
top_host_abort_ARGS  := +TEST=host_abort
top_host_abort_SEED  := 21
top_host_abort_RANDSTATE := evn_top

TESTS += top_utilization
top_utilization_FILES := dv/tb/top.f
top_utilization_TOP   := tb_top
top_utilization_C     := dv/model/evn_model.c
top_utilization_ARGS  := +TEST=utilization +UTIL_JOBS=10 +UTIL_WARMUP=10000 +UTIL_WINDOW=100000
top_utilization_SEED  := 22
top_utilization_RANDSTATE := evn_top

TESTS += top_refresh_tight
top_refresh_tight_FILES := dv/tb/top.f
top_refresh_tight_TOP   := tb_top
top_refresh_tight_C     := dv/model/evn_model.c
top_refresh_tight_ARGS  := +TEST=refresh_tight
top_refresh_tight_SEED  := 23
top_refresh_tight_RANDSTATE := evn_top

TESTS += top_refresh_per_bank
top_refresh_per_bank_FILES := dv/tb/top.f
top_refresh_per_bank_TOP   := tb_top
top_refresh_per_bank_C     := dv/model/evn_model.c
top_refresh_per_bank_ARGS  := +TEST=refresh_per_bank
top_refresh_per_bank_SEED  := 24
top_refresh_per_bank_RANDSTATE := evn_top

TESTS += top_drain_force
top_drain_force_FILES := dv/tb/top.f
top_drain_force_TOP   := tb_top
top_drain_force_C     := dv/model/evn_model.c
top_drain_force_ARGS  := +TEST=drain_force
top_drain_force_SEED  := 25
top_drain_force_RANDSTATE := evn_top

TESTS += top_fallback_floor
top_fallback_floor_FILES := dv/tb/top.f
top_fallback_floor_TOP   := tb_top
top_fallback_floor_C     := dv/model/evn_model.c
top_fallback_floor_ARGS  := +TEST=fallback_floor
top_fallback_floor_SEED  := 26
top_fallback_floor_RANDSTATE := evn_top

TESTS += top_self_refresh
top_self_refresh_FILES := dv/tb/top.f
top_self_refresh_TOP   := tb_top
top_self_refresh_C     := dv/model/evn_model.c
top_self_refresh_ARGS  := +TEST=self_refresh
top_self_refresh_SEED  := 27
top_self_refresh_RANDSTATE := evn_top

TESTS += top_refresh_ratio
top_refresh_ratio_FILES := dv/tb/top.f
top_refresh_ratio_TOP   := tb_top
top_refresh_ratio_C     := dv/model/evn_model.c
top_refresh_ratio_ARGS  := +TEST=refresh_ratio
top_refresh_ratio_SEED  := 28
top_refresh_ratio_RANDSTATE := evn_top

TESTS += top_refresh_rate
top_refresh_rate_FILES := dv/tb/top.f
top_refresh_rate_TOP   := tb_top
top_refresh_rate_C     := dv/model/evn_model.c
top_refresh_rate_ARGS  := +TEST=refresh_rate
top_refresh_rate_SEED  := 32
top_refresh_rate_RANDSTATE := evn_top

TESTS += top_reg_fields
top_reg_fields_FILES := dv/tb/top.f
top_reg_fields_TOP   := tb_top
top_reg_fields_C     := dv/model/evn_model.c
top_reg_fields_ARGS  := +TEST=reg_fields
top_reg_fields_SEED  := 35
top_reg_fields_RANDSTATE := evn_top

# ============================================================================
# Other builds
# ============================================================================
TESTS += top_smoke_4ch
top_smoke_4ch_FILES := dv/tb/top.f
top_smoke_4ch_TOP   := tb_top
top_smoke_4ch_C     := dv/model/evn_model.c
top_smoke_4ch_ARGS  := +TEST=smoke -G NUM_CHANNELS=4
top_smoke_4ch_SEED  := 29
top_smoke_4ch_RANDSTATE := evn_top

TESTS += top_backpressure_2ch_b8
top_backpressure_2ch_b8_FILES := dv/tb/top.f
top_backpressure_2ch_b8_TOP   := tb_top
top_backpressure_2ch_b8_C     := dv/model/evn_model.c
top_backpressure_2ch_b8_ARGS  := +TEST=backpressure -G NUM_CHANNELS=2 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16 -G ROB_KBYTES=8
top_backpressure_2ch_b8_SEED  := 30
top_backpressure_2ch_b8_RANDSTATE := evn_top

TESTS += top_smoke_q32
top_smoke_q32_FILES := dv/tb/top.f
top_smoke_q32_TOP   := tb_top
top_smoke_q32_C     := dv/model/evn_model.c
top_smoke_q32_ARGS  := +TEST=smoke -G RQ_DEPTH=32 -G WQ_DEPTH=32
top_smoke_q32_SEED  := 31
top_smoke_q32_RANDSTATE := evn_top

TESTS += top_refresh_rate_2ch_b8
top_refresh_rate_2ch_b8_FILES := dv/tb/top.f
top_refresh_rate_2ch_b8_TOP   := tb_top
top_refresh_rate_2ch_b8_C     := dv/model/evn_model.c
top_refresh_rate_2ch_b8_ARGS  := +TEST=refresh_rate -G NUM_CHANNELS=2 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16 -G ROB_KBYTES=8
top_refresh_rate_2ch_b8_SEED  := 33
top_refresh_rate_2ch_b8_RANDSTATE := evn_top
