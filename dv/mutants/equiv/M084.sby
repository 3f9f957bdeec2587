# ============================================================================
# M084.sby : widened header slice in wn_reduce_out
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state.
# The FIFO stores are mapped to flops first, so that they are cut as well.
read_slang -DSYNTHESIS wn_pkg.sv wn_fifo.sv gold/wn_reduce_out.sv --top wn_reduce_out
hierarchy -top wn_reduce_out
flatten
memory
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff t:$dff
opt_clean
rename wn_reduce_out gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_fifo.sv gate/wn_reduce_out.sv --top wn_reduce_out
hierarchy -top wn_reduce_out
flatten
memory
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff t:$dff
opt_clean
rename wn_reduce_out gate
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
wn_fifo.sv rtl/common/wn_fifo.sv
gold/wn_reduce_out.sv rtl/red/wn_reduce_out.sv
gate/wn_reduce_out.sv gate/rtl/red/wn_reduce_out.sv
