# ============================================================================
# M050.eqy : ones as the idle retire slot in wn_rob_wr
# ============================================================================

[gold]
read_slang -Irtl/include rtl/common/wn_pkg.sv rtl/top/wn_build_pkg.sv rtl/ni/wn_rob_pkg.sv rtl/common/wn_rr_arb.sv rtl/ni/wn_rob_list.sv rtl/ni/wn_rob_wr.sv --top wn_rob_wr
prep -top wn_rob_wr

[gate]
read_slang -Irtl/include rtl/common/wn_pkg.sv rtl/top/wn_build_pkg.sv rtl/ni/wn_rob_pkg.sv rtl/common/wn_rr_arb.sv rtl/ni/wn_rob_list.sv gate/rtl/ni/wn_rob_wr.sv --top wn_rob_wr
prep -top wn_rob_wr

# One partition per module: the per-bit partitions of the slot arrays took
# more than twenty minutes
[partition *]
merge *

[strategy sat]
use sat
depth 5
