// ============================================================================
// fv_router_check.sv : router properties and port environment
// ============================================================================

module fv_router_check #(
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
    parameter bit Track = 1'b0,
    parameter int unsigned MarkBit = 43,
    parameter int unsigned IndexLsb = 44,
    parameter int unsigned HopBound = 3,
    parameter int unsigned QuietCycles = 4,
    parameter int unsigned CopyBits = 16,
    parameter int unsigned TimeBits = 8,
    parameter logic [wn_pkg::WnNumPorts-1:0] AssumeIn = '1,
    parameter logic [wn_pkg::WnNumPorts-1:0] AssumeOut = '1,
    parameter bit LoneOnly = 1'b0
) (
    input logic                                                                 clk_i,
    input logic                                                                 rst_ni,
    input logic                [wn_pkg::WnCoordBits-1:0]                        my_x_i,
    input logic                [wn_pkg::WnCoordBits-1:0]                        my_y_i,
    input wn_pkg::wn_harvest_t                                                  harvest_i,
    input flit_t               [ wn_pkg::WnNumPorts-1:0]                        in_flit_i,
    input wn_pkg::wn_credit_t  [ wn_pkg::WnNumPorts-1:0]                        in_credit_o,
    input flit_t               [ wn_pkg::WnNumPorts-1:0]                        out_flit_o,
    input wn_pkg::wn_credit_t  [ wn_pkg::WnNumPorts-1:0]                        out_credit_i,
    input logic                [ wn_pkg::WnNumPorts-1:0][wn_pkg::WnCntBits-1:0] out_credits_o,
    input logic                [ wn_pkg::WnNumPorts-1:0][wn_pkg::WnCntBits-1:0] in_occupancy_o,
    input logic                                                                 track_i
);

  import wn_pkg::*;

  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam int unsigned Depth = buf_depth(Cfg);
  localparam int unsigned EjectDepth = eject_depth(Cfg);
  localparam int unsigned NumPorts = WnNumPorts;
  localparam int unsigned ResFlits = max_pkt(Cfg);
  localparam int unsigned SharedFlits = shared_flits(Cfg);
  localparam logic [2**WnVcBits-1:0] McMask = vc_mcast_mask(Cfg);
  // With reduction the local output has VC 1 of one maximum-size packet for
  // partials, beside VC 0 into the ejection buffer
  localparam bit RedVc = Cfg.red_slots != 0;

  typedef logic [WnCntBits-1:0] count_t;
  typedef logic [WnCoordBits-1:0] coord_t;
  typedef logic [WnLenBits-1:0] len_t;
  typedef logic [NumPorts-1:0] ports_t;
  typedef logic signed [CopyBits-1:0] copies_t;
  typedef logic [TimeBits-1:0] time_t;

  // --------------------------------------------------------------------------
  // Minimal routing rules
  // --------------------------------------------------------------------------

  // Offset (dst - cur) mod size. In a ring: plus below half, minus above,
  // both at half. In a line: plus up to the line's last index, minus down to
  // its first, counted from the line position of cur.
  function automatic logic dir_ok(input wn_dim_map_t map, input coord_t cur, input coord_t dst,
                                  input int unsigned size, input logic plus);
    int offset;
    int pos;
    offset = int'((32'(dst) + size - 32'(cur)) % size);
    if (offset == 0) return 1'b0;
    if (!map.line) return plus ? 2 * offset <= int'(size) : 2 * offset >= int'(size);
    pos = int'((32'(cur) + size - 32'(map.start)) % size);
    return plus ? offset <= int'(map.count) - 1 - pos : offset >= int'(size) - pos;
  endfunction

  function automatic ports_t candidates(input coord_t x, input coord_t y, input coord_t dst_x,
                                        input coord_t dst_y);
    ports_t cand;
    cand              = '0;
    cand[WnPortLocal] = x == dst_x && y == dst_y;
    cand[WnPortEast]  = dir_ok(harvest_i.x, x, dst_x, Cfg.num_x, 1'b1);
    cand[WnPortWest]  = dir_ok(harvest_i.x, x, dst_x, Cfg.num_x, 1'b0);
    cand[WnPortNorth] = dir_ok(harvest_i.y, y, dst_y, Cfg.num_y, 1'b1);
    cand[WnPortSouth] = dir_ok(harvest_i.y, y, dst_y, Cfg.num_y, 1'b0);
    return cand;
  endfunction

  // Escape hop: Y before X, plus on a tie, dateline VC while the dateline is ahead
  function automatic wn_route_t route_of(input coord_t x, input coord_t y, input coord_t dst_x,
                                         input coord_t dst_y);
    wn_route_t route;
    ports_t    cand;
    cand           = candidates(x, y, dst_x, dst_y);
    route          = '0;
    route.cand     = cand;
    route.esc_port = WnPortLocal;
    route.esc_vc   = 1'b0;
    if (cand[WnPortNorth]) begin
      route.esc_port = WnPortNorth;
      route.esc_vc   = y > dst_y;
    end else if (cand[WnPortSouth]) begin
      route.esc_port = WnPortSouth;
      route.esc_vc   = y < dst_y;
    end else if (cand[WnPortEast]) begin
      route.esc_port = WnPortEast;
      route.esc_vc   = x > dst_x;
    end else if (cand[WnPortWest]) begin
      route.esc_port = WnPortWest;
      route.esc_vc   = x < dst_x;
    end
    return route;
  endfunction

  // A packet enters on port d from the neighbour in direction d, which sent it
  // one productive hop towards this router.
  function automatic logic arrival_ok(input int unsigned port, input coord_t x, input coord_t y,
                                      input coord_t dst_x, input coord_t dst_y);
    coord_t east, west, north, south;
    east  = coord_t'((32'(x) + 1) % Cfg.num_x);
    west  = coord_t'((32'(x) + Cfg.num_x - 1) % Cfg.num_x);
    north = coord_t'((32'(y) + 1) % Cfg.num_y);
    south = coord_t'((32'(y) + Cfg.num_y - 1) % Cfg.num_y);
    case (port)
      WnPortEast:  return dir_ok(harvest_i.x, east, dst_x, Cfg.num_x, 1'b0);
      WnPortWest:  return dir_ok(harvest_i.x, west, dst_x, Cfg.num_x, 1'b1);
      WnPortNorth: return dir_ok(harvest_i.y, north, dst_y, Cfg.num_y, 1'b0);
      WnPortSouth: return dir_ok(harvest_i.y, south, dst_y, Cfg.num_y, 1'b1);
      default:     return 1'b1;
    endcase
  endfunction

  // A multicast header may name any outputs but the one it arrived from.
  // Real trees are narrower, and the router does not rely on their shape.
  function automatic logic mc_outputs_ok(input int unsigned port, input ports_t cand);
    return cand != '0 && (port == WnPortLocal || !cand[port]);
  endfunction

  function automatic int unsigned out_vcs(input int unsigned port);
    return port == WnPortLocal ? (RedVc ? 2 : 1) : NumVcs;
  endfunction

  function automatic int unsigned out_depth(input int unsigned port);
    return port == WnPortLocal ? EjectDepth : Depth;
  endfunction

  function automatic logic [2:0] fanout(input wn_hdr_t hdr);
    return ptype_mcast(hdr.ptype) ? 3'($countones(hdr.route.cand)) : 3'd1;
  endfunction

  // --------------------------------------------------------------------------
  // Coordinates
  // --------------------------------------------------------------------------

  coord_t my_x_q;
  coord_t my_y_q;
  logic   env_coord;

  always_ff @(posedge clk_i) begin
    my_x_q <= my_x_i;
    my_y_q <= my_y_i;
  end

  assign env_coord = 32'(my_x_i) < Cfg.num_x && 32'(my_y_i) < Cfg.num_y &&
                     (!rst_ni || (my_x_i == my_x_q && my_y_i == my_y_q));

  // Upstream state
  logic    [NumPorts-1:0][NumVcs-1:0]                up_busy_q;
  logic    [NumPorts-1:0][NumVcs-1:0][WnLenBits-1:0] up_left_q;
  count_t  [NumPorts-1:0]                            up_credits_q;
  count_t  [NumPorts-1:0]                            up_unsent;
  count_t  [NumPorts-1:0][NumVcs-1:0]                in_vc_held_q;
  wn_hdr_t [NumPorts-1:0]                            in_hdr;
  logic    [NumPorts-1:0]                            in_mcast;
  logic    [NumPorts-1:0][       2:0]                in_fan;
  logic    [NumPorts-1:0]                            env_in;

  // --------------------------------------------------------------------------
  // Router idle and quiet
  // --------------------------------------------------------------------------

  logic                                              router_idle;
  logic    [NumPorts-1:0]                            port_idle;
  logic    [NumPorts-1:0]                            port_full;
  logic                                              quiet;
  logic    [         2:0]                            quiet_q;
  logic                                              drained;

  for (genvar port = 0; port < NumPorts; port++) begin : g_idle
    assign port_full[port] = 32'(out_credits_o[port]) == out_depth(port);
    assign port_idle[port] = port_full[port] && in_occupancy_o[port] == '0 &&
                             !in_credit_o[port].valid && !out_flit_o[port].valid;
  end

  assign router_idle = &port_idle && !(|up_busy_q);

  // Nothing entered and nothing held in the buffers for QuietCycles cycles,
  // which is longer than a read takes to reach the output register.
  always_comb begin
    quiet = 1'b1;
    for (int port = 0; port < NumPorts; port++) begin
      if (in_flit_i[port].valid || in_occupancy_o[port] != '0) quiet = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= '0;
    else if (!quiet) quiet_q <= '0;
    else if (32'(quiet_q) < QuietCycles) quiet_q <= quiet_q + 1'b1;
  end

  assign drained = 32'(quiet_q) >= QuietCycles;

  // --------------------------------------------------------------------------
  // Marked packet, input side
  // --------------------------------------------------------------------------

  // One packet at a time carries the mark bit, and each of its flits carries
  // its index. A marked header is followed when track_i is high and the
  // marked packet before it has left on every output.
  logic                         mark_busy;
  logic                         mark_in_q;
  logic   [WnPortBits-1:0]      mark_port_q;
  logic   [  WnVcBits-1:0]      mark_vc_q;
  logic   [           3:0]      mark_sent_q;
  ports_t                       mark_start;
  ports_t                       mark_expect;
  logic   [  NumPorts-1:0][3:0] index_expect;

  always_comb begin
    mark_start = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (Track && track_i && !mark_busy && in_flit_i[port].valid && in_flit_i[port].head &&
          in_flit_i[port].data[MarkBit]) begin
        mark_start       = '0;
        mark_start[port] = 1'b1;
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      mark_expect[port]  = mark_start[port] ||
                           (mark_in_q && 32'(mark_port_q) == port &&
                            in_flit_i[port].vc == mark_vc_q && !in_flit_i[port].head);
      index_expect[port] = mark_start[port] ? 4'd0 : mark_sent_q;
    end
  end

  // --------------------------------------------------------------------------
  // Upstream model per input port
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < NumPorts; port++) begin : g_in
    flit_t                  flit;
    logic                   vc_ok;
    wn_route_t              route_spec;
    logic                   arrival;
    logic                   dst_ok;
    logic                   route_ok;
    logic                   len_ok;
    logic                   room_ok;
    logic                   type_ok;
    logic                   frame_ok;
    logic                   body_ok;
    logic                   mark_ok;
    logic                   class_ok;
    count_t    [NumVcs-1:0] charged;
    count_t                 shared_need;

    assign flit           = in_flit_i[port];
    assign in_hdr[port]   = hdr_of(flit.data[WnHdrBits-1:0]);
    assign in_mcast[port] = ptype_mcast(in_hdr[port].ptype);
    assign in_fan[port]   = fanout(in_hdr[port]);
    assign vc_ok          = 32'(flit.vc) < NumVcs;

    always_comb begin
      up_unsent[port] = '0;
      for (int vc = 0; vc < NumVcs; vc++) up_unsent[port] += count_t'(up_left_q[port][vc]);
    end

    // Upstream admission: a multicast header needs its whole region free, a
    // unicast header its own reservation and then the shared flits.
    always_comb begin
      shared_need = '0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        charged[vc] = in_vc_held_q[port][vc] + count_t'(up_left_q[port][vc]);
        if (32'(flit.vc) == vc) charged[vc] += count_t'(in_hdr[port].len);
        if (!McMask[vc] && 32'(charged[vc]) > ResFlits)
          shared_need += charged[vc] - count_t'(ResFlits);
      end
    end

    assign class_ok = McMask[flit.vc] == in_mcast[port];
    assign room_ok = McMask[flit.vc] ? in_vc_held_q[port][flit.vc] == '0
                                     : 32'(shared_need) <= SharedFlits;
    assign route_spec = route_of(my_x_i, my_y_i, in_hdr[port].dst_x, in_hdr[port].dst_y);
    assign arrival = arrival_ok(port, my_x_i, my_y_i, in_hdr[port].dst_x, in_hdr[port].dst_y);
    assign dst_ok = 32'(in_hdr[port].dst_x) < Cfg.num_x && 32'(in_hdr[port].dst_y) < Cfg.num_y;
    assign route_ok = in_mcast[port] ? mc_outputs_ok(
        port, in_hdr[port].route.cand
    ) : in_hdr[port].route == route_spec && arrival;
    assign len_ok   = in_hdr[port].len != '0 && 32'(in_hdr[port].len) <= MaxLen &&
                      flit.tail == (in_hdr[port].len == 1);
    assign type_ok  = in_hdr[port].ptype inside {WnPktReadReq, WnPktWriteReq, WnPktReadResp,
                                                 WnPktWriteAck} ||
                      (Cfg.vc_mcast != 0 && in_hdr[port].ptype == WnPktMcastWrite) ||
                      (RedVc && in_hdr[port].ptype inside {WnPktRedPartial, WnPktRedResult});
    assign frame_ok = vc_ok && flit.head == !up_busy_q[port][flit.vc];
    assign body_ok  = flit.head ? dst_ok && route_ok && len_ok && room_ok && type_ok && class_ok
                                : flit.tail == (up_left_q[port][flit.vc] == 1);
    assign mark_ok  = !Track || (flit.data[MarkBit] == mark_expect[port] &&
                      (!mark_expect[port] || flit.data[IndexLsb+:4] == index_expect[port]));

    assign env_in[port] = rst_ni ? !flit.valid || (frame_ok && body_ok && mark_ok) : !flit.valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        up_busy_q[port]    <= '0;
        up_left_q[port]    <= '0;
        up_credits_q[port] <= count_t'(Depth);
        in_vc_held_q[port] <= '0;
      end else begin
        up_credits_q[port] <= up_credits_q[port] + count_t'(in_credit_o[port].valid)
            - ((flit.valid && flit.head) ? count_t'(in_hdr[port].len) : count_t'(0));
        for (int vc = 0; vc < NumVcs; vc++) begin
          if (flit.valid && 32'(flit.vc) == vc) begin
            up_busy_q[port][vc] <= !flit.tail;
            up_left_q[port][vc] <= flit.head ? in_hdr[port].len - 1'b1 : up_left_q[port][vc] - 1'b1;
          end
          in_vc_held_q[port][vc] <= in_vc_held_q[port][vc]
              + count_t'(flit.valid && 32'(flit.vc) == vc)
              - count_t'(in_credit_o[port].valid && 32'(in_credit_o[port].vc) == vc);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_in_q   <= 1'b0;
      mark_port_q <= '0;
      mark_vc_q   <= '0;
      mark_sent_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (mark_start[port]) begin
          mark_in_q   <= !in_flit_i[port].tail;
          mark_port_q <= WnPortBits'(port);
          mark_vc_q   <= in_flit_i[port].vc;
          mark_sent_q <= 4'd1;
        end
      end
      if (mark_in_q && in_flit_i[mark_port_q].valid && !in_flit_i[mark_port_q].head &&
          in_flit_i[mark_port_q].vc == mark_vc_q) begin
        mark_sent_q <= mark_sent_q + 1'b1;
        if (in_flit_i[mark_port_q].tail) mark_in_q <= 1'b0;
      end
    end
  end

  // Upstream count of each VC against its busy flag
  logic [NumPorts-1:0] p_up_left;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      p_up_left[port] = 1'b1;
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (up_busy_q[port][vc] != (up_left_q[port][vc] != '0)) p_up_left[port] = 1'b0;
      end
    end
  end

  // Multicast region reuse
  logic [NumPorts-1:0][NumVcs-1:0] mc_used_q;
  logic                            mc_reuse;

  always_comb begin
    mc_reuse = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      if (in_flit_i[port].valid && in_flit_i[port].head && in_mcast[port] &&
          32'(in_flit_i[port].vc) < NumVcs && mc_used_q[port][in_flit_i[port].vc])
        mc_reuse = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_used_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (in_flit_i[port].valid && in_flit_i[port].head && in_mcast[port] &&
            32'(in_flit_i[port].vc) < NumVcs)
          mc_used_q[port][in_flit_i[port].vc] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Downstream model per output port
  // --------------------------------------------------------------------------

  count_t  [NumPorts-1:0][NumVcs-1:0]                dn_held_q;
  count_t  [NumPorts-1:0]                            dn_total_q;
  logic    [NumPorts-1:0][NumVcs-1:0]                out_busy_q;
  logic    [NumPorts-1:0][NumVcs-1:0][WnLenBits-1:0] out_left_q;
  logic    [NumPorts-1:0][NumVcs-1:0]                out_mc_q;
  logic    [NumPorts-1:0]                            out_mcast;
  logic    [NumPorts-1:0]                            env_out;
  logic    [NumPorts-1:0]                            p_out_credits;
  logic    [NumPorts-1:0]                            p_in_credits;
  logic    [NumPorts-1:0]                            p_in_credit_vc;
  logic    [NumPorts-1:0]                            p_out_frame;
  logic    [NumPorts-1:0]                            p_out_route;
  wn_hdr_t [NumPorts-1:0]                            out_hdr;

  for (genvar port = 0; port < NumPorts; port++) begin : g_out
    // Ports of a dimension of size 1 have no link
    localparam bit Used = port == WnPortLocal ||
                          (port inside {WnPortEast, WnPortWest} ? Cfg.num_x > 1 : Cfg.num_y > 1);
    localparam count_t PortDepth = count_t'(out_depth(port));
    localparam int unsigned PortVcs = out_vcs(port);

    flit_t      flit;
    wn_credit_t credit;
    ports_t     out_cand;
    logic       vc_ok;
    logic       credit_ok;

    assign flit = out_flit_o[port];
    assign credit = out_credit_i[port];
    assign out_hdr[port] = hdr_of(flit.data[WnHdrBits-1:0]);
    assign vc_ok = 32'(flit.vc) < PortVcs;
    assign out_mcast[port] = flit.head ? ptype_mcast(out_hdr[port].ptype) : out_mc_q[port][flit.vc];

    assign credit_ok = !credit.valid ||
                       (32'(credit.vc) < PortVcs && dn_held_q[port][credit.vc] != '0);
    assign env_out[port] = rst_ni ? credit_ok : !credit.valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dn_held_q[port]  <= '0;
        dn_total_q[port] <= '0;
        out_busy_q[port] <= '0;
        out_left_q[port] <= '0;
        out_mc_q[port]   <= '0;
      end else begin
        // The total is kept apart from the VC counts, so that the credit
        // rule below is inductive without a rule on the VC numbers.
        dn_total_q[port] <= dn_total_q[port] + count_t'(flit.valid) - count_t'(credit.valid);
        for (int vc = 0; vc < NumVcs; vc++) begin
          dn_held_q[port][vc] <= dn_held_q[port][vc]
              + count_t'(flit.valid && 32'(flit.vc) == vc)
              - count_t'(credit.valid && 32'(credit.vc) == vc);
          if (flit.valid && 32'(flit.vc) == vc) begin
            out_busy_q[port][vc] <= !flit.tail;
            out_left_q[port][vc] <= flit.head ? out_hdr[port].len - 1'b1
                                              : out_left_q[port][vc] - 1'b1;
            out_mc_q[port][vc] <= out_mcast[port];
          end
        end
      end
    end

    // Checks on this port
    // The local count observes VC 0 only. VC 1 must never hold more than
    // its packet.
    if (RedVc && port == WnPortLocal) begin : g_red_credits
      assign p_out_credits[port] = count_t'(out_credits_o[port])
                                   + count_t'(flit.valid && flit.vc == '0)
                                   + dn_held_q[port][0] == PortDepth &&
                                   32'(dn_held_q[port][1]) <= ResFlits;
    end else begin : g_credits
      assign p_out_credits[port] = !Used || count_t'(out_credits_o[port]) + count_t'(flit.valid)
                                   + dn_total_q[port] == PortDepth;
    end
    assign p_in_credits[port]   = up_credits_q[port] + up_unsent[port]
                                  + count_t'(in_occupancy_o[port])
                                  + count_t'(in_credit_o[port].valid) == count_t'(Depth);
    assign p_in_credit_vc[port] = !in_credit_o[port].valid ||
                                  (32'(in_credit_o[port].vc) < NumVcs &&
                                   in_vc_held_q[port][in_credit_o[port].vc] != '0);
    assign p_out_frame[port]    = !flit.valid ||
                                  (vc_ok && flit.head == !out_busy_q[port][flit.vc] &&
                                   (flit.head ? out_hdr[port].len != '0 &&
                                                32'(out_hdr[port].len) <= MaxLen &&
                                                flit.tail == (out_hdr[port].len == 1)
                                              : flit.tail == (out_left_q[port][flit.vc] == 1)));
    assign out_cand = candidates(my_x_i, my_y_i, out_hdr[port].dst_x, out_hdr[port].dst_y);
    // A partial leaves the local output on VC 1 and every other packet on VC 0
    assign p_out_route[port] = !(flit.valid && flit.head) ||
                               ((out_mcast[port] || out_cand[port]) &&
                                (!(RedVc && port == WnPortLocal) ||
                                 (flit.vc == WnVcBits'(1)) ==
                                 (out_hdr[port].ptype == WnPktRedPartial)));
  end

  // --------------------------------------------------------------------------
  // Copy count of every packet
  // --------------------------------------------------------------------------

  // A flit owes one copy per output of its set. Copies leave only against
  // what is owed, and nothing is owed once the buffers have drained.
  logic    [NumPorts-1:0][NumVcs-1:0][2:0] pkt_fan_q;
  copies_t                                 owed_q;
  copies_t                                 owed_in;
  copies_t                                 owed_out;
  copies_t                                 mc_slack_q;
  copies_t                                 mc_slack;
  copies_t                                 mc_freed;
  copies_t                                 mc_freed_q;
  copies_t                                 mc_sent;
  logic                                    p_copies_dup;
  logic                                    p_copies_lost;
  logic                                    p_mc_release;

  always_comb begin
    owed_in  = '0;
    owed_out = '0;
    mc_freed = '0;
    mc_sent  = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (in_flit_i[port].valid) begin
        owed_in += copies_t'(in_flit_i[port].head ? in_fan[port]
                                                  : pkt_fan_q[port][in_flit_i[port].vc]);
      end
      if (in_credit_o[port].valid && McMask[in_credit_o[port].vc]) begin
        mc_freed += copies_t'(pkt_fan_q[port][in_credit_o[port].vc]);
      end
      if (out_flit_o[port].valid) begin
        owed_out += copies_t'(1);
        if (out_mcast[port]) mc_sent += copies_t'(1);
      end
    end
  end

  // A multicast credit at cycle t follows the last branch read at t - 1,
  // whose flit is in the output register at t + 1. Every copy of a freed flit
  // must have left by then.
  assign mc_slack = mc_slack_q + mc_sent - mc_freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_fan_q  <= '0;
      owed_q     <= '0;
      mc_slack_q <= '0;
      mc_freed_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (in_flit_i[port].valid && in_flit_i[port].head && 32'(in_flit_i[port].vc) < NumVcs) begin
          pkt_fan_q[port][in_flit_i[port].vc] <= in_fan[port];
        end
      end
      owed_q     <= owed_q + owed_in - owed_out;
      mc_slack_q <= mc_slack;
      mc_freed_q <= mc_freed;
    end
  end

  assign p_copies_dup  = owed_q >= owed_out;
  assign p_copies_lost = !drained || owed_q == '0;
  assign p_mc_release  = mc_slack >= 0;

  // --------------------------------------------------------------------------
  // Followed packets
  // --------------------------------------------------------------------------

  // Follower 0 takes the marked packet and knows its flits by the mark and
  // index, under any load. Follower 1 takes a packet whose header enters an
  // idle router alone and follows it until another header enters, so every
  // output flit in that time is one of its copies. It needs no mark and also
  // runs in simulation.
  localparam int unsigned Followers = 2;

  logic   [ Followers-1:0] fol_start;
  logic   [ Followers-1:0] fol_abandon;
  logic   [WnPortBits-1:0] fol_start_port[Followers];
  ports_t [ Followers-1:0] fol_ours;
  logic   [ Followers-1:0] fol_busy_q;
  logic   [ Followers-1:0] p_fol_order;
  logic   [ Followers-1:0] p_fol_release;
  logic   [ Followers-1:0] p_fol_bound;
  logic   [ Followers-1:0] p_fol_lost;
  logic   [ Followers-1:0] fol_mc_done;
  logic   [ Followers-1:0] fol_mc_ahead;
  logic                    lone_header;
  logic   [WnPortBits-1:0] lone_port;
  logic   [           2:0] headers_in;

  always_comb begin
    headers_in = '0;
    lone_port  = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (in_flit_i[port].valid && in_flit_i[port].head) begin
        headers_in += 3'd1;
        lone_port = WnPortBits'(port);
      end
    end
  end

  assign lone_header    = router_idle && headers_in == 3'd1;
  assign mark_busy      = fol_busy_q[0];

  assign fol_start[0]   = |mark_start;
  assign fol_abandon[0] = 1'b0;
  assign fol_start[1]   = lone_header && !fol_busy_q[1];
  assign fol_abandon[1] = fol_busy_q[1] && headers_in != '0;

  always_comb begin
    fol_start_port[0] = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (mark_start[port]) fol_start_port[0] = WnPortBits'(port);
    end
    fol_start_port[1] = lone_port;
    for (int port = 0; port < NumPorts; port++) begin
      fol_ours[0][port] = Track && out_flit_o[port].valid && out_flit_o[port].data[MarkBit];
      fol_ours[1][port] = fol_busy_q[1] && out_flit_o[port].valid;
    end
  end

  time_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  for (genvar fol = 0; fol < Followers; fol++) begin : g_fol
    localparam bit Marked = fol == 0;

    logic                                   busy_q;
    logic    [WnPortBits-1:0]               port_q;
    logic    [  WnVcBits-1:0]               vc_q;
    len_t                                   len_q;
    ports_t                                 set_q;
    logic                                   mcast_q;
    len_t                                   entered_q;
    count_t                                 freed_q;
    len_t    [  NumPorts-1:0]               sent_q;
    logic    [  NumPorts-1:0][WnVcBits-1:0] out_vc_q;
    time_t   [    MaxLen-1:0]               stamp_q;
    ports_t                                 order_ok;
    ports_t                                 wait_ok;
    len_t                                   uni_sent;
    logic                                   uni_wait_ok;
    ports_t                                 done;
    logic                                   all_done;
    logic                                   any_started;
    flit_t                                  start_flit;
    wn_hdr_t                                start_hdr;
    flit_t                                  in_flit;
    logic                                   in_ours;
    logic                                   credit_ours;

    assign start_flit = in_flit_i[fol_start_port[fol]];
    assign start_hdr = hdr_of(start_flit.data[WnHdrBits-1:0]);
    assign in_flit = in_flit_i[port_q];
    assign in_ours    = busy_q && in_flit.valid && !in_flit.head && in_flit.vc == vc_q &&
                        32'(entered_q) < 32'(len_q);
    assign credit_ours = busy_q && mcast_q && in_credit_o[port_q].valid &&
                         in_credit_o[port_q].vc == vc_q;

    always_comb begin
      any_started = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        if (sent_q[port] != '0) any_started = 1'b1;
      end
      for (int port = 0; port < NumPorts; port++) begin
        logic ours;
        ours = fol_ours[fol][port];
        done[port] = !set_q[port] || (sent_q[port] + len_t'(ours) == len_q);
        order_ok[port] = !ours ||
            (busy_q && set_q[port] && sent_q[port] < len_q &&
             out_flit_o[port].head == (sent_q[port] == '0) &&
             out_flit_o[port].tail == (sent_q[port] + 1'b1 == len_q) &&
             (sent_q[port] == '0 || out_flit_o[port].vc == out_vc_q[port]) &&
             (!Marked || out_flit_o[port].data[IndexLsb+:4] == 4'(sent_q[port])) &&
             (mcast_q || sent_q[port] != '0 || !any_started));
        // The oldest flit not yet sent on this output has waited at most
        // HopBound cycles since it entered.
        wait_ok[port] = !busy_q || !mcast_q || !set_q[port] || sent_q[port] >= entered_q ||
                        now_q - stamp_q[sent_q[port]] <= time_t'(HopBound);
      end
      // A unicast packet is sent on one output only
      uni_sent = '0;
      for (int port = 0; port < NumPorts; port++) uni_sent |= sent_q[port];
      uni_wait_ok = !busy_q || mcast_q || uni_sent >= entered_q ||
                    now_q - stamp_q[uni_sent] <= time_t'(HopBound);
      if (!mcast_q) begin
        // A unicast packet takes the first output it appears on
        all_done = 1'b0;
        for (int port = 0; port < NumPorts; port++) begin
          if (set_q[port] && (sent_q[port] != '0 || fol_ours[fol][port]) &&
              sent_q[port] + len_t'(fol_ours[fol][port]) == len_q)
            all_done = 1'b1;
        end
      end else begin
        all_done = &done;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q    <= 1'b0;
        port_q    <= '0;
        vc_q      <= '0;
        len_q     <= '0;
        set_q     <= '0;
        mcast_q   <= 1'b0;
        entered_q <= '0;
        freed_q   <= '0;
        sent_q    <= '0;
        out_vc_q  <= '0;
        stamp_q   <= '0;
      end else begin
        if (busy_q) begin
          for (int port = 0; port < NumPorts; port++) begin
            if (fol_ours[fol][port]) begin
              sent_q[port] <= sent_q[port] + 1'b1;
              if (sent_q[port] == '0) out_vc_q[port] <= out_flit_o[port].vc;
            end
          end
          if (in_ours) begin
            entered_q          <= entered_q + 1'b1;
            stamp_q[entered_q] <= now_q;
          end
          if (credit_ours) freed_q <= freed_q + 1'b1;
          if (all_done || fol_abandon[fol]) busy_q <= 1'b0;
        end
        // A partial waits for the reduction engine's one-packet buffer, whose
        // drain the bound does not cover, so partials are not followed
        if (fol_start[fol] && start_hdr.ptype != WnPktRedPartial &&
            !(busy_q && !all_done && !fol_abandon[fol])) begin
          busy_q <= 1'b1;
          port_q <= fol_start_port[fol];
          vc_q <= start_flit.vc;
          len_q <= start_hdr.len;
          mcast_q <= ptype_mcast(start_hdr.ptype);
          set_q <= ptype_mcast(
              start_hdr.ptype
          ) ? start_hdr.route.cand : start_hdr.route.cand | ports_t'(1 << start_hdr.route.esc_port);
          entered_q <= len_t'(1);
          stamp_q[0] <= now_q;
          freed_q <= '0;
          sent_q <= '0;
        end
      end
    end

    assign fol_busy_q[fol] = busy_q;
    assign fol_mc_done[fol] = busy_q && mcast_q && $countones(set_q) >= 2 && all_done;
    assign fol_mc_ahead[fol] = busy_q && mcast_q && freed_q != '0 &&
                               (sent_q & set_q) != '0 && !all_done;
    assign p_fol_order[fol] = &order_ok;
    assign p_fol_bound[fol] = &wait_ok && uni_wait_ok;
    assign p_fol_lost[fol] = !(busy_q && entered_q == len_q && drained);

    // A branch reads a flit no later than its credit, and the read reaches the
    // output one cycle after the credit.
    always_comb begin
      p_fol_release[fol] = 1'b1;
      for (int port = 0; port < NumPorts; port++) begin
        if (busy_q && mcast_q && set_q[port] &&
            32'(freed_q) > 32'(sent_q[port]) + 32'(fol_ours[fol][port]))
          p_fol_release[fol] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment constraints
  // --------------------------------------------------------------------------

`ifdef FORMAL
  // Ports driven by another router are checked, not assumed
  always_comb begin
    assume (env_coord);
    assume (&(env_in | ~AssumeIn));
    assume (&(env_out | ~AssumeOut));
    // Traffic of lone packets only: a header enters only alone into an idle
    // router, after the lone packet before it has left.
    if (LoneOnly) assume (headers_in == '0 || (lone_header && !fol_busy_q[1]));
    if (rst_ni) begin
      f_env_in : assert (&(env_in | AssumeIn));
      f_env_out : assert (&(env_out | AssumeOut));
    end
  end
`else
  // Idle ports during reset are assumed in the proof only, because a
  // testbench may start from a random register state before its reset.
  a_env_coord :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_coord);
  a_env_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &env_in);
  a_env_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &env_out);
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_out_credits : assert (&p_out_credits);
      f_in_credits : assert (&p_in_credits);
      f_in_credit_vc : assert (&p_in_credit_vc);
      f_up_left : assert (&p_up_left);
      f_out_frame : assert (&p_out_frame);
      f_out_route : assert (&p_out_route);
      f_copies_dup : assert (p_copies_dup);
      f_copies_lost : assert (p_copies_lost);
      f_mc_release : assert (p_mc_release);
      f_mark_order : assert (p_fol_order[0]);
      f_mark_release : assert (p_fol_release[0]);
      f_mark_lost : assert (p_fol_lost[0]);
      f_lone_order : assert (p_fol_order[1]);
      f_lone_release : assert (p_fol_release[1]);
      f_lone_bound : assert (p_fol_bound[1]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_mark_mcast : cover (fol_mc_done[0]);
      c_mark_freed : cover (fol_mc_ahead[0]);
      c_lone_mcast : cover (fol_mc_done[1]);
      c_mc_reuse : cover (mc_reuse);
    end
  end
`else
  // Each vector holds the rule of every port, and each vector bit is true
  // where its flit or credit is absent
  a_out_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_out_credits);
  a_in_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_in_credits);
  a_in_credit_vc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_in_credit_vc);
  a_out_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_out_frame);
  a_out_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_out_route);
  a_up_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_up_left);
  a_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_copies_dup && p_copies_lost);
  a_mc_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_release);
  if (Track) begin : g_mark
    a_mark :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     p_fol_order[0] && p_fol_release[0] && p_fol_lost[0]);
  end
  a_lone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fol_busy_q[1] |-> p_fol_order[1] && p_fol_release[1] && p_fol_bound[1]);
`endif

endmodule
