// ============================================================================
// fv_bind_router.sv : router checker bound into simulation builds
// ============================================================================

// The checker follows no packet in simulation, because the testbench cannot
// mark one.
bind wn_router fv_router_check #(
    .Cfg   (Cfg),
    .flit_t(flit_t)
) u_fv_router_check (
    .*,
    .track_i(1'b0)
);
