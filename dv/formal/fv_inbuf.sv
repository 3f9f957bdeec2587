// ============================================================================
// fv_inbuf.sv : formal harness of the input buffer
// ============================================================================

`include "wn_typedef.svh"

module fv_inbuf #(
    parameter int unsigned NumVcs = 3,
    parameter int unsigned Depth  = 8,
    parameter int unsigned MaxLen = 3
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [                 2:0] in_ctrl_i,
    input logic [wn_pkg::WnVcBits-1:0] in_vc_i,
    input logic [                 3:0] in_ptype_sig_i,
    input logic [                 5:0] in_len_qos_i,
    input logic [                 8:0] in_route_i,
    input logic [                 3:0] in_sig_i,
    input logic                        rd_valid_i,
    input logic [wn_pkg::WnVcBits-1:0] rd_vc_i,
    input logic                        track_i
);

  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  localparam wn_cfg_t Cfg = '{
      num_x: 2,
      num_y: 2,
      flit_width: 128,
      vc_adaptive: 1,
      vc_escape: 1,
      vc_mcast: 0,
      buf_packets: 2,
      link_stages: 0,
      axi_data_width: 128,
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

  `WN_TYPEDEF_FLIT(flit_t, 128)

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // --------------------------------------------------------------------------
  // Buffer and checker
  // --------------------------------------------------------------------------

  flit_t                                        in_flit;
  wn_credit_t                                   credit;
  logic         [   NumVcs-1:0]                 vc_ready;
  logic         [   NumVcs-1:0]                 vc_head;
  wn_hdr_info_t [   NumVcs-1:0]                 vc_info;
  logic         [   NumVcs-1:0]                 vc_tail;
  logic         [   NumVcs-1:0][WnNumPorts-1:0] vc_branch;
  logic         [   NumVcs-1:0][WnNumPorts-1:0] vc_pick;
  flit_t                                        s2_flit;
  logic         [WnCntBits-1:0]                 occupancy;

  // Only the header fields that the buffer reports and a 4-bit signature
  // are free, and only they are compared. The other data bits are tied to
  // zero and drop out of the proof, because no control path reads them.
  localparam logic [127:0] DataMask = {17'd0, 9'h1ff, 69'd0, 6'h3f, 20'd0, 7'h7f};

  logic [127:0] in_data;

  always_comb begin
    in_data          = '0;
    in_data[2:0]     = in_ptype_sig_i[2:0];
    in_data[6:3]     = in_sig_i;
    in_data[32:27]   = in_len_qos_i;
    in_data[110:102] = in_route_i;
  end

  assign in_flit = '{
          valid: in_ctrl_i[0],
          head: in_ctrl_i[1],
          tail: in_ctrl_i[2],
          vc: in_vc_i,
          be: {15'd0, in_ptype_sig_i[3]},
          data: in_data
      };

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
      .vc_held_i  ('0),
      .offer_i    (rd_valid_i ? NumVcs'(1) << rd_vc_i : '0),
      .rd_valid_i (rd_valid_i),
      .rd_vc_i    (rd_vc_i),
      .rd_branch_i('0),
      .s2_flit_o  (s2_flit),
      .occupancy_o(occupancy)
  );

  fv_inbuf_check #(
      .Cfg   (Cfg),
      .flit_t(flit_t),
      .NumVcs(NumVcs),
      .Depth (Depth),
      .MaxLen  (MaxLen),
      .DataMask(DataMask)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_flit_i  (in_flit),
      .credit_o   (credit),
      .vc_ready_o (vc_ready),
      .vc_head_o  (vc_head),
      .vc_info_o  (vc_info),
      .rd_valid_i (rd_valid_i),
      .rd_vc_i    (rd_vc_i),
      .s2_flit_o  (s2_flit),
      .occupancy_o(occupancy),
      .track_i    (track_i)
  );

endmodule
