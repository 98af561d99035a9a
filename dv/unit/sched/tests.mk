# ============================================================================
# tests.mk : channel scheduler unit tests
# ============================================================================

TESTS += sched_r3
sched_r3_FILES                    := dv/unit/sched/sched.f
sched_r3_TOP                      := tb_sched
sched_r3_C                        :=
sched_r3_ARGS                     := +TEST=r3
sched_r3_SEED                     := 3
sched_r3_RANDSTATE                := evn_sched

TESTS += sched_r3_b8_q16
sched_r3_b8_q16_FILES             := dv/unit/sched/sched.f
sched_r3_b8_q16_TOP               := tb_sched
sched_r3_b8_q16_C                 :=
sched_r3_b8_q16_ARGS              := +TEST=r3 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16
sched_r3_b8_q16_SEED              := 5
sched_r3_b8_q16_RANDSTATE         := evn_sched

TESTS += sched_r4_fence
sched_r4_fence_FILES              := dv/unit/sched/sched.f
sched_r4_fence_TOP                := tb_sched
sched_r4_fence_C                  :=
sched_r4_fence_ARGS               := +TEST=r4_fence
sched_r4_fence_SEED               := 7
sched_r4_fence_RANDSTATE          := evn_sched

TESTS += sched_r4_read_wait
sched_r4_read_wait_FILES          := dv/unit/sched/sched.f
sched_r4_read_wait_TOP            := tb_sched
sched_r4_read_wait_C              :=
sched_r4_read_wait_ARGS           := +TEST=r4_read_wait
sched_r4_read_wait_SEED           := 11
sched_r4_read_wait_RANDSTATE      := evn_sched

TESTS += sched_r4_high
sched_r4_high_FILES               := dv/unit/sched/sched.f
sched_r4_high_TOP                 := tb_sched
sched_r4_high_C                   :=
sched_r4_high_ARGS                := +TEST=r4_high
sched_r4_high_SEED                := 13
sched_r4_high_RANDSTATE           := evn_sched

TESTS += sched_r4_high_b8_q16
sched_r4_high_b8_q16_FILES        := dv/unit/sched/sched.f
sched_r4_high_b8_q16_TOP          := tb_sched
sched_r4_high_b8_q16_C            :=
sched_r4_high_b8_q16_ARGS         := +TEST=r4_high -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16
sched_r4_high_b8_q16_SEED         := 17
sched_r4_high_b8_q16_RANDSTATE    := evn_sched

TESTS += sched_write_age
sched_write_age_FILES             := dv/unit/sched/sched.f
sched_write_age_TOP               := tb_sched
sched_write_age_C                 :=
sched_write_age_ARGS              := +TEST=write_age
sched_write_age_SEED              := 19
sched_write_age_RANDSTATE         := evn_sched

TESTS += sched_r5
sched_r5_FILES                    := dv/unit/sched/sched.f
sched_r5_TOP                      := tb_sched
sched_r5_C                        :=
sched_r5_ARGS                     := +TEST=r5 +REFUSE=20 +COUNT=3000
sched_r5_SEED                     := 23
sched_r5_RANDSTATE                := evn_sched

TESTS += sched_force
sched_force_FILES                 := dv/unit/sched/sched.f
sched_force_TOP                   := tb_sched
sched_force_C                     :=
sched_force_ARGS                  := +TEST=force
sched_force_SEED                  := 29
sched_force_RANDSTATE             := evn_sched

TESTS += sched_aged
sched_aged_FILES                  := dv/unit/sched/sched.f
sched_aged_TOP                    := tb_sched
sched_aged_C                      :=
sched_aged_ARGS                   := +TEST=aged
sched_aged_SEED                   := 31
sched_aged_RANDSTATE              := evn_sched

TESTS += sched_rand_b16_q64
sched_rand_b16_q64_FILES          := dv/unit/sched/sched.f
sched_rand_b16_q64_TOP            := tb_sched
sched_rand_b16_q64_C              :=
sched_rand_b16_q64_ARGS           := +TEST=random +REFUSE=10 +COUNT=4000
sched_rand_b16_q64_SEED           := 37
sched_rand_b16_q64_RANDSTATE      := evn_sched

TESTS += sched_rand_b16_q32
sched_rand_b16_q32_FILES          := dv/unit/sched/sched.f
sched_rand_b16_q32_TOP            := tb_sched
sched_rand_b16_q32_C              :=
sched_rand_b16_q32_ARGS           := +TEST=random +REFUSE=10 +COUNT=4000 -G NUM_BANKS=16 -G RQ_DEPTH=32 -G WQ_DEPTH=32
sched_rand_b16_q32_SEED           := 41
sched_rand_b16_q32_RANDSTATE      := evn_sched

