# ============================================================================
# router.ys : router harness model shared by the router jobs
# ============================================================================

read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I ../../rtl/include --top fv_router ../../rtl/macro_models/fakeregfile_32x46.sv ../../rtl/macro_models/fakeregfile_64x64.sv ../../rtl/macro_models/fakeregfile_128x64.sv ../../rtl/common/wn_pkg.sv ../../rtl/common/wn_sync.sv ../../rtl/common/wn_fifo.sv ../../rtl/common/wn_rr_arb.sv ../../rtl/common/wn_matrix_arb.sv ../../rtl/common/wn_ram_1r1w.sv ../../rtl/router/wn_route.sv ../../rtl/router/wn_mc_route.sv ../../rtl/router/wn_mc_next.sv ../../rtl/router/wn_link.sv ../../rtl/router/wn_xbar.sv ../../rtl/router/wn_inbuf.sv ../../rtl/router/wn_outport.sv ../../rtl/router/wn_vcalloc.sv ../../rtl/router/wn_swalloc.sv ../../rtl/router/wn_router.sv fv_router_check.sv fv_router.sv
prep -top fv_router
memory_map
setundef -init -zero
opt -full
opt_clean -purge
