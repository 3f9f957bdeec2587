# ============================================================================
# M059.sby : extra VC in wn_outport's next-state loop
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state
read_slang -DSYNTHESIS wn_pkg.sv gold/wn_outport.sv --top wn_outport
hierarchy -top wn_outport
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
rename wn_outport gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv gate/wn_outport.sv --top wn_outport
hierarchy -top wn_outport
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
rename wn_outport gate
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
gold/wn_outport.sv rtl/router/wn_outport.sv
gate/wn_outport.sv gate/rtl/router/wn_outport.sv
