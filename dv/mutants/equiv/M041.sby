# ============================================================================
# M041.sby : extra slot in wn_mc_split's reach scan
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state
read_slang -DSYNTHESIS wn_pkg.sv wn_mc_route.sv gold/wn_mc_split.sv --top wn_mc_split
hierarchy -top wn_mc_split
flatten
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff t:$dff
opt_clean
rename wn_mc_split gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_mc_route.sv gate/wn_mc_split.sv --top wn_mc_split
hierarchy -top wn_mc_split
flatten
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff t:$dff
opt_clean
rename wn_mc_split gate
design -stash gate

# Shared inputs, equal outputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
chformal -lower
opt_clean

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
wn_mc_route.sv rtl/router/wn_mc_route.sv
gold/wn_mc_split.sv rtl/ni/wn_mc_split.sv
gate/wn_mc_split.sv gate/rtl/ni/wn_mc_split.sv
