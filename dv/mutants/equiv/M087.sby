# ============================================================================
# M087.sby : widened index in wn_red_fadd's lint sink
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state.
# The mutant reads norm1 past its top bit. The frontend rejects that read
# unless its index warning is turned off, and the read then gives x.
read_slang -DSYNTHESIS -Wno-index-oob wn_pkg.sv gold/wn_red_fadd.sv --top wn_red_fadd
hierarchy -top wn_red_fadd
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
rename wn_red_fadd gold
design -stash gold

read_slang -DSYNTHESIS -Wno-index-oob wn_pkg.sv gate/wn_red_fadd.sv --top wn_red_fadd
hierarchy -top wn_red_fadd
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
rename wn_red_fadd gate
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
gold/wn_red_fadd.sv rtl/red/wn_red_fadd.sv
gate/wn_red_fadd.sv gate/rtl/red/wn_red_fadd.sv
