# ============================================================================
# router.sby : one router, 2x2 torus, one VC per class
# ============================================================================

# Both tasks are bounded because the unrolled router is large. safety lets
# the downstream hold credits freely, drain returns every credit at once and
# checks the zero-load delivery bound.

[tasks]
safety
drain

[options]
mode bmc
safety: depth 8
drain: depth 7

[engines]
abc bmc3

[script]
safety: read_slang -D FORMAL -I . --top fv_router -G Drain=0 fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_router.sv
drain: read_slang -D FORMAL -I . --top fv_router -G Drain=1 fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_router.sv
prep -top fv_router
memory_map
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
