// ============================================================================
// wn_inbuf.sv : router input buffer with per-VC linked lists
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
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  flit_t                                        in_flit_i,
    output wn_pkg::wn_credit_t                           credit_o,
    output logic                 [           NumVcs-1:0] vc_ready_o,
    output logic                 [           NumVcs-1:0] vc_head_o,
    output wn_pkg::wn_hdr_info_t [           NumVcs-1:0] vc_info_o,
    input  logic                                         rd_valid_i,
    input  logic                 [ wn_pkg::WnVcBits-1:0] rd_vc_i,
    output flit_t                                        s2_flit_o,
    output logic                 [wn_pkg::WnCntBits-1:0] occupancy_o
);

  import wn_pkg::*;

  localparam int unsigned FlitWidth = Cfg.flit_width;
  localparam int unsigned WordWidth = FlitWidth + FlitWidth / 8;
  localparam int unsigned SlotBits = (Depth <= 2) ? 1 : $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [WordWidth-1:0] word_t;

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
  count_t                    count_q       [NumVcs];
  slot_t                     tail_slot_q   [NumVcs];
  logic                      front_valid_q [NumVcs];
  elem_t                     front_q       [NumVcs];
  logic                      second_valid_q[NumVcs];
  elem_t                     second_q      [NumVcs];
  wn_hdr_info_t              pkt_info_q    [NumVcs];

  // Packed so that synthesis keeps it in flops. It refuses to infer a memory
  // of more than 4,096 bits, which the largest buffers would need.
  elem_t        [ Depth-1:0] link_q;

  // --------------------------------------------------------------------------
  // Read request decode
  // --------------------------------------------------------------------------

  logic         [NumVcs-1:0] rd_match;
  logic         [NumVcs-1:0] pop;
  logic         [NumVcs-1:0] bypass;
  logic         [NumVcs-1:0] arrive;
  logic                      bypass_any;
  logic                      pop_any;
  logic                      alloc;
  elem_t                     popped;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_rd_match
    assign rd_match[vc] = rd_valid_i && (rd_vc_i == WnVcBits'(vc));
    assign pop[vc]      = rd_match[vc] && front_valid_q[vc];
    assign bypass[vc]   = rd_match[vc] && !front_valid_q[vc];
    assign arrive[vc]   = in_match[vc] && !bypass[vc];
  end

  assign bypass_any = |bypass;
  assign pop_any    = |pop;
  assign alloc      = in_valid_q && !bypass_any;

  always_comb begin
    popped = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (pop[vc]) popped = popped | front_q[vc];
    end
  end

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------

  slot_t  free_slot_q  [Depth];
  slot_t  free_rd_q;
  slot_t  free_wr_q;
  count_t free_count_q;
  slot_t  alloc_slot;

  function automatic slot_t next_slot(input slot_t slot);
    return (slot == SlotBits'(Depth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Slot numbers past Depth are never used, so the selects below leave them out
  always_comb begin
    alloc_slot = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      if (free_rd_q == SlotBits'(slot)) alloc_slot = free_slot_q[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Depth; slot++) free_slot_q[slot] <= SlotBits'(slot);
      free_rd_q    <= '0;
      free_wr_q    <= '0;
      free_count_q <= CountBits'(Depth);
    end else begin
      if (alloc) free_rd_q <= next_slot(free_rd_q);
      if (pop_any) begin
        free_slot_q[free_wr_q] <= popped.slot;
        free_wr_q              <= next_slot(free_wr_q);
      end
      if (alloc && !pop_any) free_count_q <= free_count_q - 1'b1;
      else if (pop_any && !alloc) free_count_q <= free_count_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Link array and refill
  // --------------------------------------------------------------------------

  // Only the VC read on the last edge can lack its second element while more
  // follow, so one lookup per cycle keeps every VC topped up.
  elem_t              arriving;
  logic  [NumVcs-1:0] refill_due;
  slot_t              refill_from;
  elem_t              refill;
  logic               link_we;
  slot_t              link_addr;

  assign arriving = '{slot: alloc_slot, head: in_head_q, tail: in_tail_q, info: in_info};

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_short
    assign refill_due[vc] = front_valid_q[vc] && !second_valid_q[vc] &&
        (count_q[vc] > CountBits'(1));
  end

  always_comb begin
    refill_from = '0;
    link_addr   = '0;
    link_we     = 1'b0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (refill_due[vc]) refill_from = refill_from | front_q[vc].slot;
      if (in_match[vc]) begin
        link_addr = tail_slot_q[vc];
        link_we   = front_valid_q[vc];
      end
    end
  end

  always_comb begin
    refill = '0;
    for (int slot = 0; slot < Depth; slot++) begin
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

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    logic  all_visible;
    logic  front_load;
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
      front_load     = 1'b0;

      if (pop[vc]) begin
        front_load = 1'b1;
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
        front_load    = arrive[vc];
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

        // The packet summary follows the header to the front, bypass included
        if (front_load && front_valid_d && front_d.head) pkt_info_q[vc] <= front_d.info;
        else if (bypass[vc] && in_head_q) pkt_info_q[vc] <= in_info;
      end
    end

    // ------------------------------------------------------------------------
    // Stage-1 view
    // ------------------------------------------------------------------------

    assign vc_ready_o[vc] = front_valid_q[vc] || in_match[vc];
    assign vc_head_o[vc] = front_valid_q[vc] ? front_q[vc].head : in_head_q;
    assign vc_info_o[vc]  = (!front_valid_q[vc] && in_match[vc] && in_head_q) ?
        in_info : pkt_info_q[vc];
  end

  // --------------------------------------------------------------------------
  // Data array
  // --------------------------------------------------------------------------

  // Every arriving flit is written at the free-list head, bypassed or not,
  // to keep the write port off the grant path. A bypassed flit does not take
  // the slot, so the word is simply overwritten later.
  word_t ram_rdata;

  wn_ram_1r1w #(
      .Depth(Depth),
      .Width(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (in_valid_q && (free_count_q != '0)),
      .waddr_i(alloc_slot),
      .wdata_i(in_word_q),
      .re_i   (pop_any),
      .raddr_i(popped.slot),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage-2 register, credit and occupancy
  // --------------------------------------------------------------------------

  logic                       s2_valid_q;
  logic                       s2_head_q;
  logic                       s2_tail_q;
  logic       [ WnVcBits-1:0] s2_vc_q;
  logic                       s2_bypass_q;
  word_t                      bypass_word_q;
  word_t                      s2_word;
  wn_credit_t                 credit_q;
  logic       [WnCntBits-1:0] occupancy_q;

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
      s2_bypass_q <= bypass_any;
      if (rd_valid_i) begin
        s2_vc_q   <= rd_vc_i;
        s2_head_q <= bypass_any ? in_head_q : popped.head;
        s2_tail_q <= bypass_any ? in_tail_q : popped.tail;
      end
      credit_q.valid <= rd_valid_i;
      credit_q.vc    <= rd_valid_i ? rd_vc_i : '0;
      if (in_flit_i.valid && !rd_valid_i) occupancy_q <= occupancy_q + 1'b1;
      else if (rd_valid_i && !in_flit_i.valid) occupancy_q <= occupancy_q - 1'b1;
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
  logic        [2**WnVcBits-1:0] in_open_q;
  logic        [2**WnVcBits-1:0] out_open_q;
  logic        [2**WnVcBits-1:0] ready_wide;
  logic        [   WnVcBits-1:0] last_rd_vc_q;

  assign ready_wide = (2 ** WnVcBits)'(vc_ready_o);

  always_comb begin
    listed = 0;
    for (int vc = 0; vc < NumVcs; vc++) listed += 32'(count_q[vc]);
  end

  // Packet framing seen at the input and at stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q  <= '0;
      out_open_q <= '0;
    end else begin
      if (in_valid_q) in_open_q[in_vc_q] <= !in_tail_q;
      if (s2_valid_q) out_open_q[s2_vc_q] <= !s2_tail_q;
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
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> free_count_q != '0);
  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) listed + 32'(free_count_q) == Depth);
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(occupancy_q) == listed + 32'(in_valid_q));
  a_occupancy_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(occupancy_q) <= Depth);
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |=> credit_o.valid);
  a_credit_vc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_o.valid |-> credit_o.vc == last_rd_vc_q);
  a_no_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_valid_i |=> !credit_o.valid);
  a_in_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_q |-> in_head_q == !in_open_q[in_vc_q]);
  a_out_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_q |-> s2_head_q == !out_open_q[s2_vc_q]);
  a_one_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(refill_due));
  a_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_any && in_valid_q |-> popped.slot != alloc_slot);

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_assert
    a_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     front_valid_q[vc] == (count_q[vc] != '0));
    a_second :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     second_valid_q[vc] |-> count_q[vc] >= CountBits'(2));
  end
`endif

endmodule
