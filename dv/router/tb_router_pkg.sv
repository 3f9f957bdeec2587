// ============================================================================
// tb_router_pkg.sv : router testbench packet database and reference
// ============================================================================

package tb_router_pkg;

  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------

  localparam int unsigned TbMaxBfm = WnMaxTiles * WnNumPorts;
  localparam int unsigned TbMaxErrors = 20;

  // --------------------------------------------------------------------------
  // Packet database
  // --------------------------------------------------------------------------

  typedef struct {
    int unsigned            src_x;
    int unsigned            src_y;
    int unsigned            dst_x;
    int unsigned            dst_y;
    int unsigned            len;
    bit                     qos;
    wn_pkt_type_e           ptype;
    int                     vc_hint;
    int                     hold_at;
    bit                     hold;
    int unsigned            hops;
    int unsigned            escape_hops;
    longint                 t_head_in;
    longint                 t_tail_in;
    longint                 t_head_out;
    longint                 t_tail_out;
    int                     out_port;
    bit                     started;
    bit                     delivered;
    bit                     lost;
    // Multicast: hand-made route and the progress of each branch
    bit                     mcast;
    wn_route_t              mc_route;
    bit [4:0]               branch_started;
    bit [4:0]               branch_done;
    // Multicast in a torus: copy header, destination tiles and tree links
    wn_mc_t                 mc;
    logic [WnMcMapBits-1:0] mc_map;
    bit [WnMaxTiles-1:0]    mc_dests;
    bit [WnMaxTiles-1:0]    mc_ejected;
    bit [WnMaxTiles-1:0]    mc_finished;
    int unsigned            mc_links;
  } pkt_t;

  pkt_t db[int unsigned];

  // Flit times at the router under test, kept while trace_flits is set
  typedef struct {
    longint      cycle;
    int unsigned id;
    int unsigned idx;
  } flit_time_t;

  bit trace_flits = 1'b0;
  flit_time_t flit_in_log[$];
  flit_time_t flit_out_log[$];
  int unsigned next_id = 1;
  int unsigned outstanding = 0;
  int unsigned delivered_count = 0;

  // Injection queues and knobs, one slot per BFM index
  int unsigned inj_q[TbMaxBfm][$];
  int unsigned send_pct[TbMaxBfm];
  int unsigned max_active[TbMaxBfm];
  bit paused[TbMaxBfm];
  int unsigned drain_pct[TbMaxBfm];
  int unsigned drain_period[TbMaxBfm];

  // Run state
  longint cycle = 0;
  longint last_progress = 0;
  int unsigned errors = 0;
  bit single_mode = 1'b0;
  bit verbose = 1'b0;

  // Statistics from the link monitors
  int unsigned esc_flits_plus = 0;
  int unsigned esc_flits_minus = 0;
  int unsigned esc_vc1_minus = 0;
  int unsigned adaptive_heads = 0;
  int unsigned escape_heads = 0;

  // Reduction traffic: the share of unicast packets sent as partials and of
  // multicast copies sent as results (zero keeps the random sequence of the
  // other tests), and what the monitors and the ejection models saw of them
  int unsigned partial_pct = 0;
  int unsigned result_pct = 0;
  int unsigned red_vc1_heads = 0;
  int unsigned red_vc0_heads = 0;
  int unsigned red_interleaved = 0;
  int unsigned red_peak = 0;
  int unsigned result_heads = 0;
  // The reduction engine model takes no flit off local VC 1 while set
  bit red_hold = 1'b0;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------

  function automatic void tb_error(input string msg);
    errors++;
    if (errors <= TbMaxErrors) $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors == TbMaxErrors) $display("ERROR further errors suppressed");
  endfunction

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  // Own generator so that every simulator draws the same sequence
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hD1B5_4A32_D192_ED03);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd_below(input int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return rnd_below(100) < pct;
  endfunction

  // --------------------------------------------------------------------------
  // Flit contents
  // --------------------------------------------------------------------------

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [511:0] data_pattern(input int unsigned id, input int unsigned idx);
    logic [511:0] data;
    for (int unsigned word = 0; word < 8; word++) begin
      data[word*64+:64] = mix64({id, idx[15:0], word[15:0]});
    end
    return data;
  endfunction

  function automatic logic [63:0] be_pattern(input int unsigned id, input int unsigned idx);
    return mix64({~id, 16'hBE00 | idx[7:0], 16'h5A5A});
  endfunction

  // --------------------------------------------------------------------------
  // Torus geometry
  // --------------------------------------------------------------------------

  function automatic int unsigned offset(input int unsigned cur, input int unsigned dst,
                                         input int unsigned size);
    return (dst + size - cur) % size;
  endfunction

  function automatic int unsigned ring_distance(input int unsigned cur, input int unsigned dst,
                                                input int unsigned size);
    int unsigned off;
    off = offset(cur, dst, size);
    return (off <= size - off) ? off : size - off;
  endfunction

  function automatic int unsigned min_hops(input wn_cfg_t cfg, input int unsigned sx,
                                           input int unsigned sy, input int unsigned dx,
                                           input int unsigned dy);
    return ring_distance(sx, dx, cfg.num_x) + ring_distance(sy, dy, cfg.num_y);
  endfunction

  function automatic int unsigned opposite(input int unsigned port);
    case (port)
      WnPortEast:  return WnPortWest;
      WnPortWest:  return WnPortEast;
      WnPortNorth: return WnPortSouth;
      WnPortSouth: return WnPortNorth;
      default:     return WnPortLocal;
    endcase
  endfunction

  function automatic int unsigned next_x(input wn_cfg_t cfg, input int unsigned x,
                                         input int unsigned port);
    case (port)
      WnPortEast: return (x + 1) % cfg.num_x;
      WnPortWest: return (x + cfg.num_x - 1) % cfg.num_x;
      default:    return x;
    endcase
  endfunction

  function automatic int unsigned next_y(input wn_cfg_t cfg, input int unsigned y,
                                         input int unsigned port);
    case (port)
      WnPortNorth: return (y + 1) % cfg.num_y;
      WnPortSouth: return (y + cfg.num_y - 1) % cfg.num_y;
      default:     return y;
    endcase
  endfunction

  function automatic bit port_exists(input wn_cfg_t cfg, input int unsigned port);
    case (port)
      WnPortEast, WnPortWest:   return cfg.num_x > 1;
      WnPortNorth, WnPortSouth: return cfg.num_y > 1;
      default:                  return 1'b1;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Reference lookahead route
  // --------------------------------------------------------------------------

  // Productive outputs, dimension-order escape output (Y first, plus on a
  // tie) and its dateline VC, for the router at (cx, cy)
  function automatic wn_route_t ref_route(input wn_cfg_t cfg, input int unsigned cx,
                                          input int unsigned cy, input int unsigned dx,
                                          input int unsigned dy);
    wn_route_t   route;
    int unsigned off_x;
    int unsigned off_y;
    route = '0;
    off_x = offset(cx, dx, cfg.num_x);
    off_y = offset(cy, dy, cfg.num_y);

    if (off_x == 0 && off_y == 0) begin
      route.cand[WnPortLocal] = 1'b1;
      route.esc_port          = WnPortLocal;
      route.esc_vc            = 1'b0;
      return route;
    end

    if (off_x != 0) begin
      if (2 * off_x <= cfg.num_x) route.cand[WnPortEast] = 1'b1;
      if (2 * off_x >= cfg.num_x) route.cand[WnPortWest] = 1'b1;
    end
    if (off_y != 0) begin
      if (2 * off_y <= cfg.num_y) route.cand[WnPortNorth] = 1'b1;
      if (2 * off_y >= cfg.num_y) route.cand[WnPortSouth] = 1'b1;
    end

    if (off_y != 0) begin
      if (2 * off_y <= cfg.num_y) begin
        route.esc_port = WnPortNorth;
        route.esc_vc   = cy > dy;
      end else begin
        route.esc_port = WnPortSouth;
        route.esc_vc   = cy < dy;
      end
    end else begin
      if (2 * off_x <= cfg.num_x) begin
        route.esc_port = WnPortEast;
        route.esc_vc   = cx > dx;
      end else begin
        route.esc_port = WnPortWest;
        route.esc_vc   = cx < dx;
      end
    end
    return route;
  endfunction

  // --------------------------------------------------------------------------
  // Headers
  // --------------------------------------------------------------------------

  function automatic wn_hdr_t make_hdr(input int unsigned id, input wn_route_t route);
    wn_hdr_t        hdr;
    logic    [63:0] salt;
    salt           = mix64({32'hC0DE_0000, id});
    hdr            = '0;
    hdr.ptype      = db[id].ptype;
    hdr.dst_x      = WnCoordBits'(db[id].dst_x);
    hdr.dst_y      = WnCoordBits'(db[id].dst_y);
    hdr.src_x      = WnCoordBits'(db[id].src_x);
    hdr.src_y      = WnCoordBits'(db[id].src_y);
    hdr.tag        = wn_tag_t'(id[7:0]);
    hdr.qos_high   = db[id].qos;
    hdr.len        = WnLenBits'(db[id].len);
    hdr.resp_count = 1;
    hdr.last       = salt[0];
    hdr.addr       = id;
    hdr.beats      = salt[15:8];
    hdr.size       = salt[18:16];
    hdr.burst      = WnBurstIncr;
    hdr.bytes      = salt[28:20];
    hdr.prot       = salt[34:32];
    hdr.resp       = wn_resp_e'(salt[37:36]);
    hdr.route      = route;
    return hdr;
  endfunction

  // --------------------------------------------------------------------------
  // Packet creation
  // --------------------------------------------------------------------------

  function automatic int unsigned new_packet(input int unsigned sx, input int unsigned sy,
                                             input int unsigned dx, input int unsigned dy,
                                             input int unsigned len, input bit qos);
    pkt_t         pkt;
    int unsigned  id;
    wn_pkt_type_e types[4] = '{WnPktReadReq, WnPktWriteReq, WnPktReadResp, WnPktWriteAck};
    id                 = next_id++;
    pkt.src_x          = sx;
    pkt.src_y          = sy;
    pkt.dst_x          = dx;
    pkt.dst_y          = dy;
    pkt.len            = len;
    pkt.qos            = qos;
    pkt.ptype          = types[rnd_below(4)];
    if (partial_pct != 0 && chance(partial_pct)) pkt.ptype = WnPktRedPartial;
    pkt.vc_hint        = -1;
    pkt.hold_at        = -1;
    pkt.hold           = 1'b0;
    pkt.hops           = 0;
    pkt.escape_hops    = 0;
    pkt.t_head_in      = -1;
    pkt.t_tail_in      = -1;
    pkt.t_head_out     = -1;
    pkt.t_tail_out     = -1;
    pkt.out_port       = -1;
    pkt.started        = 1'b0;
    pkt.delivered      = 1'b0;
    pkt.lost           = 1'b0;
    pkt.mcast          = 1'b0;
    pkt.mc_route       = '0;
    pkt.branch_started = '0;
    pkt.branch_done    = '0;
    pkt.mc             = '0;
    pkt.mc_map         = '0;
    pkt.mc_dests       = '0;
    pkt.mc_ejected     = '0;
    pkt.mc_finished    = '0;
    pkt.mc_links       = 0;
    db[id]             = pkt;
    outstanding++;
    return id;
  endfunction

  // Type of a multicast copy: a result travels as a multicast write
  function automatic wn_pkt_type_e mc_ptype();
    return (result_pct != 0 && chance(result_pct)) ? WnPktRedResult : WnPktMcastWrite;
  endfunction

  // Multicast copy into one router with its branches given by route.cand
  function automatic int unsigned new_mc_packet(input int unsigned sx, input int unsigned sy,
                                                input wn_route_t route, input int unsigned len,
                                                input bit qos);
    int unsigned id;
    id              = new_packet(sx, sy, sx, sy, len, qos);
    db[id].ptype    = mc_ptype();
    db[id].mcast    = 1'b1;
    db[id].mc_route = route;
    return id;
  endfunction

  function automatic void inject(input int unsigned bfm, input int unsigned id);
    inj_q[bfm].push_back(id);
  endfunction

  function automatic void reset_knobs();
    for (int unsigned i = 0; i < TbMaxBfm; i++) begin
      send_pct[i]     = 100;
      max_active[i]   = 2;
      paused[i]       = 1'b0;
      drain_pct[i]    = 100;
      drain_period[i] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard events
  // --------------------------------------------------------------------------

  function automatic bit known(input int unsigned id, input string where);
    if (!db.exists(id)) begin
      tb_error($sformatf("%s: header of unknown packet %0d", where, id));
      return 1'b0;
    end
    if (db[id].lost) begin
      tb_error($sformatf("%s: packet %0d from before the reset", where, id));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // A reset drops every packet in flight and every queued one
  function automatic void drop_all();
    foreach (db[id]) begin
      if (!db[id].delivered && !db[id].lost) begin
        db[id].lost = 1'b1;
        outstanding--;
      end
    end
    for (int unsigned i = 0; i < TbMaxBfm; i++) inj_q[i].delete();
  endfunction

  // Header leaves router (x, y) through a link port
  function automatic void link_head(input wn_cfg_t cfg, input int unsigned id, input int unsigned x,
                                    input int unsigned y, input int unsigned port,
                                    input int unsigned vc, input wn_route_t route);
    wn_route_t   here;
    wn_route_t   ahead;
    int unsigned nx;
    int unsigned ny;
    int unsigned esc_base;
    string       where;
    where = $sformatf("router (%0d,%0d) port %0d packet %0d", x, y, port, id);
    if (!known(id, where)) return;
    if (db[id].delivered) tb_error({where, ": packet already delivered"});

    here = ref_route(cfg, x, y, db[id].dst_x, db[id].dst_y);
    if (!here.cand[port]) begin
      tb_error($sformatf("%s: port is not productive (candidates %b)", where, here.cand));
    end

    esc_base = cfg.vc_adaptive;
    if (vc >= num_vcs(cfg)) begin
      tb_error($sformatf("%s: VC %0d out of range", where, vc));
    end else if (vc >= esc_base + 2 * cfg.vc_escape) begin
      tb_error($sformatf("%s: unicast packet on multicast VC %0d", where, vc));
    end else if (vc >= esc_base) begin
      escape_heads++;
      db[id].escape_hops++;
      if (port != int'(here.esc_port)) begin
        tb_error($sformatf(
                 "%s: escape VC %0d on port %0d, dimension order gives %0d",
                 where,
                 vc,
                 port,
                 here.esc_port
                 ));
      end
      if (((vc - esc_base) % 2) != here.esc_vc) begin
        tb_error($sformatf(
                 "%s: escape VC %0d, dateline rule gives VC%0d of the pair", where, vc, here.esc_vc
                 ));
      end
    end else begin
      adaptive_heads++;
    end

    // Lookahead for the neighbour
    nx    = next_x(cfg, x, port);
    ny    = next_y(cfg, y, port);
    ahead = ref_route(cfg, nx, ny, db[id].dst_x, db[id].dst_y);
    if (route != ahead) begin
      tb_error($sformatf("%s: lookahead %h, expected %h for (%0d,%0d)", where, route, ahead, nx, ny
               ));
    end

    db[id].hops++;
    if (single_mode) begin
      if (db[id].started) tb_error({where, ": packet left the router twice"});
      db[id].started    = 1'b1;
      db[id].out_port   = port;
      db[id].t_head_out = cycle;
    end
  endfunction

  // Header of a multicast branch leaves router (x, y) on port
  int unsigned mc_branch_heads = 0;

  function automatic void mc_head(input wn_cfg_t cfg, input int unsigned id, input int unsigned x,
                                  input int unsigned y, input int unsigned port,
                                  input int unsigned vc);
    string       where;
    int unsigned mc_base;
    where = $sformatf("router (%0d,%0d) port %0d multicast packet %0d", x, y, port, id);
    if (!known(id, where)) return;
    if (!db[id].mc_route.cand[port]) begin
      tb_error($sformatf("%s: not a branch (branches %b)", where, db[id].mc_route.cand));
    end
    if (db[id].branch_started[port]) tb_error({where, ": second copy on the branch"});
    mc_base = cfg.vc_adaptive + 2 * cfg.vc_escape;
    if (port != WnPortLocal) begin
      if (vc < mc_base || vc >= num_vcs(cfg)) begin
        tb_error($sformatf("%s: VC %0d is not a multicast VC", where, vc));
      end else if ((vc - mc_base) % 2 != db[id].mc_route.mc_vc[port]) begin
        tb_error($sformatf(
                 "%s: VC %0d, route gives parity %0d", where, vc, db[id].mc_route.mc_vc[port]));
      end
    end
    db[id].branch_started[port] = 1'b1;
    mc_branch_heads++;
    if (!db[id].started) begin
      db[id].started    = 1'b1;
      db[id].t_head_out = cycle;
    end
  endfunction

  function automatic void mc_tail(input int unsigned id, input int unsigned port);
    if (!db.exists(id) || db[id].lost) return;
    if (db[id].branch_done[port])
      tb_error($sformatf("packet %0d branch %0d ended twice", id, port));
    db[id].branch_done[port] = 1'b1;
    if (db[id].branch_done == db[id].mc_route.cand) finish_packet(id, port);
  endfunction

  // Multicast copy in a torus: a link header, and the header and tail at an
  // ejection port
  function automatic void mc_link_head(input wn_cfg_t cfg, input int unsigned id,
                                       input int unsigned x, input int unsigned y,
                                       input int unsigned port, input int unsigned vc);
    string where;
    where = $sformatf("router (%0d,%0d) port %0d multicast packet %0d", x, y, port, id);
    if (!known(id, where)) return;
    if (vc < cfg.vc_adaptive + 2 * cfg.vc_escape || vc >= num_vcs(cfg)) begin
      tb_error($sformatf("%s: VC %0d is not a multicast VC", where, vc));
    end
    db[id].hops++;
    mc_branch_heads++;
  endfunction

  function automatic void mc_eject_head(input wn_cfg_t cfg, input int unsigned id,
                                        input int unsigned x, input int unsigned y);
    string       where;
    int unsigned tile;
    where = $sformatf("ejection (%0d,%0d) multicast packet %0d", x, y, id);
    if (!known(id, where)) return;
    tile = y * cfg.num_x + x;
    if (!db[id].mc_dests[tile]) tb_error({where, ": tile not in the set"});
    if (db[id].mc_ejected[tile]) tb_error({where, ": second copy"});
    db[id].mc_ejected[tile] = 1'b1;
    if (!db[id].started) begin
      db[id].started    = 1'b1;
      db[id].t_head_out = cycle;
    end
  endfunction

  function automatic void mc_eject_tail(input wn_cfg_t cfg, input int unsigned id,
                                        input int unsigned x, input int unsigned y);
    int unsigned tile;
    if (!db.exists(id) || db[id].lost) return;
    tile                     = y * cfg.num_x + x;
    db[id].mc_finished[tile] = 1'b1;
    if (db[id].mc_finished == db[id].mc_dests) begin
      if (db[id].hops != db[id].mc_links) begin
        tb_error($sformatf(
                 "multicast packet %0d from (%0d,%0d) crossed %0d links, its tree has %0d",
                 id,
                 db[id].src_x,
                 db[id].src_y,
                 db[id].hops,
                 db[id].mc_links
                 ));
      end
      finish_packet(id, WnPortLocal);
    end
  endfunction

  // Escape statistics, counted per flit
  function automatic void link_flit(input wn_cfg_t cfg, input int unsigned port,
                                    input int unsigned vc);
    if (vc >= cfg.vc_adaptive && vc < cfg.vc_adaptive + 2 * cfg.vc_escape) begin
      if (port == WnPortEast || port == WnPortNorth) esc_flits_plus++;
      else begin
        esc_flits_minus++;
        if ((vc - cfg.vc_adaptive) % 2 == 1) esc_vc1_minus++;
      end
    end
  endfunction

  function automatic void link_tail(input int unsigned id, input int unsigned port);
    if (!db.exists(id) || db[id].lost) return;
    if (single_mode) finish_packet(id, port);
  endfunction

  // Header leaves router (x, y) through the local port
  function automatic void eject_head(input int unsigned id, input int unsigned x,
                                     input int unsigned y);
    string where;
    where = $sformatf("ejection (%0d,%0d) packet %0d", x, y, id);
    if (!known(id, where)) return;
    if (db[id].dst_x != x || db[id].dst_y != y) begin
      tb_error($sformatf("%s: destination is (%0d,%0d)", where, db[id].dst_x, db[id].dst_y));
    end
    if (db[id].started) tb_error({where, ": second copy"});
    db[id].started    = 1'b1;
    db[id].out_port   = WnPortLocal;
    db[id].t_head_out = cycle;
  endfunction

  function automatic void eject_tail(input wn_cfg_t cfg, input int unsigned id);
    int unsigned expect_hops;
    if (!db.exists(id) || db[id].lost) return;
    if (!single_mode) begin
      expect_hops = min_hops(cfg, db[id].src_x, db[id].src_y, db[id].dst_x, db[id].dst_y);
      if (db[id].hops != expect_hops) begin
        tb_error($sformatf(
                 "packet %0d (%0d,%0d)->(%0d,%0d) crossed %0d links, minimal is %0d",
                 id,
                 db[id].src_x,
                 db[id].src_y,
                 db[id].dst_x,
                 db[id].dst_y,
                 db[id].hops,
                 expect_hops
                 ));
      end
    end
    finish_packet(id, WnPortLocal);
  endfunction

  function automatic void finish_packet(input int unsigned id, input int unsigned port);
    if (db[id].delivered) begin
      tb_error($sformatf("packet %0d delivered twice (port %0d)", id, port));
      return;
    end
    db[id].delivered  = 1'b1;
    db[id].t_tail_out = cycle;
    outstanding--;
    delivered_count++;
    last_progress = cycle;
  endfunction

endpackage
