# ============================================================================
# tests_reset.mk : reset under traffic on the shipped four-channel build
# ============================================================================

TESTS += top_reset_4ch
top_reset_4ch_FILES := dv/tb/top.f
top_reset_4ch_TOP   := tb_top
top_reset_4ch_C     := dv/model/evn_model.c
top_reset_4ch_ARGS  := +TEST=reset -G NUM_CHANNELS=4
top_reset_4ch_SEED  := 34
top_reset_4ch_RANDSTATE := evn_top
