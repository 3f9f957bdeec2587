# ============================================================================
# M030.sby : extra VC index in wn_vcalloc's flag pick
# ============================================================================

[options]
mode prove
timeout 900

[engines]
# SAT sweeping merges the equal nodes of the two copies ahead of pdr
abc &get; &fraig -x -C 1000; &put; pdr

[script]
# Original and mutated unit with every register cut into a shared input and
# a compared output. The mutated loop is purely combinational, so equal
# inputs and equal state give equal outputs and next state, and with equal
# reset values the two copies stay equal on every step by induction. The
# extra step reads the flag past NumVcs only for a VC number that no call
# can form in the default configuration.
read_slang -DSYNTHESIS wn_pkg.sv wn_matrix_arb.sv wn_rr_arb.sv gold/wn_vcalloc.sv --top wn_vcalloc --unroll-limit=100000
hierarchy -top wn_vcalloc
flatten
opt_clean
async2sync
dffunmap
splitcells t:$dff
splitnets -driver t:$dff %co:+[Q] w:* %i
autoname t:$dff %co:+[Q] w:* %i t:$dff %u
expose -evert-dff t:$dff
opt_clean
rename wn_vcalloc gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_matrix_arb.sv wn_rr_arb.sv gate/wn_vcalloc.sv --top wn_vcalloc --unroll-limit=100000
hierarchy -top wn_vcalloc
flatten
opt_clean
async2sync
dffunmap
splitcells t:$dff
splitnets -driver t:$dff %co:+[Q] w:* %i
autoname t:$dff %co:+[Q] w:* %i t:$dff %u
expose -evert-dff t:$dff
opt_clean
rename wn_vcalloc gate
design -stash gate

# Shared inputs, equal outputs. The allocator's own combinational blocks
# leave X on branches that no output reads. Those cells are merged between
# the copies before every X becomes a free input, so that the copies keep
# their shared structure. Unmerged, pdr had not decided the miter after
# three minutes. An X that only the mutant reads stays a free input of its
# own.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
chformal -lower
opt_merge
opt_clean

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
wn_matrix_arb.sv rtl/common/wn_matrix_arb.sv
wn_rr_arb.sv rtl/common/wn_rr_arb.sv
gold/wn_vcalloc.sv rtl/router/wn_vcalloc.sv
gate/wn_vcalloc.sv gate/rtl/router/wn_vcalloc.sv
