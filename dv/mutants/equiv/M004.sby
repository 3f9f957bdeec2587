# ============================================================================
# M004.sby : in_tail_q reset value in wn_inbuf, against the original
# ============================================================================

[options]
mode prove
timeout 900

[engines]
# Register correspondence ahead of pdr, which alone took about 90 s
abc &get; &scorr; &put; pdr

[script]
# Original and mutated top, each with its submodules. The input register's
# valid and tail flags are kept as registers from reset, and so is every
# register that holds a copy of the tail flag or decides whether that copy is
# read: the pending reads, the stage-1 view valid flags (named read_safe after
# the cut), the front and second valid flags, and the tail bits of the front
# and second elements. Bits 21, 51, 81 and 111 are those tail bits for the
# four unicast VCs of the default configuration. Every other register is cut
# into a shared input and a compared output.
#
# An empty VC loads the arriving element into its front every cycle, and the
# mutated tail flag goes with it. With the front and second elements cut,
# their next state is compared and differs at the first step after reset.
# Keeping the tail bits with their valid flags lets the proof find that a
# tail is read only while its element is valid.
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
expose -evert-dff equiv_inbuf/t:$dff c:first_* c:u_dut.in_valid_q* c:u_dut.in_tail_q* c:u_dut.pend_q* c:u_dut.read_safe* c:u_dut.front_valid_q* c:u_dut.second_valid_q* c:u_dut.front_q?21?_* c:u_dut.front_q?51?_* c:u_dut.front_q?81?_* c:u_dut.front_q?111?_* c:u_dut.second_q?21?_* c:u_dut.second_q?51?_* c:u_dut.second_q?81?_* c:u_dut.second_q?111?_* %u %u %u %u %u %u %u %u %u %u %u %u %u %u %d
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
expose -evert-dff equiv_inbuf/t:$dff c:first_* c:u_dut.in_valid_q* c:u_dut.in_tail_q* c:u_dut.pend_q* c:u_dut.read_safe* c:u_dut.front_valid_q* c:u_dut.second_valid_q* c:u_dut.front_q?21?_* c:u_dut.front_q?51?_* c:u_dut.front_q?81?_* c:u_dut.front_q?111?_* c:u_dut.second_q?21?_* c:u_dut.second_q?51?_* c:u_dut.second_q?81?_* c:u_dut.second_q?111?_* %u %u %u %u %u %u %u %u %u %u %u %u %u %u %d
opt_clean
hierarchy -top equiv_inbuf
rename equiv_inbuf gate
design -stash gate

# Shared inputs, equal outputs. The registers kept start at zero, which is
# never seen, because the first step is in reset and every register then
# shows its reset value. With free start values the proof had not finished
# after 15 minutes.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
setundef -init -zero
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
