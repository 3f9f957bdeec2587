# ============================================================================
# M050.sby : ones as idle retire slot in wn_rob_wr
# ============================================================================

[options]
mode prove
timeout 900

[engines]
# SAT sweeping merges the equal nodes of the two copies ahead of pdr
abc &get; &fraig -x -C 1000; &put; pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state.
# The cut registers take their names from autoname, and the miter fails on
# any port that the two copies do not share.
read_slang -Iinclude -DSYNTHESIS wn_pkg.sv wn_build_pkg.sv wn_rob_pkg.sv wn_rr_arb.sv wn_rob_list.sv gold/wn_rob_wr.sv --top wn_rob_wr
hierarchy -top wn_rob_wr
flatten
memory_map
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff t:$dff
opt_clean
rename wn_rob_wr gold
design -stash gold

read_slang -Iinclude -DSYNTHESIS wn_pkg.sv wn_build_pkg.sv wn_rob_pkg.sv wn_rr_arb.sv wn_rob_list.sv gate/wn_rob_wr.sv --top wn_rob_wr
hierarchy -top wn_rob_wr
flatten
memory_map
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff t:$dff
opt_clean
rename wn_rob_wr gate
design -stash gate

# Shared inputs, equal outputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
chformal -lower
opt_clean

[files]
include/wn_typedef.svh rtl/include/wn_typedef.svh
wn_pkg.sv rtl/common/wn_pkg.sv
wn_build_pkg.sv rtl/top/wn_build_pkg.sv
wn_rob_pkg.sv rtl/ni/wn_rob_pkg.sv
wn_rr_arb.sv rtl/common/wn_rr_arb.sv
wn_rob_list.sv rtl/ni/wn_rob_list.sv
gold/wn_rob_wr.sv rtl/ni/wn_rob_wr.sv
gate/wn_rob_wr.sv gate/rtl/ni/wn_rob_wr.sv
