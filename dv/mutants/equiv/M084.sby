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
# The FIFO stores and the data RAM are mapped to flops first, so that they
# are cut as well.
read_slang -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_fifo.sv wn_ram_1r1w.sv wn_cdc_ramfifo.sv gold/wn_reduce_out.sv --top wn_reduce_out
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

read_slang -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_fifo.sv wn_ram_1r1w.sv wn_cdc_ramfifo.sv gate/wn_reduce_out.sv --top wn_reduce_out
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
# Both copies hold the same x constants of the RAM wrapper's unused read
# bits; they are taken as zero in both
setundef -zero
opt_clean

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
fakeregfile_32x46.sv rtl/macro_models/fakeregfile_32x46.sv
fakeregfile_64x64.sv rtl/macro_models/fakeregfile_64x64.sv
fakeregfile_128x64.sv rtl/macro_models/fakeregfile_128x64.sv
wn_fifo.sv rtl/common/wn_fifo.sv
wn_ram_1r1w.sv rtl/common/wn_ram_1r1w.sv
wn_cdc_ramfifo.sv rtl/ni/wn_cdc_ramfifo.sv
gold/wn_reduce_out.sv rtl/red/wn_reduce_out.sv
gate/wn_reduce_out.sv gate/rtl/red/wn_reduce_out.sv
