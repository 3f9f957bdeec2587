# ============================================================================
# M022.sby : stage_mc_q reset value in wn_cdc_inj, against the original
# ============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
# Original and mutated top, each with its submodules and its registers
# without reset cut out
read_slang --keep-hierarchy -Iinclude -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_ram_1r1w.sv wn_cdc_ramfifo.sv wn_cdc_inj_queue.sv wn_outport.sv wn_qos.sv gold/wn_cdc_inj.sv equiv_cdc_inj.sv --top equiv_cdc_inj
hierarchy -top equiv_cdc_inj
setattr -mod -set keep_hierarchy 1 *.u_dut.*
flatten
expose -evert equiv_cdc_inj/t:*.u_dut.*
expose -evert-dff equiv_cdc_inj/t:$dff w:first %ci1 %d
hierarchy -top equiv_cdc_inj
rename equiv_cdc_inj gold
design -stash gold

read_slang --keep-hierarchy -Iinclude -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_ram_1r1w.sv wn_cdc_ramfifo.sv wn_cdc_inj_queue.sv wn_outport.sv wn_qos.sv gate/wn_cdc_inj.sv equiv_cdc_inj.sv --top equiv_cdc_inj
hierarchy -top equiv_cdc_inj
setattr -mod -set keep_hierarchy 1 *.u_dut.*
flatten
expose -evert equiv_cdc_inj/t:*.u_dut.*
expose -evert-dff equiv_cdc_inj/t:$dff w:first %ci1 %d
hierarchy -top equiv_cdc_inj
rename equiv_cdc_inj gate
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
wn_cdc_ramfifo.sv rtl/ni/wn_cdc_ramfifo.sv
wn_cdc_inj_queue.sv rtl/ni/wn_cdc_inj_queue.sv
wn_outport.sv rtl/router/wn_outport.sv
wn_qos.sv rtl/ni/wn_qos.sv
gold/wn_cdc_inj.sv rtl/ni/wn_cdc_inj.sv
gate/wn_cdc_inj.sv gate/rtl/ni/wn_cdc_inj.sv
equiv_cdc_inj.sv equiv/equiv_cdc_inj.sv
