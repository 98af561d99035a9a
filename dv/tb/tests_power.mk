# ============================================================================
# tests_power.mk : latency histogram and power-state tests
# ============================================================================

TESTS += top_hist_4ch
top_hist_4ch_FILES := dv/tb/top.f
top_hist_4ch_TOP   := tb_top
top_hist_4ch_C     := dv/model/evn_model.c
top_hist_4ch_ARGS  := +TEST=hist -G NUM_CHANNELS=4
top_hist_4ch_SEED  := 41
top_hist_4ch_RANDSTATE := evn_top

TESTS += top_hist_wrap_4ch
top_hist_wrap_4ch_FILES := dv/tb/top.f
top_hist_wrap_4ch_TOP   := tb_top
top_hist_wrap_4ch_C     := dv/model/evn_model.c
top_hist_wrap_4ch_ARGS  := +TEST=hist_wrap -G NUM_CHANNELS=4
top_hist_wrap_4ch_SEED  := 45
top_hist_wrap_4ch_RANDSTATE := evn_top

TESTS += top_power_down_4ch
top_power_down_4ch_FILES := dv/tb/top.f
top_power_down_4ch_TOP   := tb_top
top_power_down_4ch_C     := dv/model/evn_model.c
top_power_down_4ch_ARGS  := +TEST=power_down -G NUM_CHANNELS=4
top_power_down_4ch_SEED  := 42
top_power_down_4ch_RANDSTATE := evn_top

TESTS += top_sr_owed_4ch
top_sr_owed_4ch_FILES := dv/tb/top.f
top_sr_owed_4ch_TOP   := tb_top
top_sr_owed_4ch_C     := dv/model/evn_model.c
top_sr_owed_4ch_ARGS  := +TEST=sr_owed -G NUM_CHANNELS=4
top_sr_owed_4ch_SEED  := 43
top_sr_owed_4ch_RANDSTATE := evn_top

TESTS += top_sr_short_4ch
top_sr_short_4ch_FILES := dv/tb/top.f
top_sr_short_4ch_TOP   := tb_top
top_sr_short_4ch_C     := dv/model/evn_model.c
top_sr_short_4ch_ARGS  := +TEST=sr_short -G NUM_CHANNELS=4
top_sr_short_4ch_SEED  := 44
top_sr_short_4ch_RANDSTATE := evn_top
