// ============================================================================
// fv_bind.sv : formal checkers bound into simulation builds
// ============================================================================

// The tracked flit follows data bit 0, so every flit with that bit set is
// followed in turn. The router checker follows no packet in simulation,
// because the testbench cannot mark one.
bind wn_inbuf fv_inbuf_check #(
    .Cfg   (Cfg),
    .flit_t(flit_t),
    .NumVcs(NumVcs),
    .Depth (Depth)
) u_fv_inbuf_check (
    .*,
    .track_i(in_flit_i.data[0])
);

bind wn_router fv_router_check #(
    .Cfg   (Cfg),
    .flit_t(flit_t)
) u_fv_router_check (
    .*,
    .track_i(1'b0)
);
