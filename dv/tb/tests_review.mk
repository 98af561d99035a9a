# ============================================================================
# tests_review.mk : self-refresh exit and drain repeat tests
# ============================================================================

TESTS += review_t1_srx_bank15
review_t1_srx_bank15_FILES := dv/tb/top.f
review_t1_srx_bank15_TOP   := tb_top
review_t1_srx_bank15_C     := dv/model/evn_model.c
review_t1_srx_bank15_ARGS  := +TEST=review_t1_srx_bank15
review_t1_srx_bank15_SEED  := 61
review_t1_srx_bank15_RANDSTATE := evn_top

TESTS += review_t5_rr_exit
review_t5_rr_exit_FILES := dv/tb/top.f
review_t5_rr_exit_TOP   := tb_top
review_t5_rr_exit_C     := dv/model/evn_model.c
review_t5_rr_exit_ARGS  := +TEST=review_t5_rr_exit
review_t5_rr_exit_SEED  := 62
review_t5_rr_exit_RANDSTATE := evn_top

TESTS += review_t2_drain_repeat
review_t2_drain_repeat_FILES := dv/tb/top.f
review_t2_drain_repeat_TOP   := tb_top
review_t2_drain_repeat_C     := dv/model/evn_model.c
review_t2_drain_repeat_ARGS  := +TEST=review_t2_drain_repeat
review_t2_drain_repeat_SEED  := 63
review_t2_drain_repeat_RANDSTATE := evn_top

TESTS += review_t5_rr_catch_up
review_t5_rr_catch_up_FILES := dv/tb/top.f
review_t5_rr_catch_up_TOP   := tb_top
review_t5_rr_catch_up_C     := dv/model/evn_model.c
review_t5_rr_catch_up_ARGS  := +TEST=review_t5_rr_catch_up
review_t5_rr_catch_up_SEED  := 66
review_t5_rr_catch_up_RANDSTATE := evn_top

TESTS += review_t5_rr_behind
review_t5_rr_behind_FILES := dv/tb/top.f
review_t5_rr_behind_TOP   := tb_top
review_t5_rr_behind_C     := dv/model/evn_model.c
review_t5_rr_behind_ARGS  := +TEST=review_t5_rr_behind
review_t5_rr_behind_SEED  := 68
review_t5_rr_behind_RANDSTATE := evn_top

TESTS += top_forced_round_robin
top_forced_round_robin_FILES := dv/tb/top.f
top_forced_round_robin_TOP   := tb_top
top_forced_round_robin_C     := dv/model/evn_model.c
top_forced_round_robin_ARGS  := +TEST=forced_round_robin
top_forced_round_robin_SEED  := 81
top_forced_round_robin_RANDSTATE := evn_top

TESTS += top_forced_per_bank
top_forced_per_bank_FILES := dv/tb/top.f
top_forced_per_bank_TOP   := tb_top
top_forced_per_bank_C     := dv/model/evn_model.c
top_forced_per_bank_ARGS  := +TEST=forced_per_bank
top_forced_per_bank_SEED  := 82
top_forced_per_bank_RANDSTATE := evn_top
