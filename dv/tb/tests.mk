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
