// ============================================================================
// fv_router.sv : formal harness of one router
// ============================================================================

`include "wn_typedef.svh"

module fv_router #(
    parameter int unsigned       FlitWidth = 128,
    parameter int unsigned       MaxLen    = 2,
    parameter int unsigned       McastVcs  = 1,
    parameter logic        [4:0] Active    = 5'b01011,
    parameter int unsigned       CopyBits  = 16,
    parameter int unsigned       TimeBits  = 8,
    parameter bit                LoneOnly  = 1'b0
) (
    input logic                                                              clk_i,
    input logic                                                              rst_ni,
    input logic               [                   3:0]                       my_x_i,
    input logic               [                   3:0]                       my_y_i,
    input logic               [wn_pkg::WnNumPorts-1:0][                 2:0] in_ctrl_i,
    input logic               [wn_pkg::WnNumPorts-1:0][wn_pkg::WnVcBits-1:0] in_vc_i,
    input logic               [wn_pkg::WnNumPorts-1:0][                 2:0] in_ptype_i,
    input logic               [wn_pkg::WnNumPorts-1:0][                 7:0] in_dst_i,
    input logic               [wn_pkg::WnNumPorts-1:0][                 4:0] in_len_i,
    input wn_pkg::wn_route_t  [wn_pkg::WnNumPorts-1:0]                       in_route_i,
    input logic               [wn_pkg::WnNumPorts-1:0][                 4:0] in_mark_i,
    input wn_pkg::wn_credit_t [wn_pkg::WnNumPorts-1:0]                       out_credit_i,
    input logic                                                              track_i
);

  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  localparam wn_cfg_t Cfg = '{
      num_x: 2,
      num_y: 2,
      flit_width: FlitWidth,
      vc_adaptive: 1,
      vc_escape: 1,
      vc_mcast: McastVcs,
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

  `WN_TYPEDEF_FLIT(flit_t, FlitWidth)

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // --------------------------------------------------------------------------
  // Input flits
  // --------------------------------------------------------------------------

  // Only the fields that the router reads and the checker follows are free.
  // The rest are tied to zero, so the buffer bits behind them drop out of
  // the proof. The mark and index sit in the address field (bits 47:43).
  // Only the Active input ports carry traffic, which is enough for two
  // inputs to meet on every output and keeps the unrolled model small.
  flit_t   [WnNumPorts-1:0] in_flit;
  wn_hdr_t [WnNumPorts-1:0] in_hdr;

  always_comb begin
    for (int port = 0; port < WnNumPorts; port++) begin
      in_hdr[port]                 = '0;
      in_hdr[port].ptype           = wn_pkt_type_e'(in_ptype_i[port]);
      in_hdr[port].dst_x           = in_dst_i[port][3:0];
      in_hdr[port].dst_y           = in_dst_i[port][7:4];
      in_hdr[port].len             = in_len_i[port];
      in_hdr[port].route           = in_route_i[port];
      in_flit[port]                = '0;
      in_flit[port].valid          = in_ctrl_i[port][0] && Active[port];
      in_flit[port].head           = in_ctrl_i[port][1];
      in_flit[port].tail           = in_ctrl_i[port][2];
      in_flit[port].vc             = in_vc_i[port];
      in_flit[port].data[127:0]    = in_hdr[port];
      in_flit[port].data[47:43]    = in_mark_i[port];
    end
  end

  // --------------------------------------------------------------------------
  // Router and checker
  // --------------------------------------------------------------------------

  wn_credit_t [WnNumPorts-1:0]                in_credit;
  flit_t      [WnNumPorts-1:0]                out_flit;
  logic       [WnNumPorts-1:0][WnCntBits-1:0] out_credits;
  logic       [WnNumPorts-1:0][WnCntBits-1:0] in_occupancy;

  wn_router #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .my_x_i        (my_x_i),
      .my_y_i        (my_y_i),
      .harvest_i     (harvest_map(Cfg, '0, '0)),
      .in_flit_i     (in_flit),
      .in_credit_o   (in_credit),
      .out_flit_o    (out_flit),
      .out_credit_i  (out_credit_i),
      .out_credits_o (out_credits),
      .in_occupancy_o(in_occupancy)
  );

  fv_router_check #(
      .Cfg   (Cfg),
      .flit_t(flit_t),
      .MaxLen(MaxLen),
      .Track   (1'b1),
      .CopyBits(CopyBits),
      .TimeBits(TimeBits),
      .LoneOnly(LoneOnly)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .my_x_i        (my_x_i),
      .my_y_i        (my_y_i),
      .harvest_i     (harvest_map(Cfg, '0, '0)),
      .in_flit_i     (in_flit),
      .in_credit_o   (in_credit),
      .out_flit_o    (out_flit),
      .out_credit_i  (out_credit_i),
      .out_credits_o (out_credits),
      .in_occupancy_o(in_occupancy),
      .track_i       (track_i)
  );

endmodule