TESTS += sched_rand_b16_q16
sched_rand_b16_q16_FILES          := dv/unit/sched/sched.f
sched_rand_b16_q16_TOP            := tb_sched
sched_rand_b16_q16_C              :=
sched_rand_b16_q16_ARGS           := +TEST=random +REFUSE=10 +COUNT=4000 -G NUM_BANKS=16 -G RQ_DEPTH=16 -G WQ_DEPTH=16
sched_rand_b16_q16_SEED           := 43
sched_rand_b16_q16_RANDSTATE      := evn_sched

TESTS += sched_rand_b8_q64
sched_rand_b8_q64_FILES           := dv/unit/sched/sched.f
sched_rand_b8_q64_TOP             := tb_sched
sched_rand_b8_q64_C               :=
sched_rand_b8_q64_ARGS            := +TEST=random +REFUSE=10 +COUNT=4000 -G NUM_BANKS=8 -G RQ_DEPTH=64 -G WQ_DEPTH=64
sched_rand_b8_q64_SEED            := 47
sched_rand_b8_q64_RANDSTATE       := evn_sched

TESTS += sched_rand_b8_q32
sched_rand_b8_q32_FILES           := dv/unit/sched/sched.f
sched_rand_b8_q32_TOP             := tb_sched
sched_rand_b8_q32_C               :=
sched_rand_b8_q32_ARGS            := +TEST=random +REFUSE=10 +COUNT=4000 -G NUM_BANKS=8 -G RQ_DEPTH=32 -G WQ_DEPTH=32
sched_rand_b8_q32_SEED            := 53
sched_rand_b8_q32_RANDSTATE       := evn_sched

TESTS += sched_rand_b8_q16
sched_rand_b8_q16_FILES           := dv/unit/sched/sched.f
sched_rand_b8_q16_TOP             := tb_sched
sched_rand_b8_q16_C               :=
sched_rand_b8_q16_ARGS            := +TEST=random +REFUSE=10 +COUNT=4000 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16
sched_rand_b8_q16_SEED            := 59
sched_rand_b8_q16_RANDSTATE       := evn_sched

TESTS += sched_rand_age2000
sched_rand_age2000_FILES          := dv/unit/sched/sched.f
sched_rand_age2000_TOP            := tb_sched
sched_rand_age2000_C              :=
sched_rand_age2000_ARGS           := +TEST=random +REFUSE=20 +AGE=2000 +COUNT=4000
sched_rand_age2000_SEED           := 61
sched_rand_age2000_RANDSTATE      := evn_sched

TESTS += sched_rand_age2000_s107
sched_rand_age2000_s107_FILES     := dv/unit/sched/sched.f
sched_rand_age2000_s107_TOP       := tb_sched
sched_rand_age2000_s107_C         :=
sched_rand_age2000_s107_ARGS      := +TEST=random +REFUSE=20 +AGE=2000 +COUNT=4000
sched_rand_age2000_s107_SEED      := 107
sched_rand_age2000_s107_RANDSTATE := evn_sched

TESTS += sched_rand_age2000_s117
sched_rand_age2000_s117_FILES     := dv/unit/sched/sched.f
sched_rand_age2000_s117_TOP       := tb_sched
sched_rand_age2000_s117_C         :=
sched_rand_age2000_s117_ARGS      := +TEST=random +REFUSE=20 +AGE=2000 +COUNT=4000
sched_rand_age2000_s117_SEED      := 117
sched_rand_age2000_s117_RANDSTATE := evn_sched

TESTS += sched_rand_age2000_s119
sched_rand_age2000_s119_FILES     := dv/unit/sched/sched.f
sched_rand_age2000_s119_TOP       := tb_sched
sched_rand_age2000_s119_C         :=
sched_rand_age2000_s119_ARGS      := +TEST=random +REFUSE=20 +AGE=2000 +COUNT=4000
sched_rand_age2000_s119_SEED      := 119
sched_rand_age2000_s119_RANDSTATE := evn_sched

TESTS += sched_rand_age2000_s120
sched_rand_age2000_s120_FILES     := dv/unit/sched/sched.f
sched_rand_age2000_s120_TOP       := tb_sched
sched_rand_age2000_s120_C         :=
sched_rand_age2000_s120_ARGS      := +TEST=random +REFUSE=20 +AGE=2000 +COUNT=4000
sched_rand_age2000_s120_SEED      := 120
sched_rand_age2000_s120_RANDSTATE := evn_sched

TESTS += sched_two_groups
sched_two_groups_FILES            := dv/unit/sched/sched.f
sched_two_groups_TOP              := tb_sched
sched_two_groups_C                :=
sched_two_groups_ARGS             := +TEST=two_groups +REFUSE=10 +COUNT=4000
sched_two_groups_SEED             := 67
sched_two_groups_RANDSTATE        := evn_sched

