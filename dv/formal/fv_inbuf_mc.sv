// ============================================================================
// fv_inbuf_mc.sv : formal harness of the multicast input buffer
// ============================================================================

`include "wn_typedef.svh"

module fv_inbuf_mc #(
    parameter int unsigned NumVcs  = 3,
    parameter int unsigned UcSlots = 3,
    parameter int unsigned MaxLen  = 5
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic [                   2:0]                         in_ctrl_i,
    input logic [  wn_pkg::WnVcBits-1:0]                         in_vc_i,
    input logic [ wn_pkg::WnLenBits-1:0]                         in_len_i,
    input logic [wn_pkg::WnNumPorts-1:0]                         in_cand_i,
    input logic [                   3:0]                         in_sig_i,
    input logic [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] held_i,
    input logic [            NumVcs-1:0]                         offer_i,
    input logic                                                  rd_valid_i,
    input logic [  wn_pkg::WnVcBits-1:0]                         rd_vc_i,
    input logic [wn_pkg::WnNumPorts-1:0]                         rd_branch_i
);

  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  // 512-bit flits give the smallest region (5 slots). One unicast VC and one
  // multicast pair make three VCs, with the multicast pair on VCs 1 and 2.
  localparam wn_cfg_t Cfg = '{
      num_x: 2,
      num_y: 2,
      flit_width: 512,
      vc_adaptive: 1,
      vc_escape: 0,
      vc_mcast: 1,
      buf_packets: 1,
      link_stages: 0,
      axi_data_width: 512,
      axi_id_width: 4,
      axi_addr_width: 32,
      local_addr_width: 16,
      rob_read_slots: 32,
      rob_write_slots: 32,
      targ_outstanding: 4,
      age_threshold: 12,
      net_base: 64'h0,
      tile_sync: 1'b1,
      red_slots: 0
  };

  localparam int unsigned FlitWidth = Cfg.flit_width;
  localparam int unsigned Depth = UcSlots + 2 * Cfg.vc_mcast * max_pkt(Cfg);
  localparam int unsigned SigBase = WnHdrBits;

  `WN_TYPEDEF_FLIT(flit_t, 512)

  // The length, branch set and packet type of a header and a 4-bit signature
  // are compared. The packet type follows the VC, and the other data bits are
  // tied to zero, so they drop out of the proof.
  function automatic logic [FlitWidth-1:0] data_mask();
    wn_hdr_t                 hdr;
    logic    [FlitWidth-1:0] mask;
    hdr                 = '0;
    hdr.len             = '1;
    hdr.route.cand      = '1;
    hdr.ptype           = wn_pkt_type_e'(3'b111);
    mask                = '0;
    mask[WnHdrBits-1:0] = hdr;
    mask[SigBase+:4]    = 4'hf;
    return mask;
  endfunction

  localparam logic [FlitWidth-1:0] DataMask = data_mask();

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // --------------------------------------------------------------------------
  // Input flit
  // --------------------------------------------------------------------------

  wn_hdr_t                 in_hdr;
  logic    [FlitWidth-1:0] in_data;
  flit_t                   in_flit;

  always_comb begin
    in_hdr            = '0;
    in_hdr.len        = in_len_i;
    in_hdr.route.cand = in_cand_i;
    in_hdr.ptype      = (32'(in_vc_i) >= NumVcs - 2) ? WnPktMcastWrite : WnPktWriteReq;
    in_data           = '0;
    if (in_ctrl_i[1]) in_data[WnHdrBits-1:0] = in_hdr;
    in_data[SigBase+:4] = in_sig_i;
  end

  assign in_flit = '{
          valid: in_ctrl_i[0],
          head: in_ctrl_i[1],
          tail: in_ctrl_i[2],
          vc: in_vc_i,
          be: '0,
          data: in_data
      };

  // --------------------------------------------------------------------------
  // Buffer and checker
  // --------------------------------------------------------------------------

  wn_credit_t                                   credit;
  logic         [   NumVcs-1:0]                 vc_ready;
  logic         [   NumVcs-1:0]                 vc_head;
  logic         [   NumVcs-1:0]                 vc_tail;
  wn_hdr_info_t [   NumVcs-1:0]                 vc_info;
  logic         [   NumVcs-1:0][WnNumPorts-1:0] vc_branch;
  logic         [   NumVcs-1:0][WnNumPorts-1:0] vc_pick;
  flit_t                                        s2_flit;
  logic         [WnCntBits-1:0]                 occupancy;

  wn_inbuf #(
      .Cfg   (Cfg),
      .flit_t(flit_t),
      .NumVcs(NumVcs),
      .Depth (Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_flit_i  (in_flit),
      .credit_o   (credit),
      .vc_ready_o (vc_ready),
      .vc_head_o  (vc_head),
      .vc_tail_o  (vc_tail),
      .vc_info_o  (vc_info),
      .vc_branch_o(vc_branch),
      .vc_pick_o  (vc_pick),
      .vc_held_i  (held_i),
      .offer_i    (offer_i),
      .rd_valid_i (rd_valid_i),
      .rd_vc_i    (rd_vc_i),
      .rd_branch_i(rd_branch_i),
      .s2_flit_o  (s2_flit),
      .occupancy_o(occupancy)
  );

  fv_inbuf_mc_check #(
      .Cfg     (Cfg),
      .flit_t  (flit_t),
      .NumVcs  (NumVcs),
      .Depth   (Depth),
      .MaxLen  (MaxLen),
      .DataMask(DataMask)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_flit_i  (in_flit),
      .credit_o   (credit),
      .vc_ready_o (vc_ready),
      .vc_head_o  (vc_head),
      .vc_tail_o  (vc_tail),
      .vc_branch_o(vc_branch),
      .vc_pick_o  (vc_pick),
      .vc_held_i  (held_i),
      .offer_i    (offer_i),
      .rd_valid_i (rd_valid_i),
      .rd_vc_i    (rd_vc_i),
      .rd_branch_i(rd_branch_i),
      .s2_flit_o  (s2_flit),
      .occupancy_o(occupancy)
  );

endmodule
