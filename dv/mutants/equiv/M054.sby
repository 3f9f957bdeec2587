# ============================================================================
# M054.sby : tail_slot_q reset value in wn_inbuf, against the original
# ============================================================================

[options]
mode prove
timeout 900

[engines]
# Logic rewriting ahead of pdr, which alone took about 60 s
abc dc2; pdr

[script]
# Original and mutated top, each with its submodules and every register but
# the list's tail slots and front valid flags cut into a shared input and a
# compared output. A tail slot is read only while its front is valid, and the
# two are kept so that the proof can find this. The registers are named from
# their outputs before the cut, because the reset muxes leave them unnamed.
read_slang --keep-hierarchy -Iinclude -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_ram_1r1w.sv gold/wn_inbuf.sv equiv_inbuf.sv --top equiv_inbuf
hierarchy -top equiv_inbuf
setattr -mod -set keep_hierarchy 1 *.u_dut.*
flatten
expose -evert equiv_inbuf/t:*.u_dut.*
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff equiv_inbuf/t:$dff c:first_* c:u_dut.tail_slot_q* c:u_dut.front_valid_q* %u %u %d
opt_clean
hierarchy -top equiv_inbuf
rename equiv_inbuf gold
design -stash gold

read_slang --keep-hierarchy -Iinclude -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_ram_1r1w.sv gate/wn_inbuf.sv equiv_inbuf.sv --top equiv_inbuf
hierarchy -top equiv_inbuf
setattr -mod -set keep_hierarchy 1 *.u_dut.*
flatten
expose -evert equiv_inbuf/t:*.u_dut.*
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff equiv_inbuf/t:$dff c:first_* c:u_dut.tail_slot_q* c:u_dut.front_valid_q* %u %u %d
opt_clean
hierarchy -top equiv_inbuf
rename equiv_inbuf gate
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
include/wn_typedef.svh rtl/include/wn_typedef.svh
fakeregfile_32x46.sv rtl/macro_models/fakeregfile_32x46.sv
fakeregfile_64x64.sv rtl/macro_models/fakeregfile_64x64.sv
fakeregfile_128x64.sv rtl/macro_models/fakeregfile_128x64.sv
wn_pkg.sv rtl/common/wn_pkg.sv
wn_ram_1r1w.sv rtl/common/wn_ram_1r1w.sv
gold/wn_inbuf.sv rtl/router/wn_inbuf.sv
gate/wn_inbuf.sv gate/rtl/router/wn_inbuf.sv
equiv_inbuf.sv equiv/equiv_inbuf.sv
