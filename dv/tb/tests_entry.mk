# ============================================================================
# tests_entry.mk : idle-entry window and low refresh-limit tests
# ============================================================================

TESTS += top_entry_window_pde_all_bank
top_entry_window_pde_all_bank_FILES := dv/tb/top.f
top_entry_window_pde_all_bank_TOP   := tb_top
top_entry_window_pde_all_bank_C     := dv/model/evn_model.c
top_entry_window_pde_all_bank_ARGS  := +TEST=entry_window +ENTRY=pde +MODE=all_bank
top_entry_window_pde_all_bank_SEED  := 131
top_entry_window_pde_all_bank_RANDSTATE := evn_top

TESTS += top_entry_window_pde_per_bank
top_entry_window_pde_per_bank_FILES := dv/tb/top.f
top_entry_window_pde_per_bank_TOP   := tb_top
top_entry_window_pde_per_bank_C     := dv/model/evn_model.c
top_entry_window_pde_per_bank_ARGS  := +TEST=entry_window +ENTRY=pde +MODE=per_bank
top_entry_window_pde_per_bank_SEED  := 132
top_entry_window_pde_per_bank_RANDSTATE := evn_top

TESTS += top_entry_window_sre_all_bank
top_entry_window_sre_all_bank_FILES := dv/tb/top.f
top_entry_window_sre_all_bank_TOP   := tb_top
top_entry_window_sre_all_bank_C     := dv/model/evn_model.c
top_entry_window_sre_all_bank_ARGS  := +TEST=entry_window +ENTRY=sre +MODE=all_bank
top_entry_window_sre_all_bank_SEED  := 133
top_entry_window_sre_all_bank_RANDSTATE := evn_top

TESTS += top_entry_window_sre_per_bank
top_entry_window_sre_per_bank_FILES := dv/tb/top.f
top_entry_window_sre_per_bank_TOP   := tb_top
top_entry_window_sre_per_bank_C     := dv/model/evn_model.c
top_entry_window_sre_per_bank_ARGS  := +TEST=entry_window +ENTRY=sre +MODE=per_bank
top_entry_window_sre_per_bank_SEED  := 134
top_entry_window_sre_per_bank_RANDSTATE := evn_top

TESTS += top_low_limits_per_bank
top_low_limits_per_bank_FILES := dv/tb/top.f
top_low_limits_per_bank_TOP   := tb_top
top_low_limits_per_bank_C     := dv/model/evn_model.c
top_low_limits_per_bank_ARGS  := +TEST=low_limits +MODE=per_bank
top_low_limits_per_bank_SEED  := 135
top_low_limits_per_bank_RANDSTATE := evn_top

TESTS += top_low_limits_round_robin
top_low_limits_round_robin_FILES := dv/tb/top.f
top_low_limits_round_robin_TOP   := tb_top
top_low_limits_round_robin_C     := dv/model/evn_model.c
top_low_limits_round_robin_ARGS  := +TEST=low_limits +MODE=round_robin
top_low_limits_round_robin_SEED  := 136
top_low_limits_round_robin_RANDSTATE := evn_top
