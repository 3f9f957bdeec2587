// ============================================================================
// tb_stall_monitor.sv : per-cycle stall causes of one request tile
// ============================================================================

module tb_stall_monitor
  import wn_pkg::*;
  import tb_dpi_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned Ports     = WnNumPorts,
    localparam int unsigned NumVcs    = num_vcs(Cfg),
    localparam int unsigned PortBits  = clog2_min1(Ports),
    localparam int unsigned VcIdxBits = clog2_min1(NumVcs),
    localparam int unsigned ClaimBits = 1 + WnVcBits + PortBits + VcIdxBits
) (
    input logic clk_noc_i,
    input logic clk_tile_i,
    input logic rst_noc_ni,
    input logic rst_tile_ni,
    input logic window_i,

    // Router input buffers and packet state
    input logic         [Ports-1:0][NumVcs-1:0]                          vc_ready_i,
    input logic         [Ports-1:0][NumVcs-1:0]                          vc_head_i,
    input wn_hdr_info_t [Ports-1:0][NumVcs-1:0]                          vc_info_i,
    input logic         [Ports-1:0][NumVcs-1:0][Ports-1:0]               vc_branch_i,
    input logic         [Ports-1:0][NumVcs-1:0][Ports-1:0]               vc_pick_i,
    input logic         [Ports-1:0][NumVcs-1:0][Ports-1:0]               held_i,
    input logic         [Ports-1:0][NumVcs-1:0][Ports-1:0][WnVcBits-1:0] out_vc_i,

    // Router allocators and output ports
    input logic [Ports-1:0][   NumVcs-1:0] cand_i,
    input logic [Ports-1:0][    Ports-1:0] want_i,
    input logic [Ports-1:0]                admit_i,
    input logic [Ports-1:0][    Ports-1:0] xfer_i,
    input logic [Ports-1:0][ClaimBits-1:0] claim_i,
    input logic [Ports-1:0][   NumVcs-1:0] can_max_i,
    input logic [Ports-1:0][   NumVcs-1:0] can_one_i,
    input logic [Ports-1:0][   NumVcs-1:0] busy_i,

    // Injection port
    input logic              inj_sent_i,
    input logic              inj_body_i,
    input logic              inj_body_valid_i,
    input logic              inj_stage_i,
    input logic [       1:0] inj_hdr_valid_i,
    input logic [       1:0] inj_fits_i,
    input logic [NumVcs-1:0] inj_busy_i,

    // Initiator write path
    input logic src_valid_i,
    input logic src_ready_i,
    input logic src_pending_i,
    input logic src_slot_ready_i,
    input logic src_hazard_i,
    input logic src_mcast_i,
    input logic src_later_copy_i,
    input logic src_mc_room_i
);

  typedef logic [WnVcBits-1:0] vc_t;
  typedef logic [NumVcs-1:0] vcs_t;

  localparam vcs_t McMask = vcs_t'(vc_mcast_mask(Cfg));

  // --------------------------------------------------------------------------
  // Places and causes, numbered as stall_count.cpp lists them
  // --------------------------------------------------------------------------

  localparam int WhereSource = 4;

  localparam int CauseSent = 0;
  localparam int CauseIdle = 1;
  localparam int CauseBusy = 2;
  localparam int CauseBusyTail = 3;
  localparam int CauseNoRoom = 4;
  localparam int CauseHeldOther = 5;
  localparam int CauseHeldWait = 6;
  localparam int CauseAdmitted = 7;
  localparam int CauseNotOffered = 8;
  localparam int CauseClaimed = 9;
  localparam int CauseOther = 10;
  localparam int CauseElsewhere = 11;
  localparam int CauseLostOutput = 12;
  localparam int CauseInjStage = 13;

  localparam int NoPort = -1;

  localparam int SrcTaken = 0;
  localparam int SrcEmpty = 1;
  localparam int SrcSlots = 2;
  localparam int SrcHazard = 3;
  localparam int SrcMcCredit = 4;
  localparam int SrcCrossing = 5;
  localparam int SrcOther = 6;

  // --------------------------------------------------------------------------
  // Downstream VCs a waiting header may take on one output
  // --------------------------------------------------------------------------

  function automatic vcs_t usable(input int i, input int v, input int o);
    wn_hdr_info_t info;
    vcs_t         vcs;

    info = vc_info_i[i][v];
    vcs  = '0;
    if (McMask[v]) begin
      if (!(vc_branch_i[i][v][o] && !held_i[i][v][o])) return vcs;
      if (o == int'(WnPortLocal)) begin
        vcs[0] = 1'b1;
      end else begin
        for (int p = 0; p < int'(Cfg.vc_mcast); p++) begin
          vcs[vc_mcast_id(Cfg, p, 0)+int'(info.route.mc_vc[o])] = 1'b1;
        end
      end
      return vcs;
    end

    if (!(vc_ready_i[i][v] && vc_head_i[i][v] && held_i[i][v] == '0)) return vcs;
    if (o == int'(WnPortLocal)) begin
      vcs[0] = info.route.cand[o] || info.route.esc_port == WnPortLocal;
      return vcs;
    end
    if (info.route.cand[o]) begin
      for (int a = 0; a < int'(Cfg.vc_adaptive); a++) vcs[a] = 1'b1;
    end
    if (info.route.esc_port == wn_port_e'(o)) begin
      for (int p = 0; p < int'(Cfg.vc_escape); p++) begin
        vcs[vc_escape_id(Cfg, p, 0)+int'(info.route.esc_vc)] = 1'b1;
      end
    end
    return vcs;
  endfunction

  function automatic logic claimed_by_other(input int o, input int i, input int v, input int w);
    logic [ClaimBits-1:0] claim;
    claim = claim_i[o];
    return claim[ClaimBits-1] && (claim[ClaimBits-2-:WnVcBits] == vc_t'(w)) &&
        !((claim[PortBits+VcIdxBits-1-:PortBits] == PortBits'(i)) &&
          (claim[VcIdxBits-1:0] == VcIdxBits'(v)));
  endfunction

  // --------------------------------------------------------------------------
  // Router outputs
  // --------------------------------------------------------------------------

  // Checked in this order: a flit granted, a packet holding a VC of the
  // output, then the waiting headers from the one nearest to leaving.
  function automatic int output_cause(input int o);
    vcs_t owned;
    logic held_ready;
    logic held_any;
    logic header_any;
    logic fits_cand_here;
    logic fits_cand;
    logic fits_any;
    logic free_no_room;
    logic room_claimed;
    logic busy_tail;

    if (|xfer_i[o]) return CauseSent;

    owned      = '0;
    held_ready = 1'b0;
    held_any   = 1'b0;
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (held_i[i][v][o]) begin
          owned[out_vc_i[i][v][o]] = 1'b1;
          held_any                 = 1'b1;
          if (McMask[v] ? vc_pick_i[i][v][o] : vc_ready_i[i][v]) held_ready = 1'b1;
        end
      end
    end
    if (held_ready) return CauseHeldOther;
    if (held_any) return CauseHeldWait;

    header_any     = 1'b0;
    fits_cand_here = 1'b0;
    fits_cand      = 1'b0;
    fits_any       = 1'b0;
    free_no_room   = 1'b0;
    room_claimed   = 1'b0;
    busy_tail      = 1'b0;
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        vcs_t vcs;
        logic one_flit;

        vcs      = usable(i, v, o);
        one_flit = (!McMask[v] || o == int'(WnPortLocal)) && vc_info_i[i][v].len == WnLenBits'(1);
        if (vcs == '0) continue;
        header_any = 1'b1;
        for (int w = 0; w < NumVcs; w++) begin
          if (vcs[w]) begin
            logic room;

            room = one_flit ? can_one_i[o][w] : can_max_i[o][w];
            if (room && claimed_by_other(o, i, v, w)) begin
              room_claimed = 1'b1;
            end else if (room) begin
              fits_any = 1'b1;
              if (cand_i[i][v]) fits_cand = 1'b1;
              if (cand_i[i][v] && want_i[i][o]) fits_cand_here = 1'b1;
            end else if (!busy_i[o][w]) begin
              free_no_room = 1'b1;
            end else if (!owned[w]) begin
              busy_tail = 1'b1;
            end
          end
        end
      end
    end

    if (!header_any) return CauseIdle;
    if (fits_any) begin
      if (admit_i[o]) return CauseAdmitted;
      if (fits_cand_here) return CauseLostOutput;
      if (fits_cand) return CauseElsewhere;
      return CauseNotOffered;
    end
    if (free_no_room) return CauseNoRoom;
    if (room_claimed) return CauseClaimed;
    if (busy_tail) return CauseBusyTail;
    return CauseBusy;
  endfunction

  // --------------------------------------------------------------------------
  // Injection port and initiator
  // --------------------------------------------------------------------------

  function automatic int inject_cause();
    vcs_t vcs;

    if (inj_sent_i) return CauseSent;
    if (inj_body_i) return inj_body_valid_i ? CauseOther : CauseHeldWait;
    if (inj_stage_i) return CauseOther;
    if (inj_hdr_valid_i == '0) return CauseIdle;
    if (inj_fits_i != '0) return CauseInjStage;

    vcs = '0;
    if (inj_hdr_valid_i[0]) begin
      for (int a = 0; a < int'(Cfg.vc_adaptive); a++) vcs[a] = 1'b1;
      vcs[vc_escape_id(Cfg, 0, 0)] = 1'b1;
    end else begin
      vcs = McMask;
    end
    if ((vcs & ~inj_busy_i) != '0) return CauseNoRoom;
    return CauseBusy;
  endfunction

  // A later copy of a multicast packet reuses the slot of the first, so the
  // slot and hazard rules apply only to a unicast packet or a first copy.
  // The hazard check matches a later copy against its own slot.
  function automatic int source_cause();
    if (src_valid_i && src_ready_i) return SrcTaken;
    if (!src_pending_i) return SrcEmpty;
    if (!src_later_copy_i && !src_slot_ready_i) return SrcSlots;
    if (!src_later_copy_i && src_hazard_i) return SrcHazard;
    if (src_mcast_i && !src_mc_room_i) return SrcMcCredit;
    if (src_valid_i) return SrcCrossing;
    return SrcOther;
  endfunction

  // --------------------------------------------------------------------------
  // Counting
  // --------------------------------------------------------------------------

  // The harness opens the window and checks that every port was counted in
  // every cycle of it, so nothing is worked out outside a window. One DPI
  // call carries all ports of a cycle.
  always @(posedge clk_noc_i) begin : p_ports
    int east;
    int west;
    int north;
    int south;

    if (rst_noc_ni && window_i) begin
      east  = NoPort;
      west  = NoPort;
      north = NoPort;
      south = NoPort;
      if (Cfg.num_x > 1) begin
        east = output_cause(int'(WnPortEast));
        west = output_cause(int'(WnPortWest));
      end
      if (Cfg.num_y > 1) begin
        north = output_cause(int'(WnPortNorth));
        south = output_cause(int'(WnPortSouth));
      end
      tb_stall_ports(output_cause(int'(WnPortLocal)), east, west, north, south, inject_cause());
    end
  end

  always @(posedge clk_tile_i) begin
    if (rst_tile_ni && window_i) tb_stall_note(WhereSource, source_cause());
  end

endmodule
