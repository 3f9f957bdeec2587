// ============================================================================
// wn_vcalloc.sv : separable VC allocator with whole-packet admission
// ============================================================================

module wn_vcalloc
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    localparam int unsigned NumVcs   = num_vcs(Cfg),
    localparam int unsigned Ports    = WnNumPorts,
    localparam int unsigned PortBits = clog2_min1(Ports)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic         [Ports-1:0][   NumVcs-1:0]                hdr_req_i,
    input  logic         [Ports-1:0][   NumVcs-1:0][    Ports-1:0] branch_i,
    input  wn_hdr_info_t [Ports-1:0][   NumVcs-1:0]                stored_info_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                arrival_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                stored_head_i,
    input  wn_hdr_info_t [Ports-1:0]                               in_info_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                stored_part_i,
    input  logic         [Ports-1:0]                               in_part_i,
    input  logic         [Ports-1:0][   NumVcs-1:0][    Ports-1:0] held_i,
    input  logic         [Ports-1:0][   NumVcs-1:0][WnAgeBits-1:0] age_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                can_max_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                can_one_i,
    input  logic         [Ports-1:0][   NumVcs-1:0][WnCntBits-1:0] free_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                read_i,
    output logic         [Ports-1:0][   NumVcs-1:0]                cand_o,
    output logic         [Ports-1:0]                               spec_valid_o,
    output logic         [Ports-1:0][    Ports-1:0]                spec_port_o,
    output logic         [Ports-1:0][    Ports-1:0]                gnt_o,
    output logic         [Ports-1:0][    Ports-1:0]                top_o,
    output logic         [Ports-1:0]                               admit_o,
    output logic         [Ports-1:0][ WnVcBits-1:0]                admit_vc_o,
    output logic         [Ports-1:0][    Ports-1:0][ WnVcBits-1:0] req_vc_o,
    output logic         [Ports-1:0][WnLenBits-1:0]                req_len_o,
    output logic         [Ports-1:0]                               req_high_o,
    output logic         [Ports-1:0][    Ports-1:0]                order_o
);

  localparam int unsigned PrioBits = 1 + WnAgeBits;
  localparam int unsigned VcIdxBits = clog2_min1(NumVcs);
  localparam logic [WnAgeBits-1:0] AgeLimit = WnAgeBits'(Cfg.age_threshold);
  // With reduction the local output has VC 1 for partials, and VC 0 for
  // every other packet
  localparam bit RedVc = Cfg.red_slots != 0;

  typedef logic [WnVcBits-1:0] vc_t;
  typedef logic [PrioBits-1:0] prio_t;

  // --------------------------------------------------------------------------
  // Registered output preference
  // --------------------------------------------------------------------------

  // prefer_q[a][b] orders the outputs by the free space of their adaptive VCs
  // one cycle late, with a rotating tie-break, so that stage 1 sees a single
  // AND-OR instead of a count compare. It is a strict order from reset on,
  // so exactly one output that fits is preferred.
  logic [   Ports-1:0][WnCntBits-1:0] adaptive_free;
  logic [   Ports-1:0][    Ports-1:0] prefer_q;
  logic [PortBits-1:0]                tie_ptr_q;

  function automatic logic [PortBits-1:0] tie_rank(input logic [PortBits-1:0] port,
                                                   input logic [PortBits-1:0] ptr);
    logic [PortBits:0] rank;
    rank = {1'b0, port} + (PortBits + 1)'(Ports) - (PortBits + 1)'(ptr);
    if (rank >= (PortBits + 1)'(Ports)) rank = rank - (PortBits + 1)'(Ports);
    return rank[PortBits-1:0];
  endfunction

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      adaptive_free[o] = free_i[o][0];
      if (o != int'(WnPortLocal)) begin
        for (int a = 1; a < Cfg.vc_adaptive; a++) begin
          if (free_i[o][a] > adaptive_free[o]) adaptive_free[o] = free_i[o][a];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < Ports; a++) begin
        for (int b = 0; b < Ports; b++) prefer_q[a][b] <= (a < b);
      end
      tie_ptr_q <= '0;
    end else begin
      for (int a = 0; a < Ports; a++) begin
        for (int b = 0; b < Ports; b++) begin
          prefer_q[a][b] <= (adaptive_free[a] > adaptive_free[b]) ||
              ((adaptive_free[a] == adaptive_free[b]) &&
               (tie_rank(PortBits'(a), tie_ptr_q) < tie_rank(PortBits'(b), tie_ptr_q)));
        end
      end
      tie_ptr_q <= (tie_ptr_q == PortBits'(Ports - 1)) ? '0 : tie_ptr_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Claims
  // --------------------------------------------------------------------------

  // One claim per output at a time. A claimed VC admits only its claimant.
  typedef struct packed {
    logic                 valid;
    vc_t                  vc;
    logic [PortBits-1:0]  in;
    logic [VcIdxBits-1:0] owner;
  } claim_t;

  claim_t [Ports-1:0] claim_q;

  function automatic logic pick_flag(input logic [NumVcs-1:0] flags, input vc_t w);
    logic flag;
    flag = 1'b0;
    for (int k = 0; k < NumVcs; k++) begin
      if (w == vc_t'(k)) flag = flags[k];
    end
    return flag;
  endfunction

  // The same for a VC number taken from a register, which reads no flag
  // past NumVcs whatever the register holds
  function automatic logic named_flag(input logic [NumVcs-1:0] flags, input vc_t w);
    return |(flags & (NumVcs'(1) << w));
  endfunction

  // VC w of output o is claimed by a header other than (i, v)
  function automatic logic blocked(input claim_t claim, input logic [PortBits-1:0] i,
                                   input logic [VcIdxBits-1:0] v, input vc_t w);
    return claim.valid && (claim.vc == w) && !((claim.in == i) && (claim.owner == v));
  endfunction

  // The same for a header that may own no claim (own low)
  function automatic logic closed(input claim_t claim, input logic own,
                                  input logic [PortBits-1:0] i, input logic [VcIdxBits-1:0] v,
                                  input vc_t w);
    return claim.valid && (claim.vc == w) && !(own && (claim.in == i) && (claim.owner == v));
  endfunction

  // --------------------------------------------------------------------------
  // Target from the current state
  // --------------------------------------------------------------------------

  // The target of every header as the admit flags, claims and preference of
  // this cycle give it. Sources 0 to NumVcs-1 are the headers stored in the
  // input buffer, and source Arrival is the header in the input register,
  // read straight from the register rather than through the buffer's
  // per-VC view.
  localparam int unsigned Sources = NumVcs + 1;
  localparam int unsigned Arrival = NumVcs;

  wn_hdr_info_t [Ports-1:0][Sources-1:0]                src_info;
  logic         [Ports-1:0][Sources-1:0][    Ports-1:0] src_branch;
  logic         [Ports-1:0][Sources-1:0]                src_old;
  logic         [Ports-1:0][Sources-1:0][VcIdxBits-1:0] src_vc;
  logic         [Ports-1:0][Sources-1:0]                src_own;
  logic         [Ports-1:0][Sources-1:0]                src_part;

  // A header in the input register has not waited, so it is never old and
  // owns no claim
  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        src_info[i][v]   = stored_info_i[i][v];
        src_branch[i][v] = branch_i[i][v];
        src_old[i][v]    = (age_i[i][v] >= AgeLimit);
        src_vc[i][v]     = VcIdxBits'(v);
        src_own[i][v]    = 1'b1;
        src_part[i][v]   = RedVc && stored_part_i[i][v];
      end
      src_info[i][Arrival]   = in_info_i[i];
      src_branch[i][Arrival] = in_info_i[i].mcast ? in_info_i[i].route.cand : '0;
      src_old[i][Arrival]    = 1'b0;
      src_vc[i][Arrival]     = '0;
      src_own[i][Arrival]    = 1'b0;
      src_part[i][Arrival]   = RedVc && in_part_i[i];
    end
  end

  logic [Ports-1:0][Sources-1:0][Ports-1:0] want;
  logic [Ports-1:0][Sources-1:0]            asks;
  logic [Ports-1:0][Sources-1:0][Ports-1:0] fit;
  vc_t  [Ports-1:0][Sources-1:0][Ports-1:0] target_vc;
  logic [Ports-1:0][Sources-1:0][Ports-1:0] target_port;
  vc_t  [Ports-1:0][Sources-1:0]            target_esc_vc;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Sources; v++) begin
        wn_route_t                         route;
        logic                              one_flit;
        logic                              old;
        logic      [Ports-1:0]             adaptive_ok;
        vc_t       [Ports-1:0]             adaptive_vc;
        logic      [Ports-1:0]             pick;
        logic                              esc_fit;
        logic                              esc_claim;
        logic                              own_claim;
        vc_t                               esc_vc;
        vc_t                               w;
        vc_t                               local_vc;
        logic      [Ports-1:0][NumVcs-1:0] takes;

        route               = src_info[i][v].route;
        one_flit            = (src_info[i][v].len == WnLenBits'(1));
        old                 = src_old[i][v];
        want[i][v]          = '0;
        asks[i][v]          = 1'b0;
        fit[i][v]           = '0;
        target_vc[i][v]     = '0;
        target_port[i][v]   = '0;
        target_esc_vc[i][v] = '0;
        adaptive_ok         = '0;
        adaptive_vc         = '0;
        pick                = '0;
        esc_fit             = 1'b0;
        esc_claim           = 1'b0;
        own_claim           = 1'b0;
        esc_vc              = '0;
        w                   = '0;
        local_vc            = vc_t'(src_part[i][v]);
        for (int o = 0; o < Ports; o++) takes[o] = one_flit ? can_one_i[o] : can_max_i[o];

        if (src_info[i][v].mcast) begin
          // Each branch without a VC on its own. A multicast VC holds one
          // packet in a fixed region, so it must be wholly free. A branch
          // that finds no VC names the first pair.
          for (int o = 0; o < Ports; o++) begin
            if (src_branch[i][v][o] && Cfg.vc_mcast != 0) begin
              target_port[i][v][o] = 1'b1;
              if (o == int'(WnPortLocal)) begin
                fit[i][v][o] = takes[o][0] &&
                    !closed(claim_q[o], src_own[i][v], PortBits'(i), src_vc[i][v], '0);
              end else begin
                target_vc[i][v][o] = vc_t'(vc_mcast_id(Cfg, 0, 0)) + vc_t'(route.mc_vc[o]);
                for (int p = int'(Cfg.vc_mcast) - 1; p >= 0; p--) begin
                  w = vc_t'(vc_mcast_id(Cfg, p, 0)) + vc_t'(route.mc_vc[o]);
                  if (pick_flag(
                          can_max_i[o], w
                      ) && !closed(
                          claim_q[o], src_own[i][v], PortBits'(i), src_vc[i][v], w
                      )) begin
                    fit[i][v][o]       = 1'b1;
                    target_vc[i][v][o] = w;
                  end
                end
              end
            end
          end
          // Only the local branch claims, because unicast packets share
          // its VC 0 and a stream of one-flit packets could starve it
          want[i][v] = fit[i][v];
          if (src_branch[i][v][WnPortLocal] && old && !claim_q[WnPortLocal].valid) begin
            want[i][v][WnPortLocal] = 1'b1;
          end
          asks[i][v] = |want[i][v];
        end else begin
          // Adaptive VCs on every candidate output
          for (int o = 0; o < Ports; o++) begin
            if (route.cand[o]) begin
              if (o == int'(WnPortLocal)) begin
                // The partial bit is a register, so it selects between two
                // flags and claim compares made beside the length decode
                adaptive_ok[o] = pick_flag(takes[o], local_vc) &&
                    !closed(claim_q[o], src_own[i][v], PortBits'(i), src_vc[i][v], local_vc);
                adaptive_vc[o] = local_vc;
              end else begin
                for (int a = int'(Cfg.vc_adaptive) - 1; a >= 0; a--) begin
                  if (takes[o][a] && !closed(
                          claim_q[o], src_own[i][v], PortBits'(i), src_vc[i][v], vc_t'(a)
                      )) begin
                    adaptive_ok[o] = 1'b1;
                    adaptive_vc[o] = vc_t'(a);
                  end
                end
              end
            end
          end

          for (int o = 0; o < Ports; o++) begin
            pick[o] = adaptive_ok[o];
            for (int b = 0; b < Ports; b++) begin
              if (b != o && adaptive_ok[b] && !prefer_q[o][b]) pick[o] = 1'b0;
            end
          end

          // Escape VC of the dateline pair on the dimension-order output
          for (int o = 0; o < Ports; o++) begin
            if (route.esc_port == wn_port_e'(o)) begin
              if (o == int'(WnPortLocal)) begin
                esc_fit = pick_flag(takes[o], local_vc) &&
                    !closed(claim_q[o], src_own[i][v], PortBits'(i), src_vc[i][v], local_vc);
                esc_vc = local_vc;
              end else begin
                esc_vc = vc_t'(vc_escape_id(Cfg, 0, 0)) + vc_t'(route.esc_vc);
                own_claim = src_own[i][v] && claim_q[o].valid && claim_q[o].in == PortBits'(i) &&
                    claim_q[o].owner == src_vc[i][v];
                if (own_claim) esc_vc = claim_q[o].vc;
                // A claimant keeps its claimed VC even when the other pair's
                // VC is open, so that its fallback in the next cycle is the
                // VC that nothing else can take
                for (int p = int'(Cfg.vc_escape) - 1; p >= 0; p--) begin
                  w = vc_t'(vc_escape_id(Cfg, p, 0)) + vc_t'(route.esc_vc);
                  if ((!own_claim || w == claim_q[o].vc) && pick_flag(
                          takes[o], w
                      ) && !closed(
                          claim_q[o], src_own[i][v], PortBits'(i), src_vc[i][v], w
                      )) begin
                    esc_fit = 1'b1;
                    esc_vc  = w;
                  end
                end
              end
            end
          end

          // The preference picks exactly one of the outputs that fit, so
          // the request is known without waiting for the pick
          for (int o = 0; o < Ports; o++) begin
            if (route.esc_port == wn_port_e'(o)) esc_claim = old && !claim_q[o].valid;
          end
          asks[i][v]          = (|adaptive_ok) || esc_fit || esc_claim;
          target_esc_vc[i][v] = esc_vc;

          if (|adaptive_ok) begin
            want[i][v]        = pick;
            fit[i][v]         = pick;
            target_port[i][v] = pick;
            for (int o = 0; o < Ports; o++) target_vc[i][v][o] = adaptive_vc[o];
          end else begin
            for (int o = 0; o < Ports; o++) begin
              if (route.esc_port == wn_port_e'(o)) begin
                want[i][v][o]        = esc_fit || (old && !claim_q[o].valid);
                fit[i][v][o]         = esc_fit;
                target_vc[i][v][o]   = esc_vc;
                target_port[i][v][o] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registered target
  // --------------------------------------------------------------------------

  // A header that stays at the front keeps the target of the last cycle,
  // taken from the input register for a header that arrived in it. An
  // output granted in this cycle leaves the target, so that a branch that
  // was admitted, and perhaps already sent its tail, is never asked for
  // again. A unicast header also keeps its escape VC as a fallback.
  logic [Ports-1:0][NumVcs-1:0]            held_target_q;
  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] port_q;
  vc_t  [Ports-1:0][NumVcs-1:0][Ports-1:0] vc_q;
  vc_t  [Ports-1:0][NumVcs-1:0]            esc_vc_q;
  logic [Ports-1:0][NumVcs-1:0]            header_mcast;
  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] target_done;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        header_mcast[i][v] = arrival_i[i][v] ? in_info_i[i].mcast : stored_info_i[i][v].mcast;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_target_q <= '0;
    end else begin
      for (int i = 0; i < Ports; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          held_target_q[i][v] <= hdr_req_i[i][v] && (header_mcast[i][v] || !read_i[i][v]);
        end
      end
    end
  end

  // The target is data under held_target_q and needs no reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (arrival_i[i][v]) begin
          port_q[i][v]   <= target_port[i][Arrival] & ~target_done[i][v];
          vc_q[i][v]     <= target_vc[i][Arrival];
          esc_vc_q[i][v] <= target_esc_vc[i][Arrival];
        end else begin
          port_q[i][v]   <= target_port[i][v] & ~target_done[i][v];
          vc_q[i][v]     <= target_vc[i][v];
          esc_vc_q[i][v] <= target_esc_vc[i][v];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Check of the registered target
  // --------------------------------------------------------------------------

  // A waiting header asks for the VC that its target names on each output,
  // against the admit flag and claim of this cycle. A unicast header whose
  // named VC cannot take it asks for its escape VC instead, and claims that
  // VC when it is old and the escape output holds no claim. A multicast
  // header claims only through its local branch. Whether a header waits
  // follows from registers alone: a unicast header that was not read waits
  // until it is admitted, and a multicast header while a branch of its
  // target holds no VC.
  logic [Ports-1:0][NumVcs-1:0]            waiting;
  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] wait_want;
  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] wait_fit;
  vc_t  [Ports-1:0][NumVcs-1:0][Ports-1:0] wait_vc;
  logic [Ports-1:0][NumVcs-1:0]            high;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic             one_flit;
        logic             old;
        logic             mcast;
        logic [Ports-1:0] named;
        logic [Ports-1:0] named_fit;
        logic [Ports-1:0] esc_fit;
        logic [Ports-1:0] esc_claim;

        mcast         = stored_info_i[i][v].mcast;
        one_flit      = (stored_info_i[i][v].len == WnLenBits'(1));
        old           = (age_i[i][v] >= AgeLimit);
        high[i][v]    = stored_info_i[i][v].qos_high || old;
        named         = port_q[i][v] & ~held_i[i][v];
        waiting[i][v] = held_target_q[i][v] && (mcast ? named != '0 : held_i[i][v] == '0);
        for (int o = 0; o < Ports; o++) begin
          logic open_vc;
          logic esc_open;
          logic esc_here;

          open_vc = (one_flit && !(mcast && o != int'(WnPortLocal))) ?
              named_flag(can_one_i[o], vc_q[i][v][o]) : named_flag(can_max_i[o], vc_q[i][v][o]);
          named_fit[o] = waiting[i][v] && named[o] && open_vc &&
              !blocked(claim_q[o], PortBits'(i), VcIdxBits'(v), vc_q[i][v][o]);

          esc_here = waiting[i][v] && (stored_info_i[i][v].route.esc_port == wn_port_e'(o));
          esc_open = one_flit ? named_flag(can_one_i[o], esc_vc_q[i][v]) :
              named_flag(can_max_i[o], esc_vc_q[i][v]);
          esc_fit[o] = esc_here && esc_open &&
              !blocked(claim_q[o], PortBits'(i), VcIdxBits'(v), esc_vc_q[i][v]);
          esc_claim[o] = esc_here && old && !claim_q[o].valid;
        end

        wait_vc[i][v] = vc_q[i][v];
        if (mcast) begin
          wait_fit[i][v]  = named_fit;
          wait_want[i][v] = named_fit;
          if (waiting[i][v] && named[WnPortLocal] && old && !claim_q[WnPortLocal].valid) begin
            wait_want[i][v][WnPortLocal] = 1'b1;
          end
        end else if (named_fit != '0) begin
          wait_fit[i][v]  = named_fit;
          wait_want[i][v] = named_fit;
        end else begin
          wait_fit[i][v]  = esc_fit;
          wait_want[i][v] = esc_fit | esc_claim;
          for (int o = 0; o < Ports; o++) wait_vc[i][v][o] = esc_vc_q[i][v];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input stage: one header per input
  // --------------------------------------------------------------------------

  // A waiting header asks with its registered target and goes through the
  // input arbiter. A fresh header, in its first cycle at the front, asks
  // with the target of this cycle only when no waiting header of its input
  // asks, so the arbiter stays off its path. A stored fresh header, the one
  // behind a tail read in the last cycle, goes before the header in the
  // input register, and of two stored ones the lower VC goes first.
  logic  [Ports-1:0][   NumVcs-1:0] fresh_stored;
  logic  [Ports-1:0][   NumVcs-1:0] stored_pick;
  logic  [Ports-1:0]                any_stored;
  logic  [Ports-1:0]                arrival_req;
  logic  [Ports-1:0][   NumVcs-1:0] eligible;
  prio_t [Ports-1:0][   NumVcs-1:0] header_prio;
  logic  [Ports-1:0][   NumVcs-1:0] wait_cand;
  logic  [Ports-1:0]                use_wait;
  logic  [Ports-1:0][   NumVcs-1:0] cand;
  logic  [Ports-1:0][   NumVcs-1:0] input_served;
  logic  [Ports-1:0][    Ports-1:0] cand_want;
  logic  [Ports-1:0][    Ports-1:0] cand_fit;
  vc_t   [Ports-1:0][    Ports-1:0] cand_vc;
  logic  [Ports-1:0][WnLenBits-1:0] cand_len;
  logic  [Ports-1:0]                cand_high;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        fresh_stored[i][v] = stored_head_i[i][v] && held_i[i][v] == '0 && !held_target_q[i][v];
        eligible[i][v]     = |wait_want[i][v];
        header_prio[i][v]  = {high[i][v], age_i[i][v]};
      end

      stored_pick[i] = '0;
      for (int v = NumVcs - 1; v >= 0; v--) begin
        if (fresh_stored[i][v]) stored_pick[i] = NumVcs'(1) << v;
      end
      any_stored[i]  = |fresh_stored[i];
      arrival_req[i] = |arrival_i[i];
    end
  end

  for (genvar i = 0; i < Ports; i++) begin : g_input
    wn_matrix_arb #(
        .N       (NumVcs),
        .PrioBits(PrioBits)
    ) u_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (eligible[i]),
        .prio_i  (header_prio[i]),
        .served_i(input_served[i]),
        .gnt_o   (wait_cand[i])
    );
  end

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      logic [    Ports-1:0] wait_want_sel;
      logic [    Ports-1:0] wait_fit_sel;
      vc_t  [    Ports-1:0] wait_vc_sel;
      logic [WnLenBits-1:0] wait_len_sel;
      logic [    Ports-1:0] stored_want_sel;
      logic [    Ports-1:0] stored_fit_sel;
      vc_t  [    Ports-1:0] stored_vc_sel;
      logic [WnLenBits-1:0] stored_len_sel;

      wait_want_sel   = '0;
      wait_fit_sel    = '0;
      wait_vc_sel     = '0;
      wait_len_sel    = '0;
      stored_want_sel = '0;
      stored_fit_sel  = '0;
      stored_vc_sel   = '0;
      stored_len_sel  = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (wait_cand[i][v]) begin
          wait_want_sel = wait_want_sel | wait_want[i][v];
          wait_fit_sel  = wait_fit_sel | wait_fit[i][v];
          wait_vc_sel   = wait_vc_sel | wait_vc[i][v];
          wait_len_sel  = wait_len_sel | stored_info_i[i][v].len;
        end
        if (stored_pick[i][v]) begin
          stored_want_sel = stored_want_sel | want[i][v];
          stored_fit_sel  = stored_fit_sel | fit[i][v];
          stored_vc_sel   = stored_vc_sel | target_vc[i][v];
          stored_len_sel  = stored_len_sel | stored_info_i[i][v].len;
        end
      end

      use_wait[i] = |eligible[i];
      if (use_wait[i]) begin
        cand[i]      = wait_cand[i];
        cand_want[i] = wait_want_sel;
        cand_fit[i]  = wait_fit_sel;
        cand_vc[i]   = wait_vc_sel;
        cand_len[i]  = wait_len_sel;
        cand_high[i] = |(eligible[i] & high[i]);
      end else if (any_stored[i]) begin
        cand[i]      = stored_pick[i];
        cand_want[i] = stored_want_sel;
        cand_fit[i]  = stored_fit_sel;
        cand_vc[i]   = stored_vc_sel;
        cand_len[i]  = stored_len_sel;
        cand_high[i] = |(stored_pick[i] & high[i]);
      end else begin
        cand[i]      = arrival_i[i];
        cand_want[i] = arrival_req[i] ? want[i][Arrival] : '0;
        cand_fit[i]  = arrival_req[i] ? fit[i][Arrival] : '0;
        cand_vc[i]   = target_vc[i][Arrival];
        cand_len[i]  = in_info_i[i].len;
        cand_high[i] = in_info_i[i].qos_high;
      end
    end
  end

  assign req_len_o  = cand_len;
  assign req_high_o = cand_high;

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      for (int i = 0; i < Ports; i++) req_vc_o[o][i] = cand_vc[i][o];
    end
  end

  // --------------------------------------------------------------------------
  // Output stage: one admission or claim per output
  // --------------------------------------------------------------------------

  // Across inputs the high bit counts first, then one least-recently-served
  // order shared by all outputs. Every output grants on its own, and a
  // candidate that wins nothing moves up past each input that won.
  logic [Ports-1:0][Ports-1:0] order;
  logic [Ports-1:0][Ports-1:0] ahead;
  logic [Ports-1:0][Ports-1:0] out_gnt;
  logic [Ports-1:0][Ports-1:0] won;
  logic [Ports-1:0]            granted;

  for (genvar i = 0; i < Ports; i++) begin : g_order_row
    for (genvar j = 0; j < Ports; j++) begin : g_order_col
      if (i < j) begin : g_flop
        logic first_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            first_q <= 1'b1;
          end else if (granted[i] && !granted[j]) begin
            first_q <= 1'b0;
          end else if (granted[j] && !granted[i]) begin
            first_q <= 1'b1;
          end
        end

        assign order[i][j] = first_q;
      end else if (i > j) begin : g_mirror
        assign order[i][j] = !g_order_row[j].g_order_col[i].g_flop.first_q;
      end else begin : g_diag
        assign order[i][j] = 1'b0;
      end
    end
  end

  assign order_o = order;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int j = 0; j < Ports; j++) begin
        ahead[j][i] = (cand_high[j] && !cand_high[i]) ||
            ((cand_high[j] == cand_high[i]) && order[j][i]);
      end
    end
    for (int o = 0; o < Ports; o++) begin
      for (int i = 0; i < Ports; i++) begin
        out_gnt[o][i] = cand_want[i][o];
        for (int j = 0; j < Ports; j++) begin
          if (j != i && cand_want[j][o] && ahead[j][i]) out_gnt[o][i] = 1'b0;
        end
        won[i][o] = out_gnt[o][i];
      end
    end
    for (int i = 0; i < Ports; i++) begin
      granted[i] = |(won[i] & cand_want[i]);
    end
  end

  logic [Ports-1:0]                claim_set;
  vc_t  [Ports-1:0]                claim_set_vc;
  logic [Ports-1:0][ PortBits-1:0] claim_set_in;
  logic [Ports-1:0][VcIdxBits-1:0] claim_set_owner;
  logic [Ports-1:0]                admitted_in;

  assign top_o = out_gnt;

  always_comb begin
    admitted_in = '0;
    for (int o = 0; o < Ports; o++) begin
      gnt_o[o]           = '0;
      admit_o[o]         = 1'b0;
      admit_vc_o[o]      = '0;
      claim_set[o]       = 1'b0;
      claim_set_vc[o]    = '0;
      claim_set_in[o]    = '0;
      claim_set_owner[o] = '0;
      for (int i = 0; i < Ports; i++) begin
        // The VC follows the top request whether or not it is admitted. It
        // is read only with admit_o, and leaving the fit term off it
        // shortens the path to the outputs.
        if (out_gnt[o][i]) admit_vc_o[o] = admit_vc_o[o] | cand_vc[i][o];
        if (out_gnt[o][i]) begin
          if (cand_fit[i][o]) begin
            gnt_o[o][i]    = 1'b1;
            admit_o[o]     = 1'b1;
            admitted_in[i] = 1'b1;
          end else begin
            claim_set[o]    = 1'b1;
            claim_set_vc[o] = cand_vc[i][o];
            claim_set_in[o] = PortBits'(i);
            for (int v = 0; v < NumVcs; v++) begin
              if (cand[i][v]) claim_set_owner[o] = VcIdxBits'(v);
            end
          end
        end
      end
    end
  end

  // Outputs that a header won leave its registered target
  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int o = 0; o < Ports; o++) target_done[i][v][o] = gnt_o[o][i] && cand[i][v];
      end
    end
  end

  // A served waiting header moves behind the other headers of its input.
  // The arbiter order is left as it is when a fresh header is served.
  always_comb begin
    for (int i = 0; i < Ports; i++)
    input_served[i] = (granted[i] && use_wait[i]) ? wait_cand[i] : '0;
  end

  assign cand_o = cand;

  // A multicast header asks the switch for every branch that fits
  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      spec_valid_o[i] = (cand_fit[i] == cand_want[i]) && (cand_want[i] != '0);
      spec_port_o[i]  = cand_want[i];
    end
  end

  // --------------------------------------------------------------------------
  // Claim registers
  // --------------------------------------------------------------------------

  // A claim ends when its owner is admitted on any output, or for a
  // multicast owner on the claimed output
  logic [Ports-1:0] claim_done;

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      claim_done[o] = 1'b0;
      for (int i = 0; i < Ports; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (claim_q[o].valid && claim_q[o].in == PortBits'(i) &&
              claim_q[o].owner == VcIdxBits'(v) && cand[i][v] &&
              (stored_info_i[i][v].mcast ? gnt_o[o][i] : admitted_in[i])) begin
            claim_done[o] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else begin
      for (int o = 0; o < Ports; o++) begin
        if (claim_set[o]) begin
          claim_q[o] <= '{
              valid: 1'b1,
              vc: claim_set_vc[o],
              in: claim_set_in[o],
              owner: claim_set_owner[o]
          };
        end else if (claim_done[o]) begin
          claim_q[o].valid <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Summary of the front header of every VC, wherever it is held
  wn_hdr_info_t [Ports-1:0][NumVcs-1:0] info;
  logic         [Ports-1:0]             cand_mcast;
  logic         [Ports-1:0]             cand_part;
  logic         [Ports-1:0][NumVcs-1:0] part;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      cand_mcast[i] = 1'b0;
      cand_part[i]  = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        info[i][v] = arrival_i[i][v] ? in_info_i[i] : stored_info_i[i][v];
        part[i][v] = arrival_i[i][v] ? in_part_i[i] : stored_part_i[i][v];
        if (cand[i][v]) cand_mcast[i] = info[i][v].mcast;
        if (cand[i][v]) cand_part[i] = part[i][v];
      end
    end
  end

  // Rules of every output, input and VC, one bit each
  logic [Ports-1:0]              one_admit;
  logic [Ports-1:0]              one_top;
  logic [Ports-1:0]              admit_matches;
  logic [Ports-1:0]              claim_free;
  logic [Ports-1:0]              admit_not_claimed;
  logic                          local_vc0;
  logic [Ports-1:0]              cand_onehot;
  logic [Ports-1:0]              unicast_one_output;
  logic [Ports-1:0]              spec_ports;
  logic [Ports-1:0]              cand_high_match;
  logic [Ports-1:0]              one_arrival;
  logic [Ports-1:0][Sources-1:0] asks_any_want;
  logic [Ports-1:0][ NumVcs-1:0] fresh_young;
  logic [Ports-1:0][ NumVcs-1:0] fresh_stored_match;
  logic [Ports-1:0][ NumVcs-1:0] arrival_fresh;
  logic [Ports-1:0][ NumVcs-1:0] waiting_header;
  logic [Ports-1:0][ NumVcs-1:0] wait_one_output;
  logic [Ports-1:0][ NumVcs-1:0] branch_of_route;
  logic [Ports-1:0][ NumVcs-1:0] branch_mcast;

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      one_admit[o] = $onehot0(gnt_o[o]);
      one_top[o] = $onehot0(top_o[o]);
      admit_matches[o] = admit_o[o] == (|gnt_o[o]);
      claim_free[o] = !claim_set[o] || !claim_q[o].valid;
      admit_not_claimed[o] = !(admit_o[o] && claim_q[o].valid && admit_vc_o[o] == claim_q[o].vc) ||
          claim_done[o];
    end
    // A partial takes local VC 1 and every other packet local VC 0
    local_vc0 = !admit_o[WnPortLocal] ||
        admit_vc_o[WnPortLocal] == vc_t'(RedVc && |(gnt_o[WnPortLocal] & cand_part));

    for (int i = 0; i < Ports; i++) begin
      cand_onehot[i] = $onehot0(cand[i]);
      unicast_one_output[i] = !(spec_valid_o[i] && !cand_mcast[i]) || $onehot(spec_port_o[i]);
      spec_ports[i] = !spec_valid_o[i] || spec_port_o[i] != '0;
      cand_high_match[i] = !(use_wait[i] || any_stored[i]) || cand_high[i] == |(cand[i] & high[i]);
      one_arrival[i] = $onehot0(arrival_i[i]);
      for (int v = 0; v < Sources; v++) asks_any_want[i][v] = asks[i][v] == (|want[i][v]);
      for (int v = 0; v < NumVcs; v++) begin
        fresh_young[i][v] = !(hdr_req_i[i][v] && !held_target_q[i][v]) || age_i[i][v] < AgeLimit;
        fresh_stored_match[i][v] = fresh_stored[i][v] ==
            (hdr_req_i[i][v] && !held_target_q[i][v] && !arrival_i[i][v]);
        arrival_fresh[i][v] = !arrival_i[i][v] || (!held_target_q[i][v] && hdr_req_i[i][v]);
        waiting_header[i][v] = !waiting[i][v] || hdr_req_i[i][v];
        wait_one_output[i][v] = !(waiting[i][v] && !info[i][v].mcast) || $onehot0(wait_want[i][v]);
        branch_of_route[i][v] = (branch_i[i][v] & ~info[i][v].route.cand) == '0;
        branch_mcast[i][v] = branch_i[i][v] == '0 || info[i][v].mcast;
      end
    end
  end

  // Output rules, then the requests of each input and VC
  a_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &{one_admit, one_top, admit_matches, claim_free, admit_not_claimed, local_vc0});
  a_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &{cand_onehot, unicast_one_output, spec_ports, cand_high_match, one_arrival,
                     asks_any_want});
  a_vc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &{fresh_young, fresh_stored_match, arrival_fresh, waiting_header,
                     wait_one_output, branch_of_route, branch_mcast});

  if (Cfg.vc_mcast == 0) begin : g_no_mcast
    logic [Ports-1:0][NumVcs-1:0] no_mcast;

    always_comb begin
      for (int i = 0; i < Ports; i++) begin
        for (int v = 0; v < NumVcs; v++) no_mcast[i][v] = !hdr_req_i[i][v] || !info[i][v].mcast;
      end
    end

    a_no_mcast :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &no_mcast);
  end
`endif

endmodule
