# ============================================================================
# M041.eqy : extra slot in wn_mc_split's reach scan
# ============================================================================

[gold]
read_slang rtl/common/wn_pkg.sv rtl/router/wn_mc_route.sv rtl/ni/wn_mc_split.sv --top wn_mc_split
prep -top wn_mc_split

[gate]
read_slang rtl/common/wn_pkg.sv rtl/router/wn_mc_route.sv gate/rtl/ni/wn_mc_split.sv --top wn_mc_split
prep -top wn_mc_split

[strategy sat]
use sat
depth 5
