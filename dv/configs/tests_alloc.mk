# ============================================================================
# tests_alloc.mk : allocation and switch order tests under load
# ============================================================================

ALLOC_TESTS := read_stream write_stream saturate_mixed

TOP_TESTS_2x2 += $(ALLOC_TESTS)
TOP_TESTS_1x7 += $(ALLOC_TESTS)

# read_stream takes over two minutes on these two builds and runs by hand
TOP_TESTS_3x5 += write_stream saturate_mixed
TOP_TESTS_4x4 += write_stream saturate_mixed
