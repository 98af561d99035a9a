# ============================================================================
# tests_gaps.mk : refresh, power-state, counter and quiet-reset tests
# ============================================================================

TESTS += top_round_owed_4ch
top_round_owed_4ch_FILES := dv/tb/top.f
top_round_owed_4ch_TOP   := tb_top
top_round_owed_4ch_C     := dv/model/evn_model.c
top_round_owed_4ch_ARGS  := +TEST=round_owed -G NUM_CHANNELS=4
top_round_owed_4ch_SEED  := 61
top_round_owed_4ch_RANDSTATE := evn_top

TESTS += top_sr_idle_4ch
top_sr_idle_4ch_FILES := dv/tb/top.f
top_sr_idle_4ch_TOP   := tb_top
top_sr_idle_4ch_C     := dv/model/evn_model.c
top_sr_idle_4ch_ARGS  := +TEST=sr_idle -G NUM_CHANNELS=4
top_sr_idle_4ch_SEED  := 62
top_sr_idle_4ch_RANDSTATE := evn_top

TESTS += top_pde_refpb_4ch
top_pde_refpb_4ch_FILES := dv/tb/top.f
top_pde_refpb_4ch_TOP   := tb_top
top_pde_refpb_4ch_C     := dv/model/evn_model.c
top_pde_refpb_4ch_ARGS  := +TEST=pde_refpb -G NUM_CHANNELS=4
top_pde_refpb_4ch_SEED  := 63
top_pde_refpb_4ch_RANDSTATE := evn_top

TESTS += top_owed_max_4ch
top_owed_max_4ch_FILES := dv/tb/top.f
top_owed_max_4ch_TOP   := tb_top
top_owed_max_4ch_C     := dv/model/evn_model.c
top_owed_max_4ch_ARGS  := +TEST=owed_max -G NUM_CHANNELS=4
top_owed_max_4ch_SEED  := 64
top_owed_max_4ch_RANDSTATE := evn_top

TESTS += top_reset_quiet_4ch
top_reset_quiet_4ch_FILES := dv/tb/top.f
top_reset_quiet_4ch_TOP   := tb_top
top_reset_quiet_4ch_C     := dv/model/evn_model.c
top_reset_quiet_4ch_ARGS  := +TEST=reset_quiet -G NUM_CHANNELS=4
top_reset_quiet_4ch_SEED  := 65
top_reset_quiet_4ch_RANDSTATE := evn_top
