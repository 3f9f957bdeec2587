// ============================================================================
// equiv_inbuf.sv : input buffer held in reset at the first step
// ============================================================================

`include "wn_typedef.svh"

module equiv_inbuf
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    localparam int unsigned NumVcs   = num_vcs(Cfg),
    localparam int unsigned FlitBits = 3 + WnVcBits + Cfg.flit_width / 8 + Cfg.flit_width
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic         [  FlitBits-1:0]                 in_flit_i,
    output wn_credit_t                                    credit_o,
    output logic         [    NumVcs-1:0]                 vc_ready_o,
    output logic         [    NumVcs-1:0]                 vc_head_o,
    output logic         [    NumVcs-1:0]                 vc_tail_o,
    output wn_hdr_info_t [    NumVcs-1:0]                 vc_info_o,
    output logic         [    NumVcs-1:0][WnNumPorts-1:0] vc_branch_o,
    output logic         [    NumVcs-1:0][WnNumPorts-1:0] vc_pick_o,
    input  logic         [    NumVcs-1:0][WnNumPorts-1:0] vc_held_i,
    input  logic                                          rd_valid_i,
    input  logic         [  WnVcBits-1:0]                 rd_vc_i,
    input  logic         [WnNumPorts-1:0]                 rd_branch_i,
    output logic         [  FlitBits-1:0]                 s2_flit_o,
    output logic         [ WnCntBits-1:0]                 occupancy_o
);

  `WN_TYPEDEF_FLIT(flit_t, Cfg.flit_width)

  flit_t in_flit;
  flit_t s2_flit;
  logic  first = 1'b1;

  // Both copies start in reset
  always_ff @(posedge clk_i) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_ni);
  end

  // The router reads only a ready VC, as the buffer's own assertions require.
  // Without this a read of an empty VC bypasses a flit that never arrived.
  always_comb begin
    if (rst_ni && in_flit.valid) assume (32'(in_flit.vc) < NumVcs);
    if (rst_ni && rd_valid_i) assume (32'(rd_vc_i) < NumVcs && vc_ready_o[rd_vc_i]);
  end

  assign in_flit   = flit_t'(in_flit_i);
  assign s2_flit_o = s2_flit;

  wn_inbuf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_flit_i  (in_flit),
      .credit_o   (credit_o),
      .vc_ready_o (vc_ready_o),
      .vc_head_o  (vc_head_o),
      .vc_tail_o  (vc_tail_o),
      .vc_info_o  (vc_info_o),
      .vc_branch_o(vc_branch_o),
      .vc_pick_o  (vc_pick_o),
      .vc_held_i  (vc_held_i),
      .offer_i    (rd_valid_i ? NumVcs'(1) << rd_vc_i : '0),
      .rd_valid_i (rd_valid_i),
      .rd_vc_i    (rd_vc_i),
      .rd_branch_i(rd_branch_i),
      .s2_flit_o  (s2_flit),
      .occupancy_o(occupancy_o)
  );

endmodule
