# ============================================================================
# tests_random.mk : reset under traffic and random tests, four channels
# ============================================================================

TESTS += top_reset_all_4ch
top_reset_all_4ch_FILES := dv/tb/top.f
top_reset_all_4ch_TOP   := tb_top
top_reset_all_4ch_C     := dv/model/evn_model.c
top_reset_all_4ch_ARGS  := +TEST=reset_all -G NUM_CHANNELS=4
top_reset_all_4ch_SEED  := 41
top_reset_all_4ch_RANDSTATE := evn_top

TESTS += top_random_4ch_a
top_random_4ch_a_FILES := dv/tb/top.f
top_random_4ch_a_TOP   := tb_top
top_random_4ch_a_C     := dv/model/evn_model.c
top_random_4ch_a_ARGS  := +TEST=random -G NUM_CHANNELS=4
top_random_4ch_a_SEED  := 42
top_random_4ch_a_RANDSTATE := evn_top

TESTS += top_random_4ch_b
top_random_4ch_b_FILES := dv/tb/top.f
top_random_4ch_b_TOP   := tb_top
top_random_4ch_b_C     := dv/model/evn_model.c
top_random_4ch_b_ARGS  := +TEST=random -G NUM_CHANNELS=4
top_random_4ch_b_SEED  := 43
top_random_4ch_b_RANDSTATE := evn_top

TESTS += top_random_4ch_b8
top_random_4ch_b8_FILES := dv/tb/top.f
top_random_4ch_b8_TOP   := tb_top
top_random_4ch_b8_C     := dv/model/evn_model.c
top_random_4ch_b8_ARGS  := +TEST=random -G NUM_CHANNELS=4 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16 -G ROB_KBYTES=8
top_random_4ch_b8_SEED  := 44
top_random_4ch_b8_RANDSTATE := evn_top

TESTS += top_random_4ch_q32
top_random_4ch_q32_FILES := dv/tb/top.f
top_random_4ch_q32_TOP   := tb_top
top_random_4ch_q32_C     := dv/model/evn_model.c
top_random_4ch_q32_ARGS  := +TEST=random -G NUM_CHANNELS=4 -G RQ_DEPTH=32 -G WQ_DEPTH=32
top_random_4ch_q32_SEED  := 45
top_random_4ch_q32_RANDSTATE := evn_top

TESTS += top_reset_all_4ch_b8
top_reset_all_4ch_b8_FILES := dv/tb/top.f
top_reset_all_4ch_b8_TOP   := tb_top
top_reset_all_4ch_b8_C     := dv/model/evn_model.c
top_reset_all_4ch_b8_ARGS  := +TEST=reset_all -G NUM_CHANNELS=4 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16 -G ROB_KBYTES=8
top_reset_all_4ch_b8_SEED  := 46
top_reset_all_4ch_b8_RANDSTATE := evn_top
