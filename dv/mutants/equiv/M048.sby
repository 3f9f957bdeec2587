# ============================================================================
# M048.sby : widened response header slice in wn_cdc_ini_guard
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state
read_slang -DSYNTHESIS wn_pkg.sv gold/wn_cdc_ini_guard.sv --top wn_cdc_ini_guard
hierarchy -top wn_cdc_ini_guard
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
rename wn_cdc_ini_guard gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv gate/wn_cdc_ini_guard.sv --top wn_cdc_ini_guard
hierarchy -top wn_cdc_ini_guard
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
rename wn_cdc_ini_guard gate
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
gold/wn_cdc_ini_guard.sv rtl/ni/wn_cdc_ini_guard.sv
gate/wn_cdc_ini_guard.sv gate/rtl/ni/wn_cdc_ini_guard.sv
