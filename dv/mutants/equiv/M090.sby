# ============================================================================
# M090.sby : extra group in wn_csr_red's reset loop
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output, so next states and outputs must agree from any state.
# The mutated reset loop also clears a fifth base and mask register. Neither
# exists, so those writes have no effect.
read_slang -DSYNTHESIS wn_pkg.sv wn_sync.sv wn_red_role.sv gold/wn_csr_red.sv --top wn_csr_red
hierarchy -top wn_csr_red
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
rename wn_csr_red gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_sync.sv wn_red_role.sv gate/wn_csr_red.sv --top wn_csr_red
hierarchy -top wn_csr_red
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
rename wn_csr_red gate
design -stash gate

# Shared inputs, equal outputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
chformal -lower
# Both copies hold the same x constants. They are taken as zero in both,
# because left free each copy would pick its own value for one and the same x.
setundef -zero
opt_clean

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
wn_sync.sv rtl/common/wn_sync.sv
wn_red_role.sv rtl/ni/wn_red_role.sv
gold/wn_csr_red.sv rtl/ni/wn_csr_red.sv
gate/wn_csr_red.sv gate/rtl/ni/wn_csr_red.sv
