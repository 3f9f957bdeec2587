+incdir+rtl/include
rtl/common/wn_pkg.sv
rtl/common/wn_sync.sv
rtl/common/wn_fifo.sv
rtl/common/wn_rr_arb.sv
rtl/common/wn_matrix_arb.sv
rtl/common/wn_ram_1r1w.sv
rtl/router/wn_route.sv
rtl/router/wn_mc_route.sv
rtl/router/wn_mc_next.sv
rtl/router/wn_link.sv
rtl/router/wn_xbar.sv
rtl/router/wn_inbuf.sv
rtl/router/wn_outport.sv
rtl/router/wn_vcalloc.sv
rtl/router/wn_swalloc.sv
rtl/router/wn_router.sv
