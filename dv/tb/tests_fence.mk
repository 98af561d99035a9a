# ============================================================================
# tests_fence.mk : fence order tests
# ============================================================================

TESTS += top_fence_order_2ch_b8
top_fence_order_2ch_b8_FILES := dv/tb/top.f
top_fence_order_2ch_b8_TOP   := tb_top
top_fence_order_2ch_b8_C     := dv/model/evn_model.c
top_fence_order_2ch_b8_ARGS  := +TEST=fence_order -G NUM_CHANNELS=2 -G NUM_BANKS=8 -G RQ_DEPTH=16 -G WQ_DEPTH=16 -G ROB_KBYTES=8
top_fence_order_2ch_b8_SEED  := 175
top_fence_order_2ch_b8_RANDSTATE := evn_top
