// ============================================================================
// fv_net.sv : formal harness of a 2x2 torus of routers
// ============================================================================

`include "wn_typedef.svh"

module fv_net #(
    parameter int unsigned       FlitWidth = 128,
    parameter int unsigned       MaxLen    = 2,
    parameter bit                LoneOnly  = 1'b0,
    parameter logic        [3:0] Sources   = 4'b1111,
    parameter logic        [1:0] DisabledX = 2'b00,
    parameter logic        [1:0] DisabledY = 2'b00
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic               [3:0][                 2:0] in_ctrl_i,
    input logic               [3:0][wn_pkg::WnVcBits-1:0] in_vc_i,
    input logic               [3:0][                 2:0] in_ptype_i,
    input logic               [3:0][                 7:0] in_dst_i,
    input logic               [3:0][                 4:0] in_len_i,
    input wn_pkg::wn_route_t  [3:0]                       in_route_i,
    input logic               [3:0]                       in_minus_i,
    input logic               [3:0][                 1:0] in_map_i,
    input logic               [3:0][                 4:0] in_mark_i,
    input wn_pkg::wn_credit_t [3:0]                       eject_credit_i,
    // Outputs of a disabled tile
    input logic               [3:0][4:0][FlitWidth+FlitWidth/8+wn_pkg::WnVcBits+2:0] loose_flit_i,
    input wn_pkg::wn_credit_t [3:0][4:0]                                            loose_credit_i,
    input logic               [3:0][4:0][                      wn_pkg::WnCntBits-1:0] loose_credits_i,
    input logic               [3:0][4:0][                      wn_pkg::WnCntBits-1:0] loose_occupancy_i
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
      vc_mcast: 1,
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

  localparam int unsigned Tiles = 4;
  localparam int unsigned Ports = WnNumPorts;

  `WN_TYPEDEF_FLIT(flit_t, FlitWidth)

  localparam int unsigned WordWidth = FlitWidth + FlitWidth / 8;

  // --------------------------------------------------------------------------
  // Harvest map
  // --------------------------------------------------------------------------

  localparam wn_harvest_t Harvest = harvest_map(Cfg, WnMaxDim'(DisabledX), WnMaxDim'(DisabledY));

  function automatic logic [Tiles-1:0] enabled_tiles();
    logic [Tiles-1:0] tiles;
    for (int tile = 0; tile < Tiles; tile++)
      tiles[tile] = Harvest.x.enabled[tile%2] && Harvest.y.enabled[tile/2];
    return tiles;
  endfunction

  localparam logic [Tiles-1:0] Enabled = enabled_tiles();

  // A disabled neighbour may drive anything
  function automatic flit_t isolate(input flit_t flit, input bit on);
    isolate       = flit;
    isolate.valid = flit.valid && on;
  endfunction

  function automatic int unsigned neighbour(input int unsigned tile, input int unsigned port);
    int unsigned x;
    int unsigned y;
    x = tile % 2;
    y = tile / 2;
    if (port == 32'(WnPortEast) || port == 32'(WnPortWest)) x = 1 - x;
    else y = 1 - y;
    return y * 2 + x;
  endfunction

  function automatic int unsigned opposite(input int unsigned port);
    case (port)
      32'(WnPortEast):  return 32'(WnPortWest);
      32'(WnPortWest):  return 32'(WnPortEast);
      32'(WnPortNorth): return 32'(WnPortSouth);
      default:          return 32'(WnPortNorth);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // --------------------------------------------------------------------------
  // Routers and links
  // --------------------------------------------------------------------------

  flit_t      [Tiles-1:0][Ports-1:0]                in_flit;
  wn_credit_t [Tiles-1:0][Ports-1:0]                in_credit;
  flit_t      [Tiles-1:0][Ports-1:0]                out_flit;
  wn_credit_t [Tiles-1:0][Ports-1:0]                out_credit;
  logic       [Tiles-1:0][Ports-1:0][WnCntBits-1:0] out_credits;
  logic       [Tiles-1:0][Ports-1:0][WnCntBits-1:0] in_occupancy;
  flit_t      [Tiles-1:0]                           inject;
  wn_hdr_t    [Tiles-1:0]                           inject_hdr;

  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    localparam logic [WnCoordBits-1:0] TileX = WnCoordBits'(tile % 2);
    localparam logic [WnCoordBits-1:0] TileY = WnCoordBits'(tile / 2);

    wn_mc_t                    mc;
    wn_route_t                 mc_route;
    logic                      mcast;
    logic      [WordWidth-1:0] word;

    // Injected header
    // A multicast copy is a trunk of one row, as the source sends it in a
    // torus of two rows: the plus copy for its own row, the minus copy for
    // the other row one hop south.
    assign mcast   = in_ptype_i[tile] == 3'(WnPktMcastWrite);
    assign mc.kind = in_minus_i[tile] ? WnMcTrunkMinus : WnMcTrunkPlus;
    assign mc.band = in_minus_i[tile] ? 4'd1 : 4'd0;
    assign mc.rows = 5'd1;

    wn_mc_route #(
        .Cfg(Cfg)
    ) u_mc_route (
        .cur_x_i  (TileX),
        .cur_y_i  (TileY),
        .mc_i     (mc),
        .map_i    (WnMcMapBits'(in_map_i[tile])),
        .dst_x_i  (TileX),
        .dst_y_i  (in_minus_i[tile] ? 4'(1 - tile / 2) : TileY),
        .harvest_i(Harvest),
        .route_o  (mc_route)
    );

    always_comb begin
      inject_hdr[tile]       = '0;
      inject_hdr[tile].ptype = wn_pkt_type_e'(in_ptype_i[tile]);
      inject_hdr[tile].len   = in_len_i[tile];
      if (mcast) begin
        inject_hdr[tile].dst_x      = TileX;
        inject_hdr[tile].dst_y      = in_minus_i[tile] ? 4'(1 - tile / 2) : TileY;
        inject_hdr[tile].mc         = mc;
        inject_hdr[tile].route      = mc_route;
        inject_hdr[tile].resp_count = 9'($countones(in_map_i[tile]));
      end else begin
        inject_hdr[tile].dst_x = in_dst_i[tile][3:0];
        inject_hdr[tile].dst_y = in_dst_i[tile][7:4];
        inject_hdr[tile].route = in_route_i[tile];
      end
      // The map follows the header, in the byte enables of a 128-bit flit
      word                                 = '0;
      word[WnHdrBits-1:0]                  = inject_hdr[tile];
      word[WnHdrBits+:2]                   = mcast ? in_map_i[tile] : 2'b00;
      word[47:43]                          = in_mark_i[tile];
      inject[tile]                         = '0;
      inject[tile].valid                   = in_ctrl_i[tile][0] && Sources[tile] && Enabled[tile];
      inject[tile].head                    = in_ctrl_i[tile][1];
      inject[tile].tail                    = in_ctrl_i[tile][2];
      inject[tile].vc                      = in_vc_i[tile];
      {inject[tile].be, inject[tile].data} = word;
    end

    // Enabled destinations only
    always_comb begin
      if (inject[tile].valid && inject[tile].head) begin
        if (mcast) begin
          assume (!in_minus_i[tile] || Harvest.y.enabled[1-tile/2]);
          assume ((in_map_i[tile] & ~Harvest.x.enabled[1:0]) == '0);
        end else begin
          assume (Harvest.x.enabled[in_dst_i[tile][3:0]] &&
                  Harvest.y.enabled[in_dst_i[tile][7:4]]);
        end
      end
    end

    // Link wires
    assign in_flit[tile][WnPortLocal]    = inject[tile];
    assign out_credit[tile][WnPortLocal] = eject_credit_i[tile];

    for (genvar port = 1; port < Ports; port++) begin : g_port
      localparam int unsigned Down = neighbour(tile, port);
      localparam int unsigned Back = opposite(port);
      localparam bit          On   = Enabled[Down];

      assign in_flit[tile][port]    = isolate(out_flit[Down][Back], On);
      assign out_credit[tile][port] = On ? in_credit[Down][Back] : '0;
    end

    if (Enabled[tile]) begin : g_on
      wn_router #(
          .Cfg   (Cfg),
          .flit_t(flit_t)
      ) u_router (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .my_x_i        (TileX),
          .my_y_i        (TileY),
          .harvest_i     (Harvest),
          .in_flit_i     (in_flit[tile]),
          .in_credit_o   (in_credit[tile]),
          .out_flit_o    (out_flit[tile]),
          .out_credit_i  (out_credit[tile]),
          .out_credits_o (out_credits[tile]),
          .in_occupancy_o(in_occupancy[tile])
      );

      // Only the tile ports are assumed. The network ports are driven by the
      // neighbours and their rules are checked.
      fv_router_check #(
          .Cfg      (Cfg),
          .flit_t   (flit_t),
          .MaxLen   (MaxLen),
          .Track    (1'b1),
          .AssumeIn (5'b00001),
          .AssumeOut(5'b00001)
      ) u_check (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .my_x_i        (TileX),
          .my_y_i        (TileY),
          .harvest_i     (Harvest),
          .in_flit_i     (in_flit[tile]),
          .in_credit_o   (in_credit[tile]),
          .out_flit_o    (out_flit[tile]),
          .out_credit_i  (out_credit[tile]),
          .out_credits_o (out_credits[tile]),
          .in_occupancy_o(in_occupancy[tile]),
          .track_i       (1'b1)
      );
    end else begin : g_off
      // Disabled tile cut loose
      for (genvar port = 0; port < Ports; port++) begin : g_port
        assign out_flit[tile][port] = flit_t'(loose_flit_i[tile][port]);
      end
      assign in_credit[tile]    = loose_credit_i[tile];
      assign out_credits[tile]  = loose_credits_i[tile];
      assign in_occupancy[tile] = loose_occupancy_i[tile];
    end
  end

  // --------------------------------------------------------------------------
  // Network checker
  // --------------------------------------------------------------------------

  fv_net_check #(
      .Cfg   (Cfg),
      .flit_t(flit_t),
      .MaxLen  (MaxLen),
      .LoneOnly(LoneOnly),
      .Enabled (Enabled)
  ) u_net_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_flit_i     (in_flit),
      .in_credit_i   (in_credit),
      .out_flit_i    (out_flit),
      .out_credits_i (out_credits),
      .in_occupancy_i(in_occupancy)
  );

endmodule
