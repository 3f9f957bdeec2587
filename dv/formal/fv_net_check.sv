// ============================================================================
// fv_net_check.sv : delivery and link credit checks of a 2x2 torus
// ============================================================================

module fv_net_check #(
    parameter wn_pkg::wn_cfg_t Cfg = wn_pkg::WnCfgDefault,
    parameter type flit_t = struct packed {
      logic                        valid;
      logic                        head;
      logic                        tail;
      logic [wn_pkg::WnVcBits-1:0] vc;
      logic [Cfg.flit_width/8-1:0] be;
      logic [Cfg.flit_width-1:0]   data;
    },
    parameter int unsigned MaxLen = wn_pkg::max_pkt(Cfg),
    parameter int unsigned MarkBit = 43,
    parameter int unsigned IndexLsb = 44,
    parameter int unsigned QuietCycles = 4,
    parameter int unsigned NetBound = 9,
    parameter bit LoneOnly = 1'b0,
    parameter logic [3:0] Enabled = 4'b1111
) (
    input logic                                                                       clk_i,
    input logic                                                                       rst_ni,
    input flit_t              [3:0][wn_pkg::WnNumPorts-1:0]                           in_flit_i,
    input wn_pkg::wn_credit_t [3:0][wn_pkg::WnNumPorts-1:0]                           in_credit_i,
    input flit_t              [3:0][wn_pkg::WnNumPorts-1:0]                           out_flit_i,
    input logic               [3:0][wn_pkg::WnNumPorts-1:0][wn_pkg::WnCntBits-1:0]    out_credits_i,
    input logic               [3:0][wn_pkg::WnNumPorts-1:0][wn_pkg::WnCntBits-1:0]    in_occupancy_i
);

  import wn_pkg::*;

  localparam int unsigned Tiles = 4;
  localparam int unsigned Ports = WnNumPorts;
  localparam int unsigned Depth = buf_depth(Cfg);
  localparam int unsigned EjectDepth = eject_depth(Cfg);
  localparam int unsigned TimeBits = 8;

  typedef logic [WnCntBits-1:0] count_t;
  typedef logic [WnLenBits-1:0] len_t;
  typedef logic [Tiles-1:0] tiles_t;
  typedef logic [TimeBits-1:0] time_t;

  function automatic int unsigned neighbour(input int unsigned tile, input int unsigned port);
    int unsigned x;
    int unsigned y;
    x = tile % 2;
    y = tile / 2;
    if (port == 32'(WnPortEast) || port == 32'(WnPortWest)) x = 1 - x;
    else y = 1 - y;
    return y * 2 + x;
  endfunction

  function automatic logic [1:0] map_of(input flit_t flit);
    logic [Cfg.flit_width+Cfg.flit_width/8-1:0] word;
    word = {flit.be, flit.data};
    return word[WnHdrBits+:2];
  endfunction

  function automatic int unsigned opposite(input int unsigned port);
    case (port)
      32'(WnPortEast):  return 32'(WnPortWest);
      32'(WnPortWest):  return 32'(WnPortEast);
      32'(WnPortNorth): return 32'(WnPortSouth);
      default:          return 32'(WnPortNorth);
    endcase
  endfunction

  // Tiles of a packet: its destination, or every column of the map in the row
  // of its copy (the source row for the plus copy, the other row otherwise)
  function automatic tiles_t dest_tiles(input int unsigned src, input wn_hdr_t hdr,
                                        input logic [1:0] map);
    tiles_t tiles;
    int unsigned row;
    tiles = '0;
    if (hdr.ptype == WnPktMcastWrite) begin
      row = hdr.mc.kind == WnMcTrunkMinus ? 1 - src / 2 : src / 2;
      for (int x = 0; x < 2; x++) if (map[x]) tiles[row*2+x] = 1'b1;
    end else begin
      tiles[32'(hdr.dst_y)*2+32'(hdr.dst_x)] = 1'b1;
    end
    return tiles;
  endfunction

  // --------------------------------------------------------------------------
  // Link credits
  // --------------------------------------------------------------------------

  logic [Tiles-1:0][Ports-1:1] p_link_credits;
  logic [Tiles-1:0][Ports-1:1] p_link_fenced;

  for (genvar tile = 0; tile < Tiles; tile++) begin : g_link
    for (genvar port = 1; port < Ports; port++) begin : g_port
      localparam int unsigned Down = neighbour(tile, port);
      localparam int unsigned Back = opposite(port);
      localparam bit Checked = Enabled[tile] && Enabled[Down];

      // Summed in the counters' own width, as the router checks do, so that
      // the rule is inductive without a range rule on each counter.
      assign p_link_credits[tile][port] = !Checked ||
          count_t'(out_credits_i[tile][port]) + count_t'(out_flit_i[tile][port].valid) +
          count_t'(in_occupancy_i[Down][Back]) + count_t'(in_credit_i[Down][Back].valid) ==
          count_t'(Depth);

      // Nothing is sent towards a disabled tile
      assign p_link_fenced[tile][port] = !Enabled[tile] || Enabled[Down] ||
                                         !out_flit_i[tile][port].valid;
    end
  end

  // --------------------------------------------------------------------------
  // Network idle and drained
  // --------------------------------------------------------------------------

  logic       net_idle;
  logic       quiet;
  logic [2:0] quiet_q;
  logic       drained;

  always_comb begin
    net_idle = 1'b1;
    quiet    = 1'b1;
    for (int tile = 0; tile < Tiles; tile++) begin
      for (int port = 0; port < Ports; port++) begin
        // The injected header itself is left out, and a flit entering on a
        // link shows as the neighbour's output. A disabled tile drives anything.
        if (Enabled[tile]) begin
          if (in_flit_i[tile][port].valid || in_occupancy_i[tile][port] != '0) quiet = 1'b0;
          if (out_flit_i[tile][port].valid || in_credit_i[tile][port].valid ||
              in_occupancy_i[tile][port] != '0 ||
              32'(out_credits_i[tile][port]) != (port == 0 ? EjectDepth : Depth))
            net_idle = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= '0;
    else if (!quiet) quiet_q <= '0;
    else if (32'(quiet_q) < QuietCycles) quiet_q <= quiet_q + 1'b1;
  end

  assign drained = 32'(quiet_q) >= QuietCycles;

  // --------------------------------------------------------------------------
  // Injected headers
  // --------------------------------------------------------------------------

  tiles_t                 inject_head;
  tiles_t                 inject_mark;
  logic   [         2:0]  inject_count;
  logic   [         1:0]  start_tile;
  logic   [         1:0]  mark_tile;
  tiles_t                 start_dest   [Tiles];

  always_comb begin
    inject_count = '0;
    start_tile   = '0;
    mark_tile    = '0;
    for (int tile = Tiles - 1; tile >= 0; tile--) begin
      inject_head[tile] = Enabled[tile] && in_flit_i[tile][0].valid && in_flit_i[tile][0].head;
      inject_mark[tile] = inject_head[tile] && in_flit_i[tile][0].data[MarkBit];
      start_dest[tile]  = dest_tiles(tile, hdr_of(in_flit_i[tile][0].data[WnHdrBits-1:0]),
                                     map_of(in_flit_i[tile][0]));
      if (inject_head[tile]) begin
        inject_count += 3'd1;
        start_tile = 2'(tile);
      end
      if (inject_mark[tile]) mark_tile = 2'(tile);
    end
  end

  // --------------------------------------------------------------------------
  // Followed packets
  // --------------------------------------------------------------------------

  // Follower 0 takes the marked packet under any load. Follower 1 takes a
  // header injected alone into an idle network, and every ejected flit is
  // its copy until another header is injected.
  localparam int unsigned Followers = 2;

  logic [Followers-1:0] fol_start;
  logic [Followers-1:0] fol_abandon;
  logic [          1:0] fol_tile     [Followers];
  logic [Followers-1:0] fol_busy;
  tiles_t               fol_ours     [Followers];
  logic [Followers-1:0] p_fol_order;
  logic [Followers-1:0] p_fol_lost;
  logic [Followers-1:0] p_fol_bound;
  logic [Followers-1:0] fol_mc_done;
  logic [Followers-1:0] fol_far_done;
  logic [Followers-1:0] fol_cross_done;
  time_t                now_q;

  assign fol_start[0]   = |inject_mark && !fol_busy[0];
  assign fol_abandon[0] = 1'b0;
  assign fol_tile[0]    = mark_tile;
  assign fol_start[1]   = net_idle && inject_count == 3'd1 && !fol_busy[1];
  assign fol_abandon[1] = fol_busy[1] && inject_count != '0;
  assign fol_tile[1]    = start_tile;

  always_comb begin
    for (int tile = 0; tile < Tiles; tile++) begin
      fol_ours[0][tile] = Enabled[tile] && out_flit_i[tile][0].valid &&
                          out_flit_i[tile][0].data[MarkBit];
      fol_ours[1][tile] = Enabled[tile] && fol_busy[1] && out_flit_i[tile][0].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  for (genvar fol = 0; fol < Followers; fol++) begin : g_fol
    localparam bit Marked = fol == 0;

    logic                  busy_q;
    logic [           1:0] tile_q;
    logic [WnVcBits-1:0]   vc_q;
    len_t                  len_q;
    tiles_t                dest_q;
    logic                  mcast_q;
    len_t                  entered_q;
    len_t   [Tiles-1:0]    got_q;
    time_t  [MaxLen-1:0]   stamp_q;
    tiles_t                order_ok;
    tiles_t                wait_ok;
    tiles_t                done;
    flit_t                 start_flit;
    wn_hdr_t               start_hdr;
    flit_t                 src_flit;
    logic                  in_ours;

    assign start_flit = in_flit_i[fol_tile[fol]][0];
    assign start_hdr  = hdr_of(start_flit.data[WnHdrBits-1:0]);
    assign src_flit   = in_flit_i[tile_q][0];
    assign in_ours    = busy_q && src_flit.valid && !src_flit.head && src_flit.vc == vc_q &&
                        entered_q < len_q;

    always_comb begin
      for (int tile = 0; tile < Tiles; tile++) begin
        flit_t flit;
        logic  ours;
        flit           = out_flit_i[tile][0];
        ours           = fol_ours[fol][tile];
        done[tile]     = !dest_q[tile] || got_q[tile] + len_t'(ours) == len_q;
        order_ok[tile] = !ours ||
            (busy_q && dest_q[tile] && got_q[tile] < len_q &&
             flit.head == (got_q[tile] == '0) && flit.tail == (got_q[tile] + 1'b1 == len_q) &&
             (!Marked || flit.data[IndexLsb+:4] == 4'(got_q[tile])));
        wait_ok[tile]  = !busy_q || !dest_q[tile] || got_q[tile] >= entered_q ||
                         now_q - stamp_q[got_q[tile]] <= time_t'(NetBound);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q    <= 1'b0;
        tile_q    <= '0;
        vc_q      <= '0;
        len_q     <= '0;
        dest_q    <= '0;
        mcast_q   <= 1'b0;
        entered_q <= '0;
        got_q     <= '0;
        stamp_q   <= '0;
      end else begin
        if (busy_q) begin
          for (int tile = 0; tile < Tiles; tile++) begin
            if (fol_ours[fol][tile]) got_q[tile] <= got_q[tile] + 1'b1;
          end
          if (in_ours) begin
            entered_q          <= entered_q + 1'b1;
            stamp_q[entered_q] <= now_q;
          end
          if (&done || fol_abandon[fol]) busy_q <= 1'b0;
        end
        if (fol_start[fol]) begin
          busy_q     <= 1'b1;
          tile_q     <= fol_tile[fol];
          vc_q       <= start_flit.vc;
          len_q      <= start_hdr.len;
          mcast_q    <= start_hdr.ptype == WnPktMcastWrite;
          dest_q     <= start_dest[fol_tile[fol]];
          entered_q  <= len_t'(1);
          stamp_q[0] <= now_q;
          got_q      <= '0;
        end
      end
    end

    assign fol_busy[fol]    = busy_q;
    assign p_fol_order[fol] = &order_ok;
    assign p_fol_bound[fol] = &wait_ok;
    assign p_fol_lost[fol]  = !(busy_q && entered_q == len_q && drained);
    assign fol_mc_done[fol] = busy_q && mcast_q && $countones(dest_q) >= 2 && &done;
    // The diagonal tile is two links away in a 2x2 torus
    assign fol_far_done[fol] = busy_q && dest_q[tile_q ^ 2'd3] && &done;
    assign fol_cross_done[fol] = busy_q && !mcast_q && !dest_q[tile_q] && &done;
  end

  // --------------------------------------------------------------------------
  // Environment and properties
  // --------------------------------------------------------------------------

  // One marked packet at a time in the whole network, and a multicast copy
  // holds at least one destination.
  logic [Tiles-1:0] env_map;

  always_comb begin
    for (int tile = 0; tile < Tiles; tile++) begin
      env_map[tile] = !inject_head[tile] ||
                      hdr_of(in_flit_i[tile][0].data[WnHdrBits-1:0]).ptype != WnPktMcastWrite ||
                      map_of(in_flit_i[tile][0]) != '0;
    end
  end

  always_comb begin
    assume (&env_map);
    assume ($countones(inject_mark) <= 1);
    assume (!(fol_busy[0] && |inject_mark));
    // Traffic of lone packets only: a header is injected only alone into an
    // idle network, after the lone packet before it has been ejected.
    if (LoneOnly) assume (inject_count == '0 || fol_start[1]);
    if (rst_ni) begin
      f_link_credits : assert (&p_link_credits);
      f_link_fenced : assert (&p_link_fenced);
      f_net_order : assert (p_fol_order[0]);
      f_net_lost : assert (p_fol_lost[0]);
      f_net_lone_order : assert (p_fol_order[1]);
      f_net_lone_bound : assert (p_fol_bound[1]);
      c_net_mcast : cover (fol_mc_done[0]);
      c_net_lone_mcast : cover (fol_mc_done[1]);
      c_net_lone_far : cover (fol_far_done[1]);
      c_net_lone_cross : cover (fol_cross_done[1]);
    end
  end

endmodule
