# ============================================================================
# tests_ecc_policy.mk : ECC error policies, races and wait bound
# ============================================================================

# Uncorrectable rows under the abort and the skip policy with later jobs in
# flight, on D = 128 and D = 512 ECC tables and a plain table
TESTS += top_ecc_policy_inflight
top_ecc_policy_inflight_FILES := dv/tb/top.f
top_ecc_policy_inflight_TOP   := tb_top
top_ecc_policy_inflight_C     := dv/model/evn_model.c
top_ecc_policy_inflight_ARGS  := +TEST=ecc_policy_inflight
top_ecc_policy_inflight_SEED  := 171
top_ecc_policy_inflight_RANDSTATE := evn_top

# An uncorrectable row ahead of a later index out of range, read error and
# decreasing offset in one job, and behind a fetch error, both policies
TESTS += top_ecc_first_error
top_ecc_first_error_FILES := dv/tb/top.f
top_ecc_first_error_TOP   := tb_top
top_ecc_first_error_C     := dv/model/evn_model.c
top_ecc_first_error_ARGS  := +TEST=ecc_first_error
top_ecc_first_error_SEED  := 172
top_ecc_first_error_RANDSTATE := evn_top

# Whole-burst updates racing gathers on an ECC table, by acceptance order
TESTS += top_ecc_race
top_ecc_race_FILES := dv/tb/top.f
top_ecc_race_TOP   := tb_top
top_ecc_race_C     := dv/model/evn_model.c
top_ecc_race_ARGS  := +TEST=ecc_race
top_ecc_race_SEED  := 173
top_ecc_race_RANDSTATE := evn_top

# The wait bound's fallback test with ten-burst pieces of a D = 512 table
TESTS += top_ecc_wait_worst
top_ecc_wait_worst_FILES := dv/tb/top.f
top_ecc_wait_worst_TOP   := tb_top
top_ecc_wait_worst_C     := dv/model/evn_model.c
top_ecc_wait_worst_ARGS  := +TEST=ecc_wait_worst
top_ecc_wait_worst_SEED  := 174
top_ecc_wait_worst_RANDSTATE := evn_top
