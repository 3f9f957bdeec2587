// ============================================================================
// fv_bind_inbuf.sv : input buffer checkers bound into simulation builds
// ============================================================================

// The tracked flit follows data bit 0, so every flit with that bit set is
// followed in turn.
bind wn_inbuf fv_inbuf_bind #(
    .Cfg   (Cfg),
    .flit_t(flit_t),
    .NumVcs(NumVcs),
    .Depth (Depth)
) u_fv_inbuf_check (
    .*,
    .track_i(in_flit_i.data[0])
);
