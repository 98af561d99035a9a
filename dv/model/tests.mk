# ============================================================================
# tests.mk : reference model checks
# ============================================================================

TESTS += numpy_check
numpy_check_CMD := python3 dv/model/numpy_check.py && echo 'TEST PASSED'

TESTS += model_ecc_check
model_ecc_check_CMD := mkdir -p $(BUILD)/model && \
  gcc -std=gnu11 -O2 -Wall -Idv/model -o $(BUILD)/model/ecc_check dv/model/ecc_check.c -lm && \
  $(BUILD)/model/ecc_check
