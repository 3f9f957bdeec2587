# ============================================================================
# M009.sby : widened header slice in wn_xbar, against the original
# ============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
# The crossbar holds no registers, so the miter of the two flattened copies
# is a single combinational check
read_slang -DSYNTHESIS wn_pkg.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv gold/wn_xbar.sv --top wn_xbar
hierarchy -top wn_xbar
flatten
rename wn_xbar gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv gate/wn_xbar.sv --top wn_xbar
hierarchy -top wn_xbar
flatten
rename wn_xbar gate
design -stash gate

# Shared inputs, equal outputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt_clean

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
wn_route.sv rtl/router/wn_route.sv
wn_mc_route.sv rtl/router/wn_mc_route.sv
wn_mc_next.sv rtl/router/wn_mc_next.sv
gold/wn_xbar.sv rtl/router/wn_xbar.sv
gate/wn_xbar.sv gate/rtl/router/wn_xbar.sv
