# ============================================================================
# tests.mk : reference model checks
# ============================================================================

TESTS += numpy_check
numpy_check_CMD := python3 dv/model/numpy_check.py && echo 'TEST PASSED'