TESTS += sched_ccd3
sched_ccd3_FILES                  := dv/unit/sched/sched.f
sched_ccd3_TOP                    := tb_sched
sched_ccd3_C                      :=
sched_ccd3_ARGS                   := +TEST=two_groups +TCCD_L=3 +TCCD_S=2 +REFUSE=10 +COUNT=4000
sched_ccd3_SEED                   := 71
sched_ccd3_RANDSTATE              := evn_sched

TESTS += sched_ccd3_b8_q16
sched_ccd3_b8_q16_FILES           := dv/unit/sched/sched.f
sched_ccd3_b8_q16_TOP             := tb_sched
sched_ccd3_b8_q16_C               :=
sched_ccd3_b8_q16_ARGS            := +TEST=two_groups +TCCD_L=3 +TCCD_S=2 +REFUSE=10 +COUNT=4000 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16
sched_ccd3_b8_q16_SEED            := 73
sched_ccd3_b8_q16_RANDSTATE       := evn_sched

TESTS += sched_drain_aged
sched_drain_aged_FILES            := dv/unit/sched/sched.f
sched_drain_aged_TOP              := tb_sched
sched_drain_aged_C                :=
sched_drain_aged_ARGS             := +TEST=drain_aged
sched_drain_aged_SEED             := 79
sched_drain_aged_RANDSTATE        := evn_sched

TESTS += sched_drain_aged_b8_q16
sched_drain_aged_b8_q16_FILES     := dv/unit/sched/sched.f
sched_drain_aged_b8_q16_TOP       := tb_sched
sched_drain_aged_b8_q16_C         :=
sched_drain_aged_b8_q16_ARGS      := +TEST=drain_aged -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16
sched_drain_aged_b8_q16_SEED      := 83
sched_drain_aged_b8_q16_RANDSTATE := evn_sched

TESTS += sched_drain_stream
sched_drain_stream_FILES          := dv/unit/sched/sched.f
sched_drain_stream_TOP            := tb_sched
sched_drain_stream_C              :=
sched_drain_stream_ARGS           := +TEST=drain_stream +COUNT=2000
sched_drain_stream_SEED           := 89
sched_drain_stream_RANDSTATE      := evn_sched

TESTS += sched_drain_repeat
sched_drain_repeat_FILES          := dv/unit/sched/sched.f
sched_drain_repeat_TOP            := tb_sched
sched_drain_repeat_C              :=
sched_drain_repeat_ARGS           := +TEST=drain_repeat +COUNT=40
sched_drain_repeat_SEED           := 97
sched_drain_repeat_RANDSTATE      := evn_sched

TESTS += sched_drain_repeat_ten
sched_drain_repeat_ten_FILES      := dv/unit/sched/sched.f
sched_drain_repeat_ten_TOP        := tb_sched
sched_drain_repeat_ten_C          :=
sched_drain_repeat_ten_ARGS       := +TEST=drain_repeat +COUNT=24 +STREAM_BURSTS=10
sched_drain_repeat_ten_SEED       := 109
sched_drain_repeat_ten_RANDSTATE  := evn_sched

TESTS += sched_stay
sched_stay_FILES                  := dv/unit/sched/sched.f
sched_stay_TOP                    := tb_sched
sched_stay_C                      :=
sched_stay_ARGS                   := +TEST=stay
sched_stay_SEED                   := 101
sched_stay_RANDSTATE              := evn_sched

TESTS += sched_retire_held
sched_retire_held_FILES           := dv/unit/sched/sched.f
sched_retire_held_TOP             := tb_sched
sched_retire_held_C               :=
sched_retire_held_ARGS            := +TEST=retire_held
sched_retire_held_SEED            := 113
sched_retire_held_RANDSTATE       := evn_sched

TESTS += sched_retire_long
sched_retire_long_FILES           := dv/unit/sched/sched.f
sched_retire_long_TOP             := tb_sched
sched_retire_long_C               :=
sched_retire_long_ARGS            := +TEST=retire_long +COUNT=320
sched_retire_long_SEED            := 127
sched_retire_long_RANDSTATE       := evn_sched

TESTS += sched_cause_rand
sched_cause_rand_FILES            := dv/unit/sched/cause.f
sched_cause_rand_TOP              := tb_sched_cause
sched_cause_rand_C                :=
sched_cause_rand_ARGS             := +TEST=cause_rand
sched_cause_rand_SEED             := 103
sched_cause_rand_RANDSTATE        := evn_sched

TESTS += sched_cause_hold
sched_cause_hold_FILES            := dv/unit/sched/cause.f
sched_cause_hold_TOP              := tb_sched_cause
sched_cause_hold_C                :=
sched_cause_hold_ARGS             := +TEST=cause_hold
sched_cause_hold_SEED             := 107
sched_cause_hold_RANDSTATE        := evn_sched
