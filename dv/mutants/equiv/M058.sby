# ============================================================================
# M058.sby : speculative reads counted in wn_swalloc's VC order
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output. The arbiter's grant must be seen through, because the
# dropped term matters only where a grant without a request would.
read_slang -DSYNTHESIS wn_pkg.sv wn_matrix_arb.sv gold/wn_swalloc.sv --top wn_swalloc
hierarchy -top wn_swalloc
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
rename wn_swalloc gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_matrix_arb.sv gate/wn_swalloc.sv --top wn_swalloc
hierarchy -top wn_swalloc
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
rename wn_swalloc gate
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
wn_matrix_arb.sv rtl/common/wn_matrix_arb.sv
gold/wn_swalloc.sv rtl/router/wn_swalloc.sv
gate/wn_swalloc.sv gate/rtl/router/wn_swalloc.sv
