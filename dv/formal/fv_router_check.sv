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
    parameter bit Drain = 1'b0,
    parameter int unsigned Bound = 3
) (
    input logic                                                                clk_i,
    input logic                                                                rst_ni,
    input logic               [wn_pkg::WnCoordBits-1:0]                        my_x_i,
    input logic               [wn_pkg::WnCoordBits-1:0]                        my_y_i,
    input flit_t              [ wn_pkg::WnNumPorts-1:0]                        in_flit_i,
    input wn_pkg::wn_credit_t [ wn_pkg::WnNumPorts-1:0]                        in_credit_o,
    input flit_t              [ wn_pkg::WnNumPorts-1:0]                        out_flit_o,
    input wn_pkg::wn_credit_t [ wn_pkg::WnNumPorts-1:0]                        out_credit_i,
    input logic               [ wn_pkg::WnNumPorts-1:0][wn_pkg::WnCntBits-1:0] out_credits_o,
    input logic               [ wn_pkg::WnNumPorts-1:0][wn_pkg::WnCntBits-1:0] in_occupancy_o,
    input logic                                                                track_i
);

  import wn_pkg::*;

  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam int unsigned Depth = buf_depth(Cfg);
  localparam int unsigned EjectDepth = eject_depth(Cfg);
  localparam int unsigned NumPorts = WnNumPorts;

  typedef logic [WnCntBits-1:0] count_t;
  typedef logic [WnCoordBits-1:0] coord_t;

  // --------------------------------------------------------------------------
  // Minimal routing rules
  // --------------------------------------------------------------------------

  // Offset (dst - cur) mod size: plus below half, minus above, both at half
  function automatic logic dir_ok(input coord_t cur, input coord_t dst, input int unsigned size,
                                  input logic plus);
    int unsigned offset;
    offset = (32'(dst) + size - 32'(cur)) % size;
    if (offset == 0) return 1'b0;
    return plus ? 2 * offset <= size : 2 * offset >= size;
  endfunction

  function automatic logic [NumPorts-1:0] candidates(input coord_t x, input coord_t y,
                                                     input coord_t dst_x, input coord_t dst_y);
    logic [NumPorts-1:0] cand;
    cand              = '0;
    cand[WnPortLocal] = x == dst_x && y == dst_y;
    cand[WnPortEast]  = dir_ok(x, dst_x, Cfg.num_x, 1'b1);
    cand[WnPortWest]  = dir_ok(x, dst_x, Cfg.num_x, 1'b0);
    cand[WnPortNorth] = dir_ok(y, dst_y, Cfg.num_y, 1'b1);
    cand[WnPortSouth] = dir_ok(y, dst_y, Cfg.num_y, 1'b0);
    return cand;
  endfunction

  // Escape hop: Y before X, plus on a tie, dateline VC while the dateline is ahead
  function automatic wn_route_t route_of(input coord_t x, input coord_t y, input coord_t dst_x,
                                         input coord_t dst_y);
    wn_route_t                route;
    logic      [NumPorts-1:0] cand;
    cand           = candidates(x, y, dst_x, dst_y);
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
      WnPortEast:  return dir_ok(east, dst_x, Cfg.num_x, 1'b0);
      WnPortWest:  return dir_ok(west, dst_x, Cfg.num_x, 1'b1);
      WnPortNorth: return dir_ok(north, dst_y, Cfg.num_y, 1'b0);
      WnPortSouth: return dir_ok(south, dst_y, Cfg.num_y, 1'b1);
      default:     return 1'b1;
    endcase
  endfunction

  function automatic int unsigned out_vcs(input int unsigned port);
    return port == WnPortLocal ? 1 : NumVcs;
  endfunction

  function automatic int unsigned out_depth(input int unsigned port);
    return port == WnPortLocal ? EjectDepth : Depth;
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
  logic    [  NumPorts-1:0][NumVcs-1:0]                up_busy_q;
  logic    [  NumPorts-1:0][NumVcs-1:0][WnLenBits-1:0] up_left_q;
  count_t  [  NumPorts-1:0]                            up_credits_q;
  count_t  [  NumPorts-1:0]                            up_unsent;
  count_t  [  NumPorts-1:0][NumVcs-1:0]                in_vc_held_q;
  wn_hdr_t [  NumPorts-1:0]                            in_hdr;
  logic    [  NumPorts-1:0]                            env_in;

  // --------------------------------------------------------------------------
  // Tracked packet, input side
  // --------------------------------------------------------------------------

  // One packet at a time carries the mark bit, and each of its flits carries
  // its index. The lowest input port with a header starts it when track_i is
  // high and no tracked flit is left in the router.
  logic                                                track_busy_q;
  logic                                                track_in_q;
  logic    [WnPortBits-1:0]                            track_port_q;
  logic    [  WnVcBits-1:0]                            track_vc_q;
  logic    [ WnLenBits-1:0]                            track_len_q;
  logic    [           3:0]                            track_sent_q;
  logic    [  NumPorts-1:0]                            track_start;
  logic    [  NumPorts-1:0]                            mark_expect;
  logic    [  NumPorts-1:0][       3:0]                index_expect;

  // A draining environment follows a packet only through an idle router and
  // sends no other header until it has left, so the bound is the zero-load
  // latency of the pipeline.
  logic                                                router_idle;
  logic    [  NumPorts-1:0]                            port_idle;
  logic    [  NumPorts-1:0]                            port_full;

  for (genvar port = 0; port < NumPorts; port++) begin : g_idle
    assign port_full[port] = 32'(out_credits_o[port]) == out_depth(port);
    assign port_idle[port] = port_full[port] && in_occupancy_o[port] == '0 &&
                             !in_credit_o[port].valid && !out_flit_o[port].valid;
  end

  assign router_idle = &port_idle && !(|up_busy_q);

  always_comb begin
    track_start = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (Track && track_i && !track_busy_q && (!Drain || router_idle) && in_flit_i[port].valid &&
          in_flit_i[port].head) begin
        track_start       = '0;
        track_start[port] = 1'b1;
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      mark_expect[port]  = track_start[port] ||
                           (track_in_q && 32'(track_port_q) == port &&
                            in_flit_i[port].vc == track_vc_q && !in_flit_i[port].head);
      index_expect[port] = track_start[port] ? 4'd0 : track_sent_q;
    end
  end

  // --------------------------------------------------------------------------
  // Upstream model per input port
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < NumPorts; port++) begin : g_in
    flit_t     flit;
    logic      vc_ok;
    wn_route_t route_spec;
    logic      mcast;
    logic      arrival;
    logic      dst_ok;
    logic      route_ok;
    logic      len_ok;
    logic      type_ok;
    logic      frame_ok;
    logic      body_ok;
    logic      mark_ok;
    logic      drain_ok;
    logic      quiet_ok;
    logic      any_busy;

    assign flit         = in_flit_i[port];
    assign in_hdr[port] = hdr_of(flit.data[WnHdrBits-1:0]);
    assign vc_ok        = 32'(flit.vc) < NumVcs;

    always_comb begin
      up_unsent[port] = '0;
      any_busy        = 1'b0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        up_unsent[port] += count_t'(up_left_q[port][vc]);
        any_busy |= up_busy_q[port][vc];
      end
    end

    assign mcast = Cfg.vc_mcast != 0 && in_hdr[port].ptype == WnPktMcastWrite;
    assign route_spec = route_of(my_x_i, my_y_i, in_hdr[port].dst_x, in_hdr[port].dst_y);
    assign arrival = arrival_ok(port, my_x_i, my_y_i, in_hdr[port].dst_x, in_hdr[port].dst_y);
    assign dst_ok = 32'(in_hdr[port].dst_x) < Cfg.num_x && 32'(in_hdr[port].dst_y) < Cfg.num_y;
    assign route_ok = mcast || (in_hdr[port].route == route_spec && arrival);
    assign len_ok   = in_hdr[port].len != '0 && 32'(in_hdr[port].len) <= MaxLen &&
                      count_t'(in_hdr[port].len) <= up_credits_q[port] &&
                      flit.tail == (in_hdr[port].len == 1);
    assign type_ok  = mcast || in_hdr[port].ptype inside {WnPktReadReq, WnPktWriteReq,
                                                          WnPktReadResp, WnPktWriteAck};
    assign frame_ok = vc_ok && flit.head == !up_busy_q[port][flit.vc];
    assign body_ok  = flit.head ? dst_ok && route_ok && len_ok && type_ok
                                : flit.tail == (up_left_q[port][flit.vc] == 1);
    assign mark_ok  = !Track || (flit.data[MarkBit] == mark_expect[port] &&
                      (!mark_expect[port] || flit.data[IndexLsb+:4] == index_expect[port]));

    // A draining environment sends each packet without gaps on its link
    assign drain_ok = !Drain || !any_busy || (flit.valid && up_busy_q[port][flit.vc]);
    assign quiet_ok = !Drain || !(track_busy_q || |track_start) ||
                      !(flit.valid && flit.head && !track_start[port]);

    assign env_in[port] = rst_ni ? (!flit.valid || (frame_ok && body_ok && mark_ok)) &&
                                   drain_ok && quiet_ok : !flit.valid;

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
      track_in_q   <= 1'b0;
      track_port_q <= '0;
      track_vc_q   <= '0;
      track_len_q  <= '0;
      track_sent_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (track_start[port]) begin
          track_in_q   <= !in_flit_i[port].tail;
          track_port_q <= WnPortBits'(port);
          track_vc_q   <= in_flit_i[port].vc;
          track_len_q  <= in_hdr[port].len;
          track_sent_q <= 4'd1;
        end
      end
      if (track_in_q && in_flit_i[track_port_q].valid && !in_flit_i[track_port_q].head &&
          in_flit_i[track_port_q].vc == track_vc_q) begin
        track_sent_q <= track_sent_q + 1'b1;
        if (in_flit_i[track_port_q].tail) track_in_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Downstream model per output port
  // --------------------------------------------------------------------------

  count_t  [NumPorts-1:0][NumVcs-1:0]                dn_held_q;
  count_t  [NumPorts-1:0]                            dn_total;
  logic    [NumPorts-1:0][NumVcs-1:0]                out_busy_q;
  logic    [NumPorts-1:0][NumVcs-1:0][WnLenBits-1:0] out_left_q;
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

    flit_t                     flit;
    wn_credit_t                credit;
    logic       [NumPorts-1:0] out_cand;
    logic                      out_mcast;
    logic                      vc_ok;
    logic                      credit_ok;
    logic                      drain_ok;

    assign flit          = out_flit_o[port];
    assign credit        = out_credit_i[port];
    assign out_hdr[port] = hdr_of(flit.data[WnHdrBits-1:0]);
    assign out_mcast     = Cfg.vc_mcast != 0 && out_hdr[port].ptype == WnPktMcastWrite;
    assign vc_ok         = 32'(flit.vc) < PortVcs;

    always_comb begin
      dn_total[port] = '0;
      for (int vc = 0; vc < NumVcs; vc++) dn_total[port] += dn_held_q[port][vc];
    end

    assign credit_ok = !credit.valid ||
                       (32'(credit.vc) < PortVcs && dn_held_q[port][credit.vc] != '0);
    assign drain_ok = !Drain || dn_total[port] == '0 || credit.valid;
    assign env_out[port] = rst_ni ? credit_ok && drain_ok : !credit.valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dn_held_q[port]  <= '0;
        out_busy_q[port] <= '0;
        out_left_q[port] <= '0;
      end else begin
        for (int vc = 0; vc < NumVcs; vc++) begin
          dn_held_q[port][vc] <= dn_held_q[port][vc]
              + count_t'(flit.valid && 32'(flit.vc) == vc)
              - count_t'(credit.valid && 32'(credit.vc) == vc);
          if (flit.valid && 32'(flit.vc) == vc) begin
            out_busy_q[port][vc] <= !flit.tail;
            out_left_q[port][vc] <= flit.head ? out_hdr[port].len - 1'b1
                                              : out_left_q[port][vc] - 1'b1;
          end
        end
      end
    end

    // Checks on this port
    assign p_out_credits[port]  = !Used || count_t'(out_credits_o[port]) + count_t'(flit.valid)
                                  + dn_total[port] == PortDepth;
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
    assign p_out_route[port] = !(flit.valid && flit.head) || out_mcast || out_cand[port];
  end

  // --------------------------------------------------------------------------
  // Tracked packet, output side
  // --------------------------------------------------------------------------

  logic [  NumPorts-1:0] mark_out;
  logic                  track_out_q;
  logic [WnPortBits-1:0] track_oport_q;
  logic [  WnVcBits-1:0] track_ovc_q;
  logic [           3:0] track_next_q;
  logic [           7:0] track_age_q;
  logic                  p_track_once;
  logic                  p_track_order;
  logic                  p_track_bound;
  logic [  NumPorts-1:0] mark_ok;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      mark_out[port] = Track && out_flit_o[port].valid && out_flit_o[port].data[MarkBit];
      mark_ok[port]  = !mark_out[port] ||
                       (track_busy_q && out_flit_o[port].data[IndexLsb+:4] == track_next_q &&
                        out_flit_o[port].tail == (32'(track_next_q) + 1 == 32'(track_len_q)) &&
                        (track_out_q ? 32'(track_oport_q) == port &&
                                       out_flit_o[port].vc == track_ovc_q &&
                                       !out_flit_o[port].head
                                     : out_flit_o[port].head));
    end
  end

  assign p_track_once  = $countones(mark_out) <= 1;
  assign p_track_order = &mark_ok;
  assign p_track_bound = !track_busy_q || track_age_q <= 8'(Bound);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_busy_q  <= 1'b0;
      track_out_q   <= 1'b0;
      track_oport_q <= '0;
      track_ovc_q   <= '0;
      track_next_q  <= '0;
      track_age_q   <= '0;
    end else begin
      if (track_busy_q && track_age_q != '1) track_age_q <= track_age_q + 1'b1;
      if (|track_start) begin
        track_busy_q <= 1'b1;
        track_next_q <= '0;
        track_age_q  <= '0;
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (mark_out[port]) begin
          track_out_q   <= !out_flit_o[port].tail;
          track_oport_q <= WnPortBits'(port);
          track_ovc_q   <= out_flit_o[port].vc;
          track_next_q  <= track_next_q + 1'b1;
          if (out_flit_o[port].tail) track_busy_q <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment constraints
  // --------------------------------------------------------------------------

`ifdef FORMAL
  always_comb begin
    assume (env_coord);
    assume (&env_in);
    assume (&env_out);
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
      f_out_frame : assert (&p_out_frame);
      f_out_route : assert (&p_out_route);
      f_track_once : assert (p_track_once);
      f_track_order : assert (p_track_order);
      f_track_bound : assert (!Drain || p_track_bound);
    end
  end
`else
  for (genvar port = 0; port < NumPorts; port++) begin : g_sva
    a_out_credits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_t'(out_credits_o[port]) + count_t'(out_flit_o[port].valid) + dn_total[port]
        == count_t'(out_depth(
        port
    )));
    a_in_credits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) p_in_credits[port]);
    a_in_credit_vc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_credit_o[port].valid |-> p_in_credit_vc[port]);
    a_out_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_flit_o[port].valid |-> p_out_frame[port]);
    a_out_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_flit_o[port].valid && out_flit_o[port].head |-> p_out_route[port]);
    a_track_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mark_out[port] |-> mark_ok[port]);
  end
  a_track_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(mark_out) <= 1);
  if (Drain) begin : g_bound
    a_track_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) track_busy_q |-> p_track_bound);
  end
`endif

endmodule
