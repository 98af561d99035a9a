# ============================================================================
# tests.mk : device model self-tests
# ============================================================================

TESTS += ddr_model
ddr_model_FILES     := dv/ddr/ddr_tb.f
ddr_model_TOP       := tb_ddr
ddr_model_C         :=
ddr_model_ARGS      :=
ddr_model_SEED      := 1
ddr_model_RANDSTATE :=

TESTS += ddr_model_banks8
ddr_model_banks8_FILES     := dv/ddr/ddr_tb.f
ddr_model_banks8_TOP       := tb_ddr
ddr_model_banks8_C         :=
ddr_model_banks8_ARGS      := -G NUM_BANKS=8 -G READ_LATENCY=1
ddr_model_banks8_SEED      := 2
ddr_model_banks8_RANDSTATE :=
