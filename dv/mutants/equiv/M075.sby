# ============================================================================
# M075.sby : ones as the first multicast grid mask in wn_csr
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state
read_slang -DSYNTHESIS wn_pkg.sv wn_sync.sv wn_red_role.sv wn_csr_red.sv gold/wn_csr.sv --top wn_csr
hierarchy -top wn_csr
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
rename wn_csr gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_sync.sv wn_red_role.sv wn_csr_red.sv gate/wn_csr.sv --top wn_csr
hierarchy -top wn_csr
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
rename wn_csr gate
design -stash gate

# Shared inputs, equal outputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
chformal -lower
# Both copies hold the same x constants of the register block; they are
# taken as zero in both
setundef -zero
opt_clean

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
wn_sync.sv rtl/common/wn_sync.sv
wn_red_role.sv rtl/ni/wn_red_role.sv
wn_csr_red.sv rtl/ni/wn_csr_red.sv
gold/wn_csr.sv rtl/ni/wn_csr.sv
gate/wn_csr.sv gate/rtl/ni/wn_csr.sv
