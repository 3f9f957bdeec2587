# ============================================================================
# net.sby : 2x2 torus of routers, one VC per class
# ============================================================================

# bmc checks every property of the network and of its four routers to a
# fixed depth. prove_links keeps the credit rule of the 16 links and proves
# it by k-induction. Registers without a reset start at zero, so the
# tied-off data bits stay constant. The lone tasks take traffic of lone
# packets only, which is enough to reach the ejection at the far tile.
# bmc_lone keeps the lone-packet rules of the network and of the four
# routers, and cover_lone shows that lone packets reach the far tile.
# prove_links drops the other assertions before prep, so that prep and opt
# work only on the logic that the link rule and the assumptions read, and it
# runs opt -fast in place of opt -full. The full pass cost about 75 processor
# seconds more and did not shorten the induction.

# The harvest tasks disable row 0 (DisabledY), so tiles 2 and 3 form a line
# of two. The disabled tiles have no router, and their outputs are free
# inputs that the enabled tiles isolate. bmc_harvest checks every property
# of the network and of the two routers to depth 8, as step 8 alone took
# about 590 solver seconds. cover_harvest takes lone packets and shows a
# packet crossing from one enabled tile to the other.

[tasks]
bmc torus
prove_links torus
bmc_lone lone lone_all
cover_lone lone lone_all
bmc_far lone
bmc_harvest
cover_harvest lone

[options]
bmc: mode bmc
bmc: depth 7
prove_links: mode prove
prove_links: depth 3
bmc_lone: mode bmc
bmc_lone: depth 11
cover_lone: mode cover
cover_lone: depth 12
bmc_far: mode bmc
bmc_far: depth 12
bmc_harvest: mode bmc
bmc_harvest: depth 8
cover_harvest: mode cover
cover_harvest: depth 12

[engines]
bmc: abc bmc3
prove_links: smtbmc yices
bmc_lone: abc bmc3
cover_lone: smtbmc yices
bmc_far: abc bmc3
bmc_harvest: abc bmc3
cover_harvest: smtbmc yices

[script]
torus: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . --top fv_net fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_net_check.sv fv_net.sv
bmc_harvest: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . -G DisabledY=1 --top fv_net fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_net_check.sv fv_net.sv
cover_harvest: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . -G LoneOnly=1 -G DisabledY=1 --top fv_net fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_net_check.sv fv_net.sv
lone_all: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . -G LoneOnly=1 --top fv_net fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_net_check.sv fv_net.sv
bmc_far: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . -G LoneOnly=1 -G Sources=1 --top fv_net fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_sync.sv wn_fifo.sv wn_rr_arb.sv wn_matrix_arb.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_next.sv wn_link.sv wn_xbar.sv wn_inbuf.sv wn_outport.sv wn_vcalloc.sv wn_swalloc.sv wn_router.sv fv_router_check.sv fv_net_check.sv fv_net.sv
prove_links: chformal -assert -remove t:$check n:u_net_check.f_link_credits %d
prove_links: opt_clean
prep -top fv_net
cover_lone: chformal -cover -remove t:$check n:u_net_check.c_net_lone_far n:u_net_check.c_net_lone_mcast %u %d
cover_harvest: chformal -cover -remove t:$check n:u_net_check.c_net_lone_cross n:u_net_check.c_net_lone_mcast %u %d
lone: chformal -assert -remove t:$check n:u_net_check.f_net_lone_order n:u_net_check.f_net_lone_bound n:*u_check.f_lone_* %u %u %d
memory_map
setundef -init -zero
~prove_links: opt -full
prove_links: opt -fast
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
fv_net_check.sv
fv_net.sv
