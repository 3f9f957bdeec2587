// ============================================================================
// fv_bind_router.sv : router checker bound into simulation builds
// ============================================================================

// No packet carries a mark in simulation, so only the lone-packet follower
// and the copy counts run there.
bind wn_router fv_router_check #(
    .Cfg   (Cfg),
    .flit_t(flit_t)
) u_fv_router_check (
    .*,
    .track_i(1'b0)
);
