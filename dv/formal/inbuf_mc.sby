# ============================================================================
# inbuf_mc.sby : input buffer with one multicast VC pair
# ============================================================================

# bmc checks every property to a fixed depth, the deepest that finishes in a
# few minutes. Each prove task keeps one property for abc pdr. The data array
# starts at zero so that its unused bits drop out of the model. bmc runs
# CaDiCaL in abc bmc3, which took under half the time of the default solver.

[tasks]
bmc
cover
prove pdr
prove_credit pdr
prove_occupancy pdr
prove_branch pdr
prove_pick pdr
prove_ready pdr
prove_flags pdr
prove_data pdr
prove_free pdr

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 7
pdr: mode prove

[engines]
bmc: abc bmc3 -c
cover: smtbmc yices
pdr: abc pdr

[script]
read_slang -D FORMAL -I . --top fv_inbuf_mc fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_ram_1r1w.sv wn_inbuf.sv fv_inbuf_mc_check.sv fv_inbuf_mc.sv
prep -top fv_inbuf_mc
prove_credit: chformal -assert -remove t:$check n:u_check.f_mc_credit %d
prove_occupancy: chformal -assert -remove t:$check n:u_check.f_mc_occupancy %d
prove_branch: chformal -assert -remove t:$check n:u_check.f_mc_branch %d
prove_pick: chformal -assert -remove t:$check n:u_check.f_mc_pick %d
prove_ready: chformal -assert -remove t:$check n:u_check.f_mc_ready %d
prove_flags: chformal -assert -remove t:$check n:u_check.f_mc_flags %d
prove_data: chformal -assert -remove t:$check n:u_check.f_mc_data %d
prove_free: chformal -assert -remove t:$check n:u_check.f_mc_free %d
memory_map
setundef -init -zero w:*mem_q*
opt -full
opt_clean -purge

[files]
wn_typedef.svh ../../rtl/include/wn_typedef.svh
../../rtl/macro_models/fakeregfile_32x46.sv
../../rtl/macro_models/fakeregfile_64x64.sv
../../rtl/macro_models/fakeregfile_128x64.sv
../../rtl/common/wn_pkg.sv
../../rtl/common/wn_ram_1r1w.sv
../../rtl/router/wn_inbuf.sv
fv_inbuf_mc_check.sv
fv_inbuf_mc.sv
