# ============================================================================
# M036.sby : ones as the default north row in wn_mc_split, against the original
# ============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
# Original and mutated top, each with its submodules and its registers
# without reset cut out
read_slang --keep-hierarchy -DSYNTHESIS wn_pkg.sv wn_mc_route.sv gold/wn_mc_split.sv equiv_mc_split.sv --top equiv_mc_split
hierarchy -top equiv_mc_split
setattr -mod -set keep_hierarchy 1 *.u_dut.*
flatten
expose -evert equiv_mc_split/t:*.u_dut.*
expose -evert-dff equiv_mc_split/t:$dff w:first %ci1 %d
hierarchy -top equiv_mc_split
rename equiv_mc_split gold
design -stash gold

read_slang --keep-hierarchy -DSYNTHESIS wn_pkg.sv wn_mc_route.sv gate/wn_mc_split.sv equiv_mc_split.sv --top equiv_mc_split
hierarchy -top equiv_mc_split
setattr -mod -set keep_hierarchy 1 *.u_dut.*
flatten
expose -evert equiv_mc_split/t:*.u_dut.*
expose -evert-dff equiv_mc_split/t:$dff w:first %ci1 %d
hierarchy -top equiv_mc_split
rename equiv_mc_split gate
design -stash gate

# Shared inputs, equal outputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
chformal -lower
opt_clean

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
wn_mc_route.sv rtl/router/wn_mc_route.sv
gold/wn_mc_split.sv rtl/ni/wn_mc_split.sv
gate/wn_mc_split.sv gate/rtl/ni/wn_mc_split.sv
equiv_mc_split.sv equiv/equiv_mc_split.sv
