# ============================================================================
# M081.sby : extra lane in wn_red_alu's stage-1 loop
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state
read_slang -DSYNTHESIS wn_pkg.sv wn_red_fadd.sv gold/wn_red_alu.sv --top wn_red_alu
hierarchy -top wn_red_alu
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
rename wn_red_alu gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_red_fadd.sv gate/wn_red_alu.sv --top wn_red_alu
hierarchy -top wn_red_alu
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
rename wn_red_alu gate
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
wn_red_fadd.sv rtl/red/wn_red_fadd.sv
gold/wn_red_alu.sv rtl/red/wn_red_alu.sv
gate/wn_red_alu.sv gate/rtl/red/wn_red_alu.sv
