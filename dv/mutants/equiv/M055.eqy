# ============================================================================
# M055.eqy : extra output in wn_vcalloc's claim release scan
# ============================================================================

[gold]
read_slang rtl/common/wn_pkg.sv rtl/common/wn_matrix_arb.sv rtl/common/wn_rr_arb.sv rtl/router/wn_vcalloc.sv --top wn_vcalloc --unroll-limit=100000
prep -top wn_vcalloc

[gate]
read_slang rtl/common/wn_pkg.sv rtl/common/wn_matrix_arb.sv rtl/common/wn_rr_arb.sv gate/rtl/router/wn_vcalloc.sv --top wn_vcalloc --unroll-limit=100000
prep -top wn_vcalloc

[strategy sat]
use sat
depth 5
