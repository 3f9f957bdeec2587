# ============================================================================
# router.sby : one router of a 2x2 torus, one VC per class
# ============================================================================

# bmc checks every property to a fixed depth. pair keeps traffic on the
# local and north inputs only, with narrow copy and time counters, and runs
# in half the time. Registers without a reset start at zero, so the tied-off
# data bits stay constant.

[tasks]
bmc
pair
cover

[options]
bmc: mode bmc
bmc: depth 6
pair: mode bmc
pair: depth 6
cover: mode cover
cover: depth 6

[engines]
bmc: abc bmc3
pair: abc bmc3
cover: smtbmc yices

[script]
~pair: read_slang -D FORMAL -I . --top fv_router fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_router.sv
pair: read_slang -D FORMAL -I . --top fv_router -G Active=9 -G CopyBits=8 -G TimeBits=4 fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_router.sv
prep -top fv_router
memory_map
setundef -init -zero
opt -full
opt_clean -purge

[files]
wn_typedef.svh ../../rtl/include/wn_typedef.svh
../../rtl/macro_models/fakeregfile_32x46.sv
../../rtl/macro_models/fakeregfile_64x64.sv
../../rtl/macro_models/fakeregfile_128x64.sv
../../rtl/common/wn_pkg.sv
../../rtl/common/wn_sync.sv
../../rtl/common/wn_fifo.sv
../../rtl/common/wn_rr_arb.sv
../../rtl/common/wn_matrix_arb.sv
../../rtl/common/wn_ram_1r1w.sv
../../rtl/router/wn_route.sv
../../rtl/router/wn_mc_route.sv
../../rtl/router/wn_mc_next.sv
../../rtl/router/wn_link.sv
../../rtl/router/wn_xbar.sv
../../rtl/router/wn_inbuf.sv
../../rtl/router/wn_outport.sv
../../rtl/router/wn_vcalloc.sv
../../rtl/router/wn_swalloc.sv
../../rtl/router/wn_router.sv
fv_router_check.sv
fv_router.sv
