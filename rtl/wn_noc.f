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
rtl/ni/wn_qos.sv
rtl/ni/wn_red_role.sv
rtl/ni/wn_csr_red.sv
rtl/ni/wn_csr.sv
rtl/ni/wn_rob_pkg.sv
rtl/ni/wn_rob_list.sv
rtl/ni/wn_rob_pick.sv
rtl/ni/wn_rob_rd.sv
rtl/ni/wn_rob_wr.sv
rtl/ni/wn_rob.sv
rtl/ni/wn_ni_init_decode.sv
rtl/ni/wn_ni_init_geom.sv
rtl/ni/wn_mc_split.sv
rtl/ni/wn_ni_init_rd.sv
rtl/ni/wn_ni_init_wr.sv
rtl/ni/wn_ni_init.sv
rtl/ni/wn_ni_targ_pkg.sv
rtl/ni/wn_ni_targ_wdata.sv
rtl/ni/wn_ni_targ_rdata.sv
rtl/ni/wn_ni_targ.sv
rtl/ni/wn_cdc_async_fifo.sv
rtl/ni/wn_cdc_ramfifo.sv
rtl/ni/wn_cdc_pack.sv
rtl/ni/wn_cdc_unpack.sv
rtl/ni/wn_cdc_tile_inj.sv
rtl/ni/wn_cdc_tile_ej.sv
rtl/ni/wn_cdc_inj_queue.sv
rtl/ni/wn_cdc_inj.sv
rtl/ni/wn_cdc_ej.sv
rtl/ni/wn_cdc_ini_guard.sv
rtl/ni/wn_cdc_targ_guard.sv
rtl/red/wn_red_fadd.sv
rtl/red/wn_red_alu.sv
rtl/red/wn_reduce_in.sv
rtl/red/wn_reduce_out.sv
rtl/red/wn_reduce_fwd.sv
rtl/red/wn_reduce.sv
rtl/ni/wn_cdc_red.sv
rtl/ni/wn_cdc_red_cross.sv
rtl/ni/wn_cdc.sv
rtl/top/wn_tile.sv
rtl/top/wn_build_pkg.sv
rtl/top/wn_tile_top.sv
rtl/top/wn_noc.sv
rtl/top/wn_noc_top.sv
