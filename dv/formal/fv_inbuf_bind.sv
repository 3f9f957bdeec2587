// ============================================================================
// fv_inbuf_bind.sv : input buffer checker chosen by configuration
// ============================================================================

module fv_inbuf_bind #(
    parameter wn_pkg::wn_cfg_t Cfg = wn_pkg::WnCfgDefault,
    parameter type flit_t = struct packed {
      logic                        valid;
      logic                        head;
      logic                        tail;
      logic [wn_pkg::WnVcBits-1:0] vc;
      logic [Cfg.flit_width/8-1:0] be;
      logic [Cfg.flit_width-1:0]   data;
    },
    parameter int unsigned NumVcs = wn_pkg::num_vcs(Cfg),
    parameter int unsigned Depth = wn_pkg::buf_depth(Cfg)
) (
    input logic                                                                  clk_i,
    input logic                                                                  rst_ni,
    input flit_t                                                                 in_flit_i,
    input wn_pkg::wn_credit_t                                                    credit_o,
    input logic                 [            NumVcs-1:0]                         vc_ready_o,
    input logic                 [            NumVcs-1:0]                         vc_head_o,
    input logic                 [            NumVcs-1:0]                         vc_tail_o,
    input wn_pkg::wn_hdr_info_t [            NumVcs-1:0]                         vc_info_o,
    input logic                 [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_branch_o,
    input logic                 [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_pick_o,
    input logic                 [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_held_i,
    input logic                 [            NumVcs-1:0]                         offer_i,
    input logic                                                                  rd_valid_i,
    input logic                 [  wn_pkg::WnVcBits-1:0]                         rd_vc_i,
    input logic                 [wn_pkg::WnNumPorts-1:0]                         rd_branch_i,
    input flit_t                                                                 s2_flit_o,
    input logic                 [ wn_pkg::WnCntBits-1:0]                         occupancy_o,
    input logic                                                                  track_i
);

  // The unicast checker credits every read at once, so it is bound only where
  // no VC is multicast.
  if (Cfg.vc_mcast == 0) begin : g_unicast
    fv_inbuf_check #(
        .Cfg   (Cfg),
        .flit_t(flit_t),
        .NumVcs(NumVcs),
        .Depth (Depth)
    ) u_check (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_flit_i  (in_flit_i),
        .credit_o   (credit_o),
        .vc_ready_o (vc_ready_o),
        .vc_head_o  (vc_head_o),
        .vc_info_o  (vc_info_o),
        .rd_valid_i (rd_valid_i),
        .rd_vc_i    (rd_vc_i),
        .s2_flit_o  (s2_flit_o),
        .occupancy_o(occupancy_o),
        .track_i    (track_i)
    );
  end else begin : g_mcast
    fv_inbuf_mc_check #(
        .Cfg   (Cfg),
        .flit_t(flit_t),
        .NumVcs(NumVcs),
        .Depth (Depth)
    ) u_check (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_flit_i  (in_flit_i),
        .credit_o   (credit_o),
        .vc_ready_o (vc_ready_o),
        .vc_head_o  (vc_head_o),
        .vc_tail_o  (vc_tail_o),
        .vc_branch_o(vc_branch_o),
        .vc_pick_o  (vc_pick_o),
        .vc_held_i  (vc_held_i),
        .offer_i    (offer_i),
        .rd_valid_i (rd_valid_i),
        .rd_vc_i    (rd_vc_i),
        .rd_branch_i(rd_branch_i),
        .s2_flit_o  (s2_flit_o),
        .occupancy_o(occupancy_o)
    );
  end

endmodule
