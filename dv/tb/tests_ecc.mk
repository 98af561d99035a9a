# ============================================================================
# tests_ecc.mk : inline ECC record tests
# ============================================================================

# Single-bit errors at every bit of the header word, of a nibble word and of
# the check byte, and several corrected words in one row
TESTS += top_ecc_single_bit
top_ecc_single_bit_FILES := dv/tb/top.f
top_ecc_single_bit_TOP   := tb_top
top_ecc_single_bit_C     := dv/model/evn_model.c
top_ecc_single_bit_ARGS  := +TEST=ecc_single_bit
top_ecc_single_bit_SEED  := 151
top_ecc_single_bit_RANDSTATE := evn_top

# Double-bit and odd-weight errors under the skip and the abort policy
TESTS += top_ecc_double_bit
top_ecc_double_bit_FILES := dv/tb/top.f
top_ecc_double_bit_TOP   := tb_top
top_ecc_double_bit_C     := dv/model/evn_model.c
top_ecc_double_bit_ARGS  := +TEST=ecc_double_bit
top_ecc_double_bit_SEED  := 152
top_ecc_double_bit_RANDSTATE := evn_top

# Flips in the unused bytes of the last word and in padding words
TESTS += top_ecc_unused_bytes
top_ecc_unused_bytes_FILES := dv/tb/top.f
top_ecc_unused_bytes_TOP   := tb_top
top_ecc_unused_bytes_C     := dv/model/evn_model.c
top_ecc_unused_bytes_ARGS  := +TEST=ecc_unused_bytes
top_ecc_unused_bytes_SEED  := 153
top_ecc_unused_bytes_RANDSTATE := evn_top

# ECC and plain tables of several D in back-to-back jobs
TESTS += top_ecc_mixed_tables
top_ecc_mixed_tables_FILES := dv/tb/top.f
top_ecc_mixed_tables_TOP   := tb_top
top_ecc_mixed_tables_C     := dv/model/evn_model.c
top_ecc_mixed_tables_ARGS  := +TEST=ecc_mixed_tables
top_ecc_mixed_tables_SEED  := 154
top_ecc_mixed_tables_RANDSTATE := evn_top

# D = 32, 128, 224 and 512 with single errors
TESTS += top_ecc_dims
top_ecc_dims_FILES := dv/tb/top.f
top_ecc_dims_TOP   := tb_top
top_ecc_dims_C     := dv/model/evn_model.c
top_ecc_dims_ARGS  := +TEST=ecc_dims
top_ecc_dims_SEED  := 155
top_ecc_dims_RANDSTATE := evn_top

# Bags longer than the 8 KB reorder buffer on ECC tables
TESTS += top_ecc_long_bag
top_ecc_long_bag_FILES := dv/tb/top.f
top_ecc_long_bag_TOP   := tb_top
top_ecc_long_bag_C     := dv/model/evn_model.c
top_ecc_long_bag_ARGS  := +TEST=ecc_long_bag -G ROB_KBYTES=8
top_ecc_long_bag_SEED  := 156
top_ecc_long_bag_RANDSTATE := evn_top

# Reset with rows in the check stage, then a clean bring-up and job
TESTS += top_ecc_reset
top_ecc_reset_FILES := dv/tb/top.f
top_ecc_reset_TOP   := tb_top
top_ecc_reset_C     := dv/model/evn_model.c
top_ecc_reset_ARGS  := +TEST=ecc_reset
top_ecc_reset_SEED  := 157
top_ecc_reset_RANDSTATE := evn_top
