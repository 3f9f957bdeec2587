// ============================================================================
// wn_inbuf.sv : router input buffer with VC lists and multicast regions
// ============================================================================

module wn_inbuf #(
    parameter wn_pkg::wn_cfg_t Cfg = wn_pkg::WnCfgDefault,
    parameter type flit_t = struct packed {
      logic                        valid;
      logic                        head;
      logic                        tail;
      logic [wn_pkg::WnVcBits-1:0] vc;
      logic [Cfg.flit_width/8-1:0] be;
      logic [Cfg.flit_width-1:0]   data;
    },
    parameter int unsigned NumVcs = wn_pkg::num_vcs(Cfg),
    parameter int unsigned Depth = wn_pkg::buf_depth(Cfg)
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  flit_t                                                                 in_flit_i,
    output wn_pkg::wn_credit_t                                                    credit_o,
    output logic                 [            NumVcs-1:0]                         vc_ready_o,
    output logic                 [            NumVcs-1:0]                         vc_head_o,
    output logic                 [            NumVcs-1:0]                         vc_tail_o,
    output wn_pkg::wn_hdr_info_t [            NumVcs-1:0]                         vc_info_o,
    output logic                 [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_branch_o,
    output logic                 [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_pick_o,
    // Only multicast VCs read the held bits and the read branches
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_held_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [            NumVcs-1:0]                         offer_i,
    input  logic                                                                  rd_valid_i,
    input  logic                 [  wn_pkg::WnVcBits-1:0]                         rd_vc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [wn_pkg::WnNumPorts-1:0]                         rd_branch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output flit_t                                                                 s2_flit_o,
    output logic                 [ wn_pkg::WnCntBits-1:0]                         occupancy_o
);

  import wn_pkg::*;

  localparam int unsigned FlitWidth = Cfg.flit_width;
  localparam int unsigned WordWidth = FlitWidth + FlitWidth / 8;
  localparam int unsigned SlotBits = (Depth <= 2) ? 1 : $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned Ports = WnNumPorts;
  localparam int unsigned MaxPkt = max_pkt(Cfg);
  localparam int unsigned McVcs = 2 * Cfg.vc_mcast;
  localparam int unsigned UcVcs = NumVcs - McVcs;
  localparam int unsigned FreeDepth = Depth - McVcs * MaxPkt;
  localparam int unsigned PosBits = $clog2(MaxPkt + 1);
  localparam int unsigned FreeBits = (FreeDepth <= 2) ? 1 : $clog2(FreeDepth);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [PosBits-1:0] pos_t;
  typedef logic [FreeBits-1:0] free_ptr_t;

  // A list element as seen from its predecessor: where it is and what it holds
  typedef struct packed {
    slot_t        slot;
    logic         head;
    logic         tail;
    wn_hdr_info_t info;
  } elem_t;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------

  logic                        in_valid_q;
  logic                        in_head_q;
  logic                        in_tail_q;
  logic         [WnVcBits-1:0] in_vc_q;
  word_t                       in_word_q;
  wn_hdr_info_t                in_info;
  logic         [  NumVcs-1:0] in_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_head_q  <= 1'b0;
      in_tail_q  <= 1'b0;
      in_vc_q    <= '0;
    end else begin
      in_valid_q <= in_flit_i.valid;
      if (in_flit_i.valid) begin
        in_head_q <= in_flit_i.head;
        in_tail_q <= in_flit_i.tail;
        in_vc_q   <= in_flit_i.vc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_flit_i.valid) in_word_q <= {in_flit_i.be, in_flit_i.data};
  end

  assign in_info = hdr_info(hdr_of(in_word_q[WnHdrBits-1:0]));

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_in_match
    assign in_match[vc] = in_valid_q && (in_vc_q == WnVcBits'(vc));
  end

  // --------------------------------------------------------------------------
  // Per-VC list state
  // --------------------------------------------------------------------------

  // Each VC keeps its first two elements in flops (front and second) so that
  // stage 1 never looks through the link array. Elements past the second are
  // reached through link_q, one refill per cycle.
  count_t                       count_q       [ UcVcs];
  slot_t                        tail_slot_q   [ UcVcs];
  logic                         front_valid_q [ UcVcs];
  elem_t                        front_q       [ UcVcs];
  logic                         second_valid_q[ UcVcs];
  elem_t                        second_q      [ UcVcs];
  wn_hdr_info_t                 pkt_info_q    [NumVcs];

  // Packed so that synthesis keeps it in flops. It refuses to infer a memory
  // of more than 4,096 bits, which the largest buffers would need.
  elem_t        [FreeDepth-1:0] link_q;

  // --------------------------------------------------------------------------
  // Read request decode
  // --------------------------------------------------------------------------

  logic         [   NumVcs-1:0] rd_match;
  logic         [    UcVcs-1:0] pop;
  logic         [    UcVcs-1:0] bypass;
  logic         [    UcVcs-1:0] arrive;
  logic                         in_unicast;
  logic                         bypass_any;
  logic                         pop_any;
  logic                         alloc;
  elem_t                        popped;

  assign in_unicast = in_valid_q && (32'(in_vc_q) < UcVcs);

  // The read VC is the offered one, so the late grant meets only the offer
  // here and never the decode of rd_vc_i
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_rd_match
    assign rd_match[vc] = rd_valid_i && offer_i[vc];
  end

  for (genvar vc = 0; vc < UcVcs; vc++) begin : g_rd_list
    assign pop[vc]    = rd_match[vc] && front_valid_q[vc];
    assign bypass[vc] = rd_match[vc] && !front_valid_q[vc];
    assign arrive[vc] = in_match[vc] && !bypass[vc];
  end

  assign bypass_any = |bypass;
  assign pop_any    = |pop;
  assign alloc      = in_unicast && !bypass_any;

  always_comb begin
    popped = '0;
    for (int vc = 0; vc < UcVcs; vc++) begin
      if (pop[vc]) popped = popped | front_q[vc];
    end
  end

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------

  slot_t     free_slot_q  [FreeDepth];
  free_ptr_t free_rd_q;
  free_ptr_t free_wr_q;
  count_t    free_count_q;
  slot_t     alloc_slot;
  slot_t     offer_front;

  // The slot at the write pointer is off the list, so it takes the front
  // slot of the offered VC every cycle and a pop only moves the pointer.
  // This keeps the switch grant off the data and enables of the list.
  always_comb begin
    offer_front = '0;
    for (int vc = 0; vc < UcVcs; vc++) begin
      if (offer_i[vc]) offer_front = offer_front | front_q[vc].slot;
    end
  end

  // Free count and allocation with and without a granted read, so that the
  // grant selects between them last
  logic   offer_pop;
  logic   offer_bypass;
  logic   alloc_read;
  count_t count_read;
  count_t count_idle;

  always_comb begin
    offer_pop    = 1'b0;
    offer_bypass = 1'b0;
    for (int vc = 0; vc < UcVcs; vc++) begin
      if (offer_i[vc] && front_valid_q[vc]) offer_pop = 1'b1;
      if (offer_i[vc] && !front_valid_q[vc]) offer_bypass = 1'b1;
    end
    alloc_read = in_unicast && !offer_bypass;
    count_idle = in_unicast ? free_count_q - 1'b1 : free_count_q;
    if (alloc_read && !offer_pop) count_read = free_count_q - 1'b1;
    else if (offer_pop && !alloc_read) count_read = free_count_q + 1'b1;
    else count_read = free_count_q;
  end

  function automatic free_ptr_t next_slot(input free_ptr_t slot);
    return (slot == FreeBits'(FreeDepth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Slot numbers past FreeDepth are never on the list, so the selects below
  // leave them out
  always_comb begin
    alloc_slot = '0;
    for (int slot = 0; slot < FreeDepth; slot++) begin
      if (free_rd_q == FreeBits'(slot)) alloc_slot = free_slot_q[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < FreeDepth; slot++) free_slot_q[slot] <= SlotBits'(slot);
      free_rd_q    <= '0;
      free_wr_q    <= '0;
      free_count_q <= CountBits'(FreeDepth);
    end else begin
      if (rd_valid_i ? alloc_read : in_unicast) free_rd_q <= next_slot(free_rd_q);
      if (free_count_q != CountBits'(FreeDepth)) free_slot_q[free_wr_q] <= offer_front;
      if (pop_any) free_wr_q <= next_slot(free_wr_q);
      free_count_q <= rd_valid_i ? count_read : count_idle;
    end
  end

  // --------------------------------------------------------------------------
  // Link array and refill
  // --------------------------------------------------------------------------

  // Only the VC read on the last edge can lack its second element while more
  // follow, so one lookup per cycle keeps every VC topped up.
  elem_t                arriving;
  logic  [   UcVcs-1:0] refill_due;
  slot_t                refill_from;
  elem_t                refill;
  logic                 link_we;
  logic  [FreeBits-1:0] link_addr;

  assign arriving = '{slot: alloc_slot, head: in_head_q, tail: in_tail_q, info: in_info};

  for (genvar vc = 0; vc < UcVcs; vc++) begin : g_short
    assign refill_due[vc] = front_valid_q[vc] && !second_valid_q[vc] &&
        (count_q[vc] > CountBits'(1));
  end

  always_comb begin
    refill_from = '0;
    link_addr   = '0;
    link_we     = 1'b0;
    for (int vc = 0; vc < UcVcs; vc++) begin
      if (refill_due[vc]) refill_from = refill_from | front_q[vc].slot;
      if (in_match[vc]) begin
        link_addr = FreeBits'(tail_slot_q[vc]);
        link_we   = front_valid_q[vc];
      end
    end
  end

  always_comb begin
    refill = '0;
    for (int slot = 0; slot < FreeDepth; slot++) begin
      if (refill_from == SlotBits'(slot)) refill = link_q[slot];
    end
  end

  // A flit that arrives while its VC's only element is read links itself to
  // the slot being freed. That entry is dead and is rewritten before any use.
  always_ff @(posedge clk_i) begin
    if (link_we) link_q[link_addr] <= arriving;
  end

  // --------------------------------------------------------------------------
  // Front and second update
  // --------------------------------------------------------------------------

  for (genvar vc = 0; vc < UcVcs; vc++) begin : g_vc
    logic  all_visible;
    logic  front_valid_d;
    elem_t front_d;
    logic  second_valid_d;
    elem_t second_d;

    assign all_visible = count_q[vc] ==
        CountBits'({1'b0, front_valid_q[vc]} + {1'b0, second_valid_q[vc]});

    always_comb begin
      front_valid_d  = front_valid_q[vc];
      front_d        = front_q[vc];
      second_valid_d = second_valid_q[vc];
      second_d       = second_q[vc];

      if (pop[vc]) begin
        if (second_valid_q[vc]) begin
          front_d        = second_q[vc];
          second_valid_d = arrive[vc] && all_visible;
          second_d       = arriving;
        end else if (refill_due[vc]) begin
          front_d = refill;
        end else begin
          front_valid_d = arrive[vc];
          front_d       = arriving;
        end
      end else if (!front_valid_q[vc]) begin
        front_valid_d = arrive[vc];
        front_d       = arriving;
      end else if (!second_valid_q[vc]) begin
        if (refill_due[vc]) begin
          second_valid_d = 1'b1;
          second_d       = refill;
        end else if (arrive[vc]) begin
          second_valid_d = 1'b1;
          second_d       = arriving;
        end
      end
    end

    // The packet summary follows the header to the front, bypass included.
    // Both outcomes come from registers, so that the grant only picks one.
    logic         next_head;
    wn_hdr_info_t next_info;
    logic         next_valid;
    wn_hdr_info_t info_read;
    wn_hdr_info_t info_kept;

    always_comb begin
      if (second_valid_q[vc]) begin
        next_head = second_q[vc].head;
        next_info = second_q[vc].info;
      end else if (refill_due[vc]) begin
        next_head = refill.head;
        next_info = refill.info;
      end else begin
        next_head = in_head_q;
        next_info = in_info;
      end
      next_valid = second_valid_q[vc] || refill_due[vc] || in_match[vc];
      info_kept  = (!front_valid_q[vc] && in_match[vc] && in_head_q) ? in_info : pkt_info_q[vc];
      if (!front_valid_q[vc]) info_read = in_head_q ? in_info : pkt_info_q[vc];
      else if (next_valid && next_head) info_read = next_info;
      else info_read = pkt_info_q[vc];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[vc]        <= '0;
        tail_slot_q[vc]    <= '0;
        front_valid_q[vc]  <= 1'b0;
        front_q[vc]        <= '0;
        second_valid_q[vc] <= 1'b0;
        second_q[vc]       <= '0;
        pkt_info_q[vc]     <= '0;
      end else begin
        if (arrive[vc] && !pop[vc]) count_q[vc] <= count_q[vc] + 1'b1;
        else if (pop[vc] && !arrive[vc]) count_q[vc] <= count_q[vc] - 1'b1;
        if (arrive[vc]) tail_slot_q[vc] <= alloc_slot;

        front_valid_q[vc]  <= front_valid_d;
        front_q[vc]        <= front_d;
        second_valid_q[vc] <= second_valid_d;
        second_q[vc]       <= second_d;
        pkt_info_q[vc]     <= rd_match[vc] ? info_read : info_kept;
      end
    end

    // ------------------------------------------------------------------------
    // Stage-1 view
    // ------------------------------------------------------------------------

    assign vc_ready_o[vc] = front_valid_q[vc] || in_match[vc];
    assign vc_head_o[vc] = front_valid_q[vc] ? front_q[vc].head : in_head_q;
    assign vc_tail_o[vc] = 1'b0;
    assign vc_info_o[vc]  = (!front_valid_q[vc] && in_match[vc] && in_head_q) ?
        in_info : pkt_info_q[vc];
    assign vc_branch_o[vc] = '0;
    assign vc_pick_o[vc] = '0;
  end

  // ==========================================================================
  // Multicast regions
  // ==========================================================================

  // Multicast VC v owns slots RegionBase(v) to RegionBase(v) + MaxPkt - 1 and
  // holds one packet, flit k in slot k. Each branch of the packet (a bit of
  // the header's route.cand) reads on its own cursor. Flit k is released
  // when the last branch reads it, so credits stay one per flit.
  function automatic slot_t region_base(input int unsigned vc);
    return SlotBits'(FreeDepth + (vc - UcVcs) * MaxPkt);
  endfunction

  // Per-VC outcome of a read by rd_branch_i, and the write slot of a flit
  logic  [NumVcs-1:0]            mc_keep;
  logic  [NumVcs-1:0]            mc_bypass;
  logic  [NumVcs-1:0]            mc_head;
  logic  [NumVcs-1:0]            mc_tail;
  slot_t [NumVcs-1:0]            mc_read_slot;
  slot_t [NumVcs-1:0]            mc_pick_slot;
  logic  [NumVcs-1:0]            read_safe;
  slot_t [NumVcs-1:0]            mc_write_slot;

  // Region state as seen by the checks at the end, multicast VCs only
  /* verilator lint_off UNUSEDSIGNAL */
  pos_t  [NumVcs-1:0][Ports-1:0] mc_cursor;
  logic  [NumVcs-1:0][Ports-1:0] mc_avail;
  logic  [NumVcs-1:0][Ports-1:0] mc_lowest;
  logic  [NumVcs-1:0][Ports-1:0] mc_live;
  pos_t  [NumVcs-1:0]            mc_stored;
  pos_t  [NumVcs-1:0]            mc_read_pos;
  logic  [NumVcs-1:0]            mc_head_in;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar vc = 0; vc < UcVcs; vc++) begin : g_no_region
    assign mc_keep[vc]       = 1'b0;
    assign mc_bypass[vc]     = 1'b0;
    assign mc_head[vc]       = 1'b0;
    assign mc_tail[vc]       = 1'b0;
    assign mc_read_slot[vc]  = '0;
    assign mc_pick_slot[vc]  = '0;
    assign read_safe[vc]     = front_valid_q[vc];
    assign mc_write_slot[vc] = '0;
    assign mc_cursor[vc]     = '0;
    assign mc_avail[vc]      = '0;
    assign mc_lowest[vc]     = '0;
    assign mc_live[vc]       = '0;
    assign mc_stored[vc]     = '0;
    assign mc_read_pos[vc]   = '0;
    assign mc_head_in[vc]    = 1'b0;
  end

  for (genvar vc = UcVcs; vc < NumVcs; vc++) begin : g_region
    logic         [Ports-1:0]            branch_q;
    pos_t         [Ports-1:0]            cursor_q;
    pos_t                                arrived_q;

    logic                                head_in;
    pos_t                                stored;
    logic         [Ports-1:0]            branch;
    logic         [Ports-1:0][Ports-1:0] below;
    logic         [Ports-1:0]            avail;
    logic         [Ports-1:0]            ready;
    logic         [Ports-1:0]            pick;
    logic         [Ports-1:0]            lowest;
    pos_t                                pick_pos;
    pos_t                                unheld_pos;
    pos_t                                offer_pos;
    pos_t                                read_pos;
    pos_t                                last_pos;
    logic         [Ports-1:0]            at_first;
    logic         [Ports-1:0]            at_last;
    logic         [Ports-1:0]            at_input;
    slot_t        [Ports-1:0]            cursor_slot;
    slot_t                               read_slot_vc;
    wn_hdr_info_t                        info;
    logic                                read_tail;

    // Header in the input register starts the packet
    assign head_in  = in_match[vc] && in_head_q;
    assign stored   = head_in ? '0 : arrived_q;
    assign branch   = head_in ? in_info.route.cand : branch_q;
    assign info     = head_in ? in_info : pkt_info_q[vc];
    assign last_pos = pos_t'(info.len - 1'b1);

    // Cursor order and per-cursor facts, from registers only, so that the
    // late branch grant only selects among them
    always_comb begin
      for (int o = 0; o < Ports; o++) begin
        for (int p = 0; p < Ports; p++) below[o][p] = cursor_q[o] <= cursor_q[p];
        at_first[o]    = cursor_q[o] == '0;
        at_last[o]     = cursor_q[o] == last_pos;
        at_input[o]    = cursor_q[o] == stored;
        avail[o]       = (cursor_q[o] < stored) || (in_match[vc] && at_input[o]);
        cursor_slot[o] = region_base(vc) + SlotBits'(cursor_q[o]);
      end
    end

    // Branches at the lowest cursor among those that hold their VC and can
    // read, and among all live branches
    always_comb begin
      ready = branch & vc_held_i[vc] & avail;
      for (int o = 0; o < Ports; o++) begin
        pick[o]   = ready[o];
        lowest[o] = branch[o];
        for (int p = 0; p < Ports; p++) begin
          if (ready[p] && !below[o][p]) pick[o] = 1'b0;
          if (branch[p] && !below[o][p]) lowest[o] = 1'b0;
        end
      end
    end

    always_comb begin
      pick_pos     = '0;
      unheld_pos   = '0;
      read_pos     = '0;
      read_slot_vc = '0;
      for (int o = 0; o < Ports; o++) begin
        if (pick[o]) pick_pos = pick_pos | cursor_q[o];
        if (branch[o] && !vc_held_i[vc][o]) unheld_pos = unheld_pos | cursor_q[o];
        if (rd_branch_i[o]) begin
          read_pos     = read_pos | cursor_q[o];
          read_slot_vc = read_slot_vc | cursor_slot[o];
        end
      end
    end

    assign offer_pos         = (pick == '0) ? unheld_pos : pick_pos;

    // Without a pick a read is a header read by branches without a VC
    assign vc_ready_o[vc]    = (|pick) || (|(branch & ~vc_held_i[vc]));
    assign vc_head_o[vc]     = (pick == '0) || (pick_pos == '0);
    assign vc_tail_o[vc]     = (pick == '0) ? (last_pos == '0) : (pick_pos == last_pos);
    assign vc_info_o[vc]     = info;
    assign vc_branch_o[vc]   = branch;
    assign vc_pick_o[vc]     = pick;

    assign read_tail         = |(rd_branch_i & at_last);
    assign mc_keep[vc]       = rd_match[vc] && ((lowest & ~rd_branch_i) != '0);
    assign mc_bypass[vc]     = rd_match[vc] && (|(rd_branch_i & at_input));
    assign mc_head[vc]       = rd_match[vc] && (|(rd_branch_i & at_first));
    assign mc_tail[vc]       = rd_match[vc] && read_tail;
    assign mc_read_slot[vc]  = read_slot_vc;
    assign mc_pick_slot[vc]  = region_base(vc) + SlotBits'(offer_pos);
    assign read_safe[vc]     = !(in_match[vc] && offer_pos == stored);
    assign mc_write_slot[vc] = region_base(vc) + SlotBits'(stored);
    assign mc_cursor[vc]     = cursor_q;
    assign mc_avail[vc]      = avail;
    assign mc_lowest[vc]     = lowest;
    assign mc_live[vc]       = branch_q;
    assign mc_stored[vc]     = stored;
    assign mc_read_pos[vc]   = read_pos;
    assign mc_head_in[vc]    = head_in;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        branch_q       <= '0;
        cursor_q       <= '0;
        arrived_q      <= '0;
        pkt_info_q[vc] <= '0;
      end else begin
        if (in_match[vc]) arrived_q <= stored + 1'b1;
        if (head_in) pkt_info_q[vc] <= in_info;
        branch_q <= branch & ~({Ports{rd_match[vc] && read_tail}} & rd_branch_i);
        for (int o = 0; o < Ports; o++) begin
          if (rd_match[vc] && rd_branch_i[o]) cursor_q[o] <= read_tail ? '0 : cursor_q[o] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data array
  // --------------------------------------------------------------------------

  // Every unicast flit is written at the free-list head, bypassed or not, to
  // keep the write port off the grant path. A bypassed flit does not take
  // the slot, so the word is simply overwritten later. A multicast flit is
  // written at its place in its region.
  //
  // The read address follows the offered VC, whatever the switch grants, so
  // that no other input's header reaches it. A read that is not granted, or
  // that meets a write to its slot, returns a word that stage 2 ignores.
  // The macro gives no value on such a meeting, so the read is dropped then.
  // Only a unicast VC without a buffered front or a multicast VC read at its
  // arrival count can meet the write, and both are known from registers.
  word_t ram_rdata;
  logic  ram_we;
  logic  ram_re;
  logic  mc_read;
  logic  mc_bypass_any;
  slot_t offer_slot;
  slot_t read_slot;
  slot_t write_slot;

  assign mc_bypass_any = |mc_bypass;
  assign mc_read       = rd_valid_i && (32'(rd_vc_i) >= UcVcs) && !mc_bypass_any;

  always_comb begin
    offer_slot = offer_front;
    read_slot  = popped.slot;
    write_slot = alloc_slot;
    for (int vc = UcVcs; vc < NumVcs; vc++) begin
      if (offer_i[vc]) offer_slot = mc_pick_slot[vc];
      if (rd_match[vc]) read_slot = mc_read_slot[vc];
      if (in_match[vc]) write_slot = mc_write_slot[vc];
    end
  end

  assign ram_we = in_valid_q && (!in_unicast || free_count_q != '0);
  assign ram_re = |(offer_i & read_safe);

  wn_ram_1r1w #(
      .Depth(Depth),
      .Width(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(write_slot),
      .wdata_i(in_word_q),
      .re_i   (ram_re),
      .raddr_i(offer_slot),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage-2 register, credit and occupancy
  // --------------------------------------------------------------------------

  // A multicast read that leaves a branch behind frees nothing
  logic                       freed;
  logic                       read_is_head;
  logic                       read_is_tail;
  logic                       s2_valid_q;
  logic                       s2_head_q;
  logic                       s2_tail_q;
  logic       [ WnVcBits-1:0] s2_vc_q;
  logic                       s2_bypass_q;
  word_t                      bypass_word_q;
  word_t                      s2_word;
  wn_credit_t                 credit_q;
  logic       [WnCntBits-1:0] occupancy_q;

  assign freed        = rd_valid_i && !(|mc_keep);
  assign read_is_head = bypass_any ? in_head_q : (popped.head || (|mc_head));
  assign read_is_tail = bypass_any ? in_tail_q : (popped.tail || (|mc_tail));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_head_q   <= 1'b0;
      s2_tail_q   <= 1'b0;
      s2_vc_q     <= '0;
      s2_bypass_q <= 1'b0;
      credit_q    <= '0;
      occupancy_q <= '0;
    end else begin
      s2_valid_q  <= rd_valid_i;
      s2_bypass_q <= bypass_any || mc_bypass_any;
      if (rd_valid_i) begin
        s2_vc_q   <= rd_vc_i;
        s2_head_q <= read_is_head;
        s2_tail_q <= read_is_tail;
      end
      credit_q.valid <= freed;
      credit_q.vc    <= freed ? rd_vc_i : '0;
      if (in_flit_i.valid && !freed) occupancy_q <= occupancy_q + 1'b1;
      else if (freed && !in_flit_i.valid) occupancy_q <= occupancy_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) bypass_word_q <= in_word_q;
  end

  assign s2_word = s2_bypass_q ? bypass_word_q : ram_rdata;

  always_comb begin
    s2_flit_o       = '0;
    s2_flit_o.valid = s2_valid_q;
    s2_flit_o.head  = s2_head_q;
    s2_flit_o.tail  = s2_tail_q;
    s2_flit_o.vc    = s2_vc_q;
    s2_flit_o.be    = s2_word[WordWidth-1:FlitWidth];
    s2_flit_o.data  = s2_word[FlitWidth-1:0];
  end

  assign credit_o    = credit_q;
  assign occupancy_o = occupancy_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  int unsigned                   listed;
  int unsigned                   resident;
  logic        [2**WnVcBits-1:0] in_open_q;
  logic        [2**WnVcBits-1:0] out_open_q;
  logic        [2**WnVcBits-1:0] ready_wide;
  logic        [   WnVcBits-1:0] last_rd_vc_q;

  assign ready_wide = (2 ** WnVcBits)'(vc_ready_o);

  // Region flits not yet released: from the lowest live cursor up
  always_comb begin
    listed   = 0;
    resident = 0;
    for (int vc = 0; vc < UcVcs; vc++) listed += 32'(count_q[vc]);
    for (int vc = UcVcs; vc < NumVcs; vc++) begin
      for (int o = 0; o < Ports; o++) begin
        if (mc_live[vc][o] && mc_lowest[vc][o] && !mc_head_in[vc]) begin
          resident += 32'(mc_stored[vc]) - 32'(mc_cursor[vc][o]);
          break;
        end
      end
    end
  end

  // Packet framing seen at the input and at stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q  <= '0;
      out_open_q <= '0;
    end else begin
      if (in_valid_q) in_open_q[in_vc_q] <= !in_tail_q;
      if (s2_valid_q && 32'(s2_vc_q) < UcVcs) out_open_q[s2_vc_q] <= !s2_tail_q;
    end
  end

  always_ff @(posedge clk_i) last_rd_vc_q <= rd_vc_i;

  a_in_vc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_flit_i.valid |-> 32'(in_flit_i.vc) < NumVcs);
  a_rd_vc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> 32'(rd_vc_i) < NumVcs);
  a_rd_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> ready_wide[rd_vc_i]);
  a_alloc_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc == (rd_valid_i ? alloc_read : in_unicast));
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> free_count_q != '0);
  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) listed + 32'(free_count_q) == FreeDepth);
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(occupancy_q) == listed + resident + 32'(in_valid_q));
  a_occupancy_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(occupancy_q) <= Depth);
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freed |=> credit_o.valid);
  a_credit_vc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_o.valid |-> credit_o.vc == last_rd_vc_q);
  a_no_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !freed |=> !credit_o.valid);
  a_in_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_q |-> in_head_q == !in_open_q[in_vc_q]);
  a_out_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_q && 32'(s2_vc_q) < UcVcs |-> s2_head_q == !out_open_q[s2_vc_q]);
  a_offer_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(offer_i));
  a_read_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> offer_i == NumVcs'(1) << rd_vc_i);
  a_read_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pop_any || mc_read) |-> ram_re && offer_slot == read_slot);
  a_one_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(refill_due));
  a_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pop_any || mc_read) && in_valid_q |-> read_slot != write_slot);

  for (genvar vc = 0; vc < UcVcs; vc++) begin : g_vc_assert
    a_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     front_valid_q[vc] == (count_q[vc] != '0));
    a_second :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     second_valid_q[vc] |-> count_q[vc] >= CountBits'(2));
  end

  for (genvar vc = UcVcs; vc < NumVcs; vc++) begin : g_region_assert
    logic [Ports-1:0] same_pos;

    always_comb begin
      for (int o = 0; o < Ports; o++) same_pos[o] = mc_cursor[vc][o] == mc_read_pos[vc];
    end

    // Every reader is a live branch whose flit is there, at one shared cursor
    a_read_branches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_match[vc] |-> rd_branch_i != '0 &&
                     (rd_branch_i & ~vc_branch_o[vc]) == '0 &&
                     (rd_branch_i & ~mc_avail[vc]) == '0 && (rd_branch_i & ~same_pos) == '0);
    a_header_into_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mc_head_in[vc] |-> mc_live[vc] == '0);
    a_region_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_match[vc] |-> 32'(mc_stored[vc]) < MaxPkt);
  end
`endif

endmodule
