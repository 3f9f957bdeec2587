# ============================================================================
# M009.eqy : widened header slice in wn_xbar, against the original
# ============================================================================

[gold]
read_slang rtl/common/wn_pkg.sv rtl/router/wn_route.sv rtl/router/wn_mc_route.sv rtl/router/wn_mc_next.sv rtl/router/wn_xbar.sv --top wn_xbar
prep -top wn_xbar

[gate]
read_slang rtl/common/wn_pkg.sv rtl/router/wn_route.sv rtl/router/wn_mc_route.sv rtl/router/wn_mc_next.sv gate/rtl/router/wn_xbar.sv --top wn_xbar
prep -top wn_xbar

[strategy sat]
use sat
depth 5
