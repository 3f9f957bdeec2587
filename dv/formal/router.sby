# ============================================================================
# router.sby : one router of a 2x2 torus, one VC per class
# ============================================================================

# bmc checks every property to a fixed depth. prove_credits keeps the credit
# rules of every port and the upstream count rule that makes them inductive,
# and proves them by k-induction. Registers without a reset start at zero, so
# the tied-off data bits stay constant. The lone tasks keep the lone-packet
# rules under traffic of lone packets only, for abc pdr and for k-induction.
# Neither was decided, so they are in neither make target.

# The bmc, cover and prove_credits tasks read the model that make builds once
# from router.ys and passes in WN_FORMAL_MODELS, because reading and
# optimizing the router took most of their processor time. Run them through
# make. bmc runs CaDiCaL in abc bmc3, which took half the time of the default
# solver.

[tasks]
bmc
cover
prove_credits
prove_lone lone
kind_lone lone

[options]
bmc: mode bmc
bmc: depth 6
cover: mode cover
cover: depth 6
prove_credits: mode prove
prove_credits: depth 4
prove_lone: mode prove
kind_lone: mode prove
kind_lone: depth 8

[engines]
bmc: abc bmc3 -c
cover: smtbmc yices
prove_credits: smtbmc yices
prove_lone: abc pdr
kind_lone: smtbmc yices

[script]
~lone: read_rtlil router.il
lone: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . -G LoneOnly=1 --top fv_router fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_router.sv
lone: prep -top fv_router
lone: chformal -assert -remove t:$check n:u_check.f_lone_order n:u_check.f_lone_release n:u_check.f_lone_bound %u %u %d
prove_credits: chformal -assert -remove t:$check n:u_check.f_out_credits n:u_check.f_in_credits n:u_check.f_up_left %u %u %d
lone: memory_map
lone: setundef -init -zero
lone: opt -full
opt_clean -purge

[files]
~lone: router.il ${WN_FORMAL_MODELS}/router.il
lone: wn_typedef.svh ../../rtl/include/wn_typedef.svh
lone: ../../rtl/macro_models/fakeregfile_32x46.sv
lone: ../../rtl/macro_models/fakeregfile_64x64.sv
lone: ../../rtl/macro_models/fakeregfile_128x64.sv
lone: ../../rtl/common/wn_pkg.sv
lone: ../../rtl/common/wn_sync.sv
lone: ../../rtl/common/wn_fifo.sv
lone: ../../rtl/common/wn_rr_arb.sv
lone: ../../rtl/common/wn_matrix_arb.sv
lone: ../../rtl/common/wn_ram_1r1w.sv
lone: ../../rtl/router/wn_route.sv
lone: ../../rtl/router/wn_mc_route.sv
lone: ../../rtl/router/wn_mc_next.sv
lone: ../../rtl/router/wn_link.sv
lone: ../../rtl/router/wn_xbar.sv
lone: ../../rtl/router/wn_inbuf.sv
lone: ../../rtl/router/wn_outport.sv
lone: ../../rtl/router/wn_vcalloc.sv
lone: ../../rtl/router/wn_swalloc.sv
lone: ../../rtl/router/wn_router.sv
lone: fv_router_check.sv
lone: fv_router.sv
