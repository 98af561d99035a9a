# ============================================================================
# tests.mk : reorder-buffer unit tests
# ============================================================================

TESTS += rob_4ch_32k
rob_4ch_32k_FILES     := dv/unit/rob/rob.f
rob_4ch_32k_TOP       := tb_rob
rob_4ch_32k_C         :=
rob_4ch_32k_ARGS      := -G NUM_CHANNELS=4 -G ROB_LINES=1024
rob_4ch_32k_SEED      := 3
rob_4ch_32k_RANDSTATE := evn_rob

TESTS += rob_4ch_8k
rob_4ch_8k_FILES      := dv/unit/rob/rob.f
rob_4ch_8k_TOP        := tb_rob
rob_4ch_8k_C          :=
rob_4ch_8k_ARGS       := -G NUM_CHANNELS=4 -G ROB_LINES=256
rob_4ch_8k_SEED       := 17
rob_4ch_8k_RANDSTATE  := evn_rob

TESTS += rob_1ch_32k
rob_1ch_32k_FILES     := dv/unit/rob/rob.f
rob_1ch_32k_TOP       := tb_rob
rob_1ch_32k_C         :=
rob_1ch_32k_ARGS      := -G NUM_CHANNELS=1 -G ROB_LINES=1024
rob_1ch_32k_SEED      := 29
rob_1ch_32k_RANDSTATE := evn_rob

TESTS += rob_1ch_8k
rob_1ch_8k_FILES      := dv/unit/rob/rob.f
rob_1ch_8k_TOP        := tb_rob
rob_1ch_8k_C          :=
rob_1ch_8k_ARGS       := -G NUM_CHANNELS=1 -G ROB_LINES=256
rob_1ch_8k_SEED       := 41
rob_1ch_8k_RANDSTATE  := evn_rob
