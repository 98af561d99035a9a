# ============================================================================
# tests.mk : ECC check stage unit tests
# ============================================================================

TESTS += ecc_unit
ecc_unit_FILES     := dv/unit/ecc/ecc.f
ecc_unit_TOP       := tb_ecc
ecc_unit_C         :=
ecc_unit_ARGS      :=
ecc_unit_SEED      := 13
ecc_unit_RANDSTATE := evn_ecc

TESTS += ecc_unit_seed2
ecc_unit_seed2_FILES     := dv/unit/ecc/ecc.f
ecc_unit_seed2_TOP       := tb_ecc
ecc_unit_seed2_C         :=
ecc_unit_seed2_ARGS      :=
ecc_unit_seed2_SEED      := 4099
ecc_unit_seed2_RANDSTATE := evn_ecc

TESTS += ecc_rate
ecc_rate_FILES     := dv/unit/ecc/ecc.f
ecc_rate_TOP       := tb_ecc
ecc_rate_C         :=
ecc_rate_ARGS      := +rate
ecc_rate_SEED      := 29
ecc_rate_RANDSTATE := evn_ecc
