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
    output logic                 [            NumVcs-1:0]                         vc_arrival_o,
    output logic                 [            NumVcs-1:0]                         vc_stored_head_o,
    output wn_pkg::wn_hdr_info_t [            NumVcs-1:0]                         vc_stored_info_o,
    output wn_pkg::wn_hdr_info_t                                                  in_info_o,
    // The front packet is a reduction partial, beside vc_stored_info_o and
    // in_info_o. Zero on multicast VCs, and everywhere when red_slots is 0.
    output logic                 [            NumVcs-1:0]                         vc_stored_part_o,
    output logic                                                                  in_part_o,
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
  localparam bit RedVc = Cfg.red_slots != 0;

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
    logic         part;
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
  logic                        in_part;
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

  // A partial is told from its type in the same register, beside the
  // summary, and kept with it per slot
  assign in_part = RedVc && (hdr_of(in_word_q[WnHdrBits-1:0]).ptype == WnPktRedPartial);

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_in_match
    assign in_match[vc] = in_valid_q && (in_vc_q == WnVcBits'(vc));
  end

  // --------------------------------------------------------------------------
  // Per-VC list state
  // --------------------------------------------------------------------------

  // Each VC keeps its first two elements in flops (front and second) so that
  // stage 1 never looks through the link array. The second is present
  // whenever the list holds two or more, and elements past it are taken from
  // link_q as reads move them up.
  count_t                       count_q       [ UcVcs];
  slot_t                        tail_slot_q   [ UcVcs];
  logic                         front_valid_q [ UcVcs];
  elem_t                        front_q       [ UcVcs];
  logic                         second_valid_q[ UcVcs];
  elem_t                        second_q      [ UcVcs];
  wn_hdr_info_t                 pkt_info_q    [NumVcs];
  logic                         pkt_part_q    [ UcVcs];

  // Packed so that synthesis keeps it in flops. It refuses to infer a memory
  // of more than 4,096 bits, which the largest buffers would need.
  elem_t        [FreeDepth-1:0] link_q;

  // --------------------------------------------------------------------------
  // Pending read
  // --------------------------------------------------------------------------

  // The switch grant settles late in stage 1, so a unicast read only sets
  // pend_q. The list and the free list take the read on the next edge, and
  // the stage-1 view below already leaves the read flit out.
  logic         [   NumVcs-1:0] rd_match;
  logic         [    UcVcs-1:0] pend_q;
  logic                         pend_any;
  elem_t                        pend_front;
  logic                         in_unicast;

  assign in_unicast = in_valid_q && (32'(in_vc_q) < UcVcs);

  // The read VC is the offered one, so the late grant meets only the offer
  // here and never the decode of rd_vc_i
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_rd_match
    assign rd_match[vc] = rd_valid_i && offer_i[vc];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= rd_match[UcVcs-1:0];
    end
  end

  assign pend_any = |pend_q;

  always_comb begin
    pend_front = '0;
    for (int vc = 0; vc < UcVcs; vc++) begin
      if (pend_q[vc]) pend_front = pend_front | front_q[vc];
    end
  end

  // --------------------------------------------------------------------------
  // Stage-1 view
  // --------------------------------------------------------------------------

  // The front after the pending read has its valid and head flags and its
  // packet summary in registers of their own, loaded through the grant, so
  // that stage 1 starts from flops. Its slot and tail are needed only late
  // and are selected by pend_q.
  logic         [UcVcs-1:0] view_valid_q;
  logic         [UcVcs-1:0] view_head_q;
  elem_t        [UcVcs-1:0] view;
  logic         [UcVcs-1:0] view_head;
  logic         [UcVcs-1:0] view_tail;
  wn_hdr_info_t [UcVcs-1:0] view_info;
  logic         [UcVcs-1:0] view_part;

  for (genvar vc = 0; vc < UcVcs; vc++) begin : g_view
    assign view[vc] = pend_q[vc] ? second_q[vc] : front_q[vc];
    assign view_head[vc] = view_valid_q[vc] ? view_head_q[vc] : in_head_q;
    assign view_tail[vc] = view_valid_q[vc] ? view[vc].tail : in_tail_q;
    assign view_info[vc]  = (!view_valid_q[vc] && in_match[vc] && in_head_q) ? in_info :
        pkt_info_q[vc];
    assign view_part[vc]  = (!view_valid_q[vc] && in_match[vc] && in_head_q) ? in_part :
        pkt_part_q[vc];

    assign vc_ready_o[vc] = view_valid_q[vc] || in_match[vc];
    assign vc_head_o[vc] = view_head[vc];
    assign vc_tail_o[vc] = 1'b0;
    assign vc_info_o[vc] = view_info[vc];
    assign vc_arrival_o[vc] = !view_valid_q[vc] && in_match[vc] && in_head_q;
    assign vc_stored_head_o[vc] = view_valid_q[vc] && view_head_q[vc];
    assign vc_stored_info_o[vc] = pkt_info_q[vc];
    assign vc_stored_part_o[vc] = pkt_part_q[vc];
    assign vc_branch_o[vc] = '0;
    assign vc_pick_o[vc] = '0;
  end

  // Header summary of the input register for VC allocation
  assign in_info_o = in_info;
  assign in_part_o = in_part;

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------

  // Every unicast flit takes a slot, read in its arrival cycle or not, and a
  // read slot comes back one edge after its grant.
  slot_t     free_slot_q  [FreeDepth];
  free_ptr_t free_rd_q;
  free_ptr_t free_wr_q;
  count_t    free_count_q;
  slot_t     alloc_slot;
  slot_t     offer_front;

  always_comb begin
    offer_front = '0;
    for (int vc = 0; vc < UcVcs; vc++) begin
      if (offer_i[vc]) offer_front = offer_front | view[vc].slot;
    end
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
      if (in_unicast) free_rd_q <= next_slot(free_rd_q);
      if (pend_any) begin
        free_slot_q[free_wr_q] <= pend_front.slot;
        free_wr_q              <= next_slot(free_wr_q);
      end
      if (in_unicast && !pend_any) free_count_q <= free_count_q - 1'b1;
      else if (pend_any && !in_unicast) free_count_q <= free_count_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Link array and refill
  // --------------------------------------------------------------------------

  // A read moves the second element up and takes the new second from the
  // link entry of its slot, so one lookup per cycle serves the read VC.
  elem_t                arriving;
  slot_t                refill_from;
  elem_t                refill;
  logic                 link_we;
  logic  [FreeBits-1:0] link_addr;

  assign arriving = '{slot: alloc_slot, head: in_head_q, tail: in_tail_q, part: in_part,
                      info: in_info};

  always_comb begin
    refill_from = '0;
    link_addr   = '0;
    link_we     = 1'b0;
    for (int vc = 0; vc < UcVcs; vc++) begin
      if (pend_q[vc]) refill_from = refill_from | second_q[vc].slot;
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

  // A flit that arrives while its VC's only element leaves links itself to
  // the slot being freed. That entry is dead and is rewritten before any use.
  always_ff @(posedge clk_i) begin
    if (link_we) link_q[link_addr] <= arriving;
  end

  // --------------------------------------------------------------------------
  // Front and second update
  // --------------------------------------------------------------------------

  for (genvar vc = 0; vc < UcVcs; vc++) begin : g_vc
    logic         front_valid_d;
    elem_t        front_d;
    logic         second_valid_d;
    elem_t        second_d;
    wn_hdr_info_t info_d;
    logic         part_d;

    always_comb begin
      front_valid_d  = front_valid_q[vc];
      front_d        = front_q[vc];
      second_valid_d = second_valid_q[vc];
      second_d       = second_q[vc];

      if (pend_q[vc]) begin
        if (!second_valid_q[vc]) begin
          front_valid_d = in_match[vc];
          front_d       = arriving;
        end else begin
          front_d = second_q[vc];
          if (count_q[vc] > CountBits'(2)) begin
            second_d = refill;
          end else begin
            second_valid_d = in_match[vc];
            second_d       = arriving;
          end
        end
      end else if (!front_valid_q[vc]) begin
        front_valid_d = in_match[vc];
        front_d       = arriving;
      end else if (!second_valid_q[vc] && in_match[vc]) begin
        second_valid_d = 1'b1;
        second_d       = arriving;
      end

      info_d = (rd_match[vc] && second_valid_d && second_d.head) ? second_d.info : view_info[vc];
      part_d = (rd_match[vc] && second_valid_d && second_d.head) ? second_d.part : view_part[vc];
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
        pkt_part_q[vc]     <= 1'b0;
        view_valid_q[vc]   <= 1'b0;
        view_head_q[vc]    <= 1'b0;
      end else begin
        if (in_match[vc] && !pend_q[vc]) count_q[vc] <= count_q[vc] + 1'b1;
        else if (pend_q[vc] && !in_match[vc]) count_q[vc] <= count_q[vc] - 1'b1;
        if (in_match[vc]) tail_slot_q[vc] <= alloc_slot;

        front_valid_q[vc]  <= front_valid_d;
        front_q[vc]        <= front_d;
        second_valid_q[vc] <= second_valid_d;
        second_q[vc]       <= second_d;
        pkt_info_q[vc]     <= info_d;
        pkt_part_q[vc]     <= part_d;
        view_valid_q[vc]   <= rd_match[vc] ? second_valid_d : front_valid_d;
        view_head_q[vc]    <= rd_match[vc] ? second_d.head : front_d.head;
      end
    end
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
  logic  [NumVcs-1:0]            rd_bypass;
  logic  [NumVcs-1:0]            rd_head;
  logic  [NumVcs-1:0]            rd_tail;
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
    assign rd_bypass[vc]     = !view_valid_q[vc];
    assign rd_head[vc]       = view_head[vc];
    assign rd_tail[vc]       = view_tail[vc];
    assign mc_read_slot[vc]  = '0;
    assign mc_pick_slot[vc]  = '0;
    assign read_safe[vc]     = view_valid_q[vc];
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

    assign read_tail         = vc_tail_o[vc];
    assign mc_keep[vc]       = rd_match[vc] && ((lowest & ~rd_branch_i) != '0);
    assign rd_bypass[vc]     = offer_pos == stored;
    assign rd_head[vc]       = vc_head_o[vc];
    assign rd_tail[vc]       = vc_tail_o[vc];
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

  // Stored summary and arrival flag of a multicast VC for VC allocation. A
  // multicast header is never stored at the front without having waited,
  // because it enters an empty region.
  for (genvar vc = UcVcs; vc < NumVcs; vc++) begin : g_region_alloc
    assign vc_arrival_o[vc]     = mc_head_in[vc];
    assign vc_stored_head_o[vc] = 1'b0;
    assign vc_stored_info_o[vc] = pkt_info_q[vc];
    assign vc_stored_part_o[vc] = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Data array
  // --------------------------------------------------------------------------

  // Every unicast flit is written at the free-list head, bypassed or not. A
  // multicast flit is written at its place in its region.
  //
  // The read address follows the offered VC, whatever the switch grants, so
  // that no other input's header reaches it. A read that is not granted
  // returns a word that stage 2 ignores. The macro gives no value for a slot
  // written on the same edge, so no read is issued while the front is still
  // in the input register. Both cases are known from registers.
  word_t                ram_rdata;
  logic                 ram_we;
  logic                 ram_re;
  logic                 mc_read;
  slot_t                offer_slot;
  slot_t                read_slot;
  slot_t                write_slot;

  // Flags of the offered VC's next flit, ready before the grant, which then
  // only loads them
  logic                 offer_bypass;
  logic  [WnVcBits-1:0] offer_vc;
  logic                 read_is_head;
  logic                 read_is_tail;

  always_comb begin
    offer_bypass = 1'b0;
    offer_vc     = '0;
    read_is_head = 1'b0;
    read_is_tail = 1'b0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (offer_i[vc]) begin
        offer_bypass = rd_bypass[vc];
        offer_vc     = WnVcBits'(vc);
        read_is_head = rd_head[vc];
        read_is_tail = rd_tail[vc];
      end
    end
  end

  assign mc_read = rd_valid_i && (32'(rd_vc_i) >= UcVcs) && !offer_bypass;

  always_comb begin
    offer_slot = offer_front;
    read_slot  = '0;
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
  logic                       s2_valid_q;
  logic                       s2_head_q;
  logic                       s2_tail_q;
  logic       [ WnVcBits-1:0] s2_vc_q;
  logic                       s2_bypass_q;
  word_t                      bypass_word_q;
  word_t                      s2_word;
  wn_credit_t                 credit_q;
  logic       [WnCntBits-1:0] uncredited_q;

  assign freed = rd_valid_i && !(|mc_keep);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_head_q    <= 1'b0;
      s2_tail_q    <= 1'b0;
      s2_vc_q      <= '0;
      s2_bypass_q  <= 1'b0;
      credit_q     <= '0;
      uncredited_q <= '0;
    end else begin
      s2_valid_q  <= rd_valid_i;
      s2_bypass_q <= rd_valid_i && offer_bypass;
      if (rd_valid_i) begin
        s2_vc_q   <= offer_vc;
        s2_head_q <= read_is_head;
        s2_tail_q <= read_is_tail;
      end
      credit_q.valid <= freed;
      credit_q.vc    <= freed ? offer_vc : '0;
      uncredited_q   <= uncredited_q + WnCntBits'(in_flit_i.valid) - WnCntBits'(credit_q.valid);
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
  // The count follows the credit register rather than the grant, so the
  // grant meets no adder. The credit on credit_o is taken off here.
  assign occupancy_o = uncredited_q - WnCntBits'(credit_q.valid);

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
  logic                          freed_q;
  logic                          armed_q;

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

  // Read of the cycle before, for its credit
  always_ff @(posedge clk_i) last_rd_vc_q <= rd_vc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      freed_q <= freed;
      armed_q <= 1'b1;
    end
  end

  // Rules of every unicast VC, one bit each
  logic [UcVcs-1:0] vc_front;
  logic [UcVcs-1:0] vc_second;
  logic [UcVcs-1:0] vc_view_valid;
  logic [UcVcs-1:0] vc_view_head;
  logic [UcVcs-1:0] vc_second_linked;
  logic [UcVcs-1:0] vc_pend_listed;

  always_comb begin
    for (int vc = 0; vc < UcVcs; vc++) begin
      vc_front[vc] = front_valid_q[vc] == (count_q[vc] != '0);
      vc_second[vc] = second_valid_q[vc] == (count_q[vc] >= CountBits'(2));
      vc_view_valid[vc] = view_valid_q[vc] == (pend_q[vc] ? second_valid_q[vc] : front_valid_q[vc]);
      vc_view_head[vc] = !view_valid_q[vc] || view_head_q[vc] == view[vc].head;
      vc_second_linked[vc] = !second_valid_q[vc] ||
          link_q[FreeBits'(front_q[vc].slot)] == second_q[vc];
      vc_pend_listed[vc] = !pend_q[vc] || front_valid_q[vc];
    end
  end

  logic offer_single;
  logic pend_single;

  assign offer_single = $onehot0(offer_i);
  assign pend_single  = $onehot0(pend_q);

  a_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!in_flit_i.valid || 32'(in_flit_i.vc) < NumVcs) &&
                   (!in_unicast || free_count_q != '0));

  // Read request and the buffer access it makes
  a_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!rd_valid_i || (32'(rd_vc_i) < NumVcs && ready_wide[rd_vc_i] &&
                                    offer_i == NumVcs'(1) << rd_vc_i &&
                                    (offer_bypass || ram_re))) &&
                   (!mc_read || (ram_re && offer_slot == read_slot)) &&
                   (!(ram_re && ram_we) || offer_slot != write_slot) && offer_single &&
                   pend_single);

  // Slot and flit counts, and one credit for each freed flit on the next
  // cycle and for its VC
  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   listed + 32'(free_count_q) == FreeDepth &&
                   32'(occupancy_o) == listed - 32'(pend_any) + resident + 32'(in_valid_q) &&
                   32'(occupancy_o) <= Depth && (!armed_q || credit_o.valid == freed_q) &&
                   (!credit_o.valid || credit_o.vc == last_rd_vc_q));

  a_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!in_valid_q || in_head_q == !in_open_q[in_vc_q]) &&
                   (!(s2_valid_q && 32'(s2_vc_q) < UcVcs) || s2_head_q == !out_open_q[s2_vc_q]));

  a_vc_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &{vc_front, vc_second, vc_view_valid, vc_view_head, vc_second_linked,
                     vc_pend_listed});

  // Every reader is a live branch whose flit is there, at one shared cursor
  if (McVcs > 0) begin : g_region_check
    logic [NumVcs-1:0] read_branches;
    logic [NumVcs-1:0] header_into_empty;
    logic [NumVcs-1:0] bound;
    logic [ Ports-1:0] same_pos;

    always_comb begin
      same_pos          = '0;
      read_branches     = '1;
      header_into_empty = '1;
      bound             = '1;
      for (int vc = UcVcs; vc < NumVcs; vc++) begin
        for (int o = 0; o < Ports; o++) same_pos[o] = mc_cursor[vc][o] == mc_read_pos[vc];
        read_branches[vc] = !rd_match[vc] || (rd_branch_i != '0 &&
            (rd_branch_i & ~vc_branch_o[vc]) == '0 && (rd_branch_i & ~mc_avail[vc]) == '0 &&
            (rd_branch_i & ~same_pos) == '0);
        header_into_empty[vc] = !mc_head_in[vc] || mc_live[vc] == '0;
        bound[vc] = !in_match[vc] || 32'(mc_stored[vc]) < MaxPkt;
      end
    end

    a_region :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     &{read_branches, header_into_empty, bound});
  end
`endif

endmodule
