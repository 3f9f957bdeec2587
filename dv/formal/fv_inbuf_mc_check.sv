// ============================================================================
// fv_inbuf_mc_check.sv : multicast region and credit properties
// ============================================================================

module fv_inbuf_mc_check #(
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
    parameter int unsigned Depth = wn_pkg::buf_depth(Cfg),
    parameter int unsigned MaxLen = wn_pkg::max_pkt(Cfg),
    parameter logic [Cfg.flit_width-1:0] DataMask = '1
) (
    input logic                                                                clk_i,
    input logic                                                                rst_ni,
    input flit_t                                                               in_flit_i,
    input wn_pkg::wn_credit_t                                                  credit_o,
    input logic               [            NumVcs-1:0]                         vc_ready_o,
    input logic               [            NumVcs-1:0]                         vc_head_o,
    input logic               [            NumVcs-1:0]                         vc_tail_o,
    input logic               [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_branch_o,
    input logic               [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_pick_o,
    input logic               [            NumVcs-1:0][wn_pkg::WnNumPorts-1:0] vc_held_i,
    input logic               [            NumVcs-1:0]                         offer_i,
    input logic                                                                rd_valid_i,
    input logic               [  wn_pkg::WnVcBits-1:0]                         rd_vc_i,
    input logic               [wn_pkg::WnNumPorts-1:0]                         rd_branch_i,
    input flit_t                                                               s2_flit_o,
    input logic               [ wn_pkg::WnCntBits-1:0]                         occupancy_o
);

  import wn_pkg::*;

  localparam int unsigned Ports = WnNumPorts;
  localparam int unsigned MaxPkt = max_pkt(Cfg);
  localparam int unsigned McVcs = 2 * Cfg.vc_mcast;
  localparam int unsigned UcVcs = NumVcs - McVcs;
  localparam int unsigned Regions = (McVcs == 0) ? 1 : McVcs;
  localparam int unsigned UcSlots = Depth - McVcs * MaxPkt;
  localparam int unsigned PosBits = $clog2(MaxPkt + 1);
  localparam int unsigned McBits = (Regions <= 1) ? 1 : $clog2(Regions);

  typedef logic [WnCntBits-1:0] count_t;
  typedef logic [PosBits-1:0] pos_t;
  typedef logic [Ports-1:0] branch_t;
  localparam int unsigned WordBits = $countones(DataMask);

  typedef logic [WordBits-1:0] word_t;

  // Only the compared data bits are kept
  function automatic word_t pack(input logic [Cfg.flit_width-1:0] data);
    word_t word;
    int    bit_index;
    word      = '0;
    bit_index = 0;
    for (int i = 0; i < Cfg.flit_width; i++) begin
      if (DataMask[i]) begin
        word[bit_index] = data[i];
        bit_index++;
      end
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Input decode
  // --------------------------------------------------------------------------

  wn_hdr_t                in_hdr;
  logic                   in_valid;
  logic    [WnVcBits-1:0] in_vc;
  logic                   in_vc_ok;
  logic                   in_mc;
  logic    [  McBits-1:0] in_region;
  logic                   rd_vc_ok;
  logic                   rd_mc;
  logic    [  McBits-1:0] rd_region;

  assign in_hdr    = hdr_of(in_flit_i.data[WnHdrBits-1:0]);
  assign in_valid  = in_flit_i.valid;
  assign in_vc     = in_flit_i.vc;
  assign in_vc_ok  = 32'(in_vc) < NumVcs;
  assign in_mc     = in_vc_ok && 32'(in_vc) >= UcVcs;
  assign in_region = McBits'(32'(in_vc) - UcVcs);
  assign rd_vc_ok  = 32'(rd_vc_i) < NumVcs;
  assign rd_mc     = rd_valid_i && rd_vc_ok && 32'(rd_vc_i) >= UcVcs;
  assign rd_region = McBits'(32'(rd_vc_i) - UcVcs);

  // --------------------------------------------------------------------------
  // Upstream model
  // --------------------------------------------------------------------------

  // The sender charges a whole packet when the header leaves, against the
  // shared pool for a unicast VC and against the VC's own region for a
  // multicast VC, and admits a multicast header only to an empty region.
  logic   [ NumVcs-1:0]                up_busy_q;
  logic   [ NumVcs-1:0][WnLenBits-1:0] up_left_q;
  count_t                              up_shared_q;
  count_t [Regions-1:0]                up_region_q;
  count_t                              up_unsent;
  count_t                              up_region_total;
  logic                                credit_mc;
  logic   [ McBits-1:0]                credit_region;
  count_t                              in_charge;

  always_comb begin
    up_unsent       = '0;
    up_region_total = '0;
    for (int vc = 0; vc < NumVcs; vc++) up_unsent += count_t'(up_left_q[vc]);
    for (int m = 0; m < McVcs; m++) up_region_total += up_region_q[m];
  end

  assign credit_mc     = credit_o.valid && 32'(credit_o.vc) >= UcVcs;
  assign credit_region = McBits'(32'(credit_o.vc) - UcVcs);
  assign in_charge     = (in_valid && in_flit_i.head) ? count_t'(in_hdr.len) : count_t'(0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_busy_q   <= '0;
      up_left_q   <= '0;
      up_shared_q <= count_t'(UcSlots);
      up_region_q <= {Regions{count_t'(MaxPkt)}};
    end else begin
      up_shared_q <= up_shared_q + count_t'(credit_o.valid && !credit_mc)
                     - (in_mc ? count_t'(0) : in_charge);
      for (int m = 0; m < McVcs; m++) begin
        up_region_q[m] <= up_region_q[m]
                          + count_t'(credit_mc && credit_region == McBits'(m))
                          - ((in_mc && in_region == McBits'(m)) ? in_charge : count_t'(0));
      end
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (in_valid && 32'(in_vc) == vc) begin
          up_busy_q[vc] <= !in_flit_i.tail;
          up_left_q[vc] <= in_flit_i.head ? in_hdr.len - 1'b1 : up_left_q[vc] - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------

  // A flit arrives at the buffer one cycle after it is on in_flit_i
  flit_t                inreg_q;
  wn_hdr_t              inreg_hdr;
  logic                 inreg_mc;
  logic    [McBits-1:0] inreg_region;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inreg_q <= '0;
    else inreg_q <= in_flit_i;
  end

  assign inreg_hdr    = hdr_of(inreg_q.data[WnHdrBits-1:0]);
  assign inreg_mc     = inreg_q.valid && 32'(inreg_q.vc) >= UcVcs && 32'(inreg_q.vc) < NumVcs;
  assign inreg_region = McBits'(32'(inreg_q.vc) - UcVcs);

  // --------------------------------------------------------------------------
  // Region model
  // --------------------------------------------------------------------------

  // Per multicast VC: packet length, flits arrived, live branches, a cursor
  // per branch, flits released and the masked flits of the packet. The
  // "now" values include a flit in the input register this cycle.
  pos_t    [Regions-1:0]             mc_len_q;
  pos_t    [Regions-1:0]             mc_arrived_q;
  branch_t [Regions-1:0]             mc_live_q;
  pos_t    [Regions-1:0][ Ports-1:0] mc_cursor_q;
  pos_t    [Regions-1:0]             mc_released_q;
  word_t   [Regions-1:0][MaxPkt-1:0] mc_word_q;
  branch_t [Regions-1:0]             mc_held_q;

  logic    [Regions-1:0]             mc_start;
  logic    [Regions-1:0]             mc_arrive;
  pos_t    [Regions-1:0]             mc_len_now;
  pos_t    [Regions-1:0]             mc_arrived_now;
  branch_t [Regions-1:0]             mc_live_now;
  pos_t    [Regions-1:0]             mc_released_now;
  branch_t [Regions-1:0]             mc_avail;
  pos_t    [Regions-1:0]             mc_low_avail;
  branch_t [Regions-1:0]             mc_pick;
  logic    [Regions-1:0]             mc_ready;
  pos_t    [Regions-1:0]             mc_index;

  for (genvar m = 0; m < Regions; m++) begin : g_region
    localparam int unsigned Vc = UcVcs + m;

    assign mc_start[m] = McVcs != 0 && inreg_mc && inreg_q.head && inreg_region == McBits'(m);
    assign mc_arrive[m] = McVcs != 0 && inreg_mc && inreg_region == McBits'(m);
    assign mc_len_now[m] = mc_start[m] ? pos_t'(inreg_hdr.len) : mc_len_q[m];
    assign mc_arrived_now[m] = (mc_start[m] ? pos_t'(0) : mc_arrived_q[m]) + pos_t'(mc_arrive[m]);
    assign mc_live_now[m] = mc_start[m] ? branch_t'(inreg_hdr.route.cand) : mc_live_q[m];
    assign mc_released_now[m] = mc_start[m] ? pos_t'(0) : mc_released_q[m];

    // Held branches whose next flit has arrived, and the lowest of them
    always_comb begin
      mc_low_avail[m] = pos_t'(MaxPkt);
      for (int b = 0; b < Ports; b++) begin
        mc_avail[m][b] = vc_held_i[Vc][b] && mc_live_now[m][b] &&
            mc_cursor_q[m][b] < mc_arrived_now[m];
        if (mc_avail[m][b] && mc_cursor_q[m][b] < mc_low_avail[m])
          mc_low_avail[m] = mc_cursor_q[m][b];
      end
      for (int b = 0; b < Ports; b++)
      mc_pick[m][b] = mc_avail[m][b] && mc_cursor_q[m][b] == mc_low_avail[m];
    end

    assign mc_ready[m] = |mc_pick[m] ||
        (mc_arrived_now[m] != '0 && |(mc_live_now[m] & ~vc_held_i[Vc]));
    assign mc_index[m] = |mc_pick[m] ? mc_low_avail[m] : pos_t'(0);
  end

  // Read of this cycle
  pos_t                rd_index;
  branch_t             rd_live;
  branch_t             live_next;
  pos_t    [Ports-1:0] cursor_next;
  pos_t                low_next;
  logic                mc_release;
  word_t               rd_word;

  always_comb begin
    rd_index = '0;
    for (int b = Ports - 1; b >= 0; b--) if (rd_branch_i[b]) rd_index = mc_cursor_q[rd_region][b];
    rd_live     = mc_live_now[rd_region];

    // Readers step their cursors, and a reader of the tail leaves
    live_next   = rd_live;
    cursor_next = mc_cursor_q[rd_region];
    for (int b = 0; b < Ports; b++) begin
      if (rd_branch_i[b] && rd_live[b]) begin
        cursor_next[b] = rd_index + 1'b1;
        if (rd_index + 1'b1 == mc_len_now[rd_region]) begin
          live_next[b]   = 1'b0;
          cursor_next[b] = '0;
        end
      end
    end

    // Released flits are those below every live cursor
    low_next = mc_len_now[rd_region];
    for (int b = 0; b < Ports; b++)
    if (live_next[b] && cursor_next[b] < low_next) low_next = cursor_next[b];
    mc_release = rd_mc && low_next != mc_released_now[rd_region];

    rd_word = (rd_index < mc_arrived_q[rd_region] && !mc_start[rd_region]) ?
        mc_word_q[rd_region][rd_index] : pack(inreg_q.data);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_len_q      <= '0;
      mc_arrived_q  <= '0;
      mc_live_q     <= '0;
      mc_cursor_q   <= '0;
      mc_released_q <= '0;
      mc_word_q     <= '0;
      mc_held_q     <= '0;
    end else begin
      for (int m = 0; m < McVcs; m++) begin
        mc_len_q[m]      <= mc_len_now[m];
        mc_arrived_q[m]  <= mc_arrived_now[m];
        mc_live_q[m]     <= mc_live_now[m];
        mc_released_q[m] <= mc_released_now[m];
        mc_held_q[m]     <= vc_held_i[UcVcs+m];
        if (mc_arrive[m]) mc_word_q[m][mc_arrived_now[m]-1'b1] <= pack(inreg_q.data);
      end
      if (rd_mc) begin
        mc_live_q[rd_region]     <= live_next;
        mc_cursor_q[rd_region]   <= cursor_next;
        mc_released_q[rd_region] <= low_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Expected credit and stage-2 flit
  // --------------------------------------------------------------------------

  // A unicast read frees its flit at once. A multicast read frees one only
  // when it raises the lowest live cursor.
  logic                  exp_credit_q;
  logic   [WnVcBits-1:0] exp_credit_vc_q;
  logic                  exp_s2_q;
  logic                  exp_head_q;
  logic                  exp_tail_q;
  logic   [WnVcBits-1:0] exp_vc_q;
  word_t                 exp_word_q;
  count_t                outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_credit_q    <= 1'b0;
      exp_credit_vc_q <= '0;
      exp_s2_q        <= 1'b0;
      exp_head_q      <= 1'b0;
      exp_tail_q      <= 1'b0;
      exp_vc_q        <= '0;
      exp_word_q      <= '0;
      outstanding_q   <= '0;
    end else begin
      exp_credit_q    <= (rd_valid_i && !rd_mc) || mc_release;
      exp_credit_vc_q <= rd_vc_i;
      exp_s2_q        <= rd_mc;
      exp_head_q      <= rd_index == '0;
      exp_tail_q      <= rd_index + 1'b1 == mc_len_now[rd_region];
      exp_vc_q        <= rd_vc_i;
      exp_word_q      <= rd_word;
      outstanding_q   <= outstanding_q + count_t'(in_valid) - count_t'(credit_o.valid);
    end
  end

  // --------------------------------------------------------------------------
  // Upstream and router constraints
  // --------------------------------------------------------------------------

  logic env_reset;
  logic env_vc;
  logic env_frame;
  logic env_header;
  logic env_body;
  logic env_offer;
  logic env_read;
  logic env_branch;
  logic env_held;

  assign env_reset = rst_ni || (!in_valid && !rd_valid_i);
  assign env_vc = !in_valid || in_vc_ok;
  assign env_frame = !(in_valid && in_vc_ok) || in_flit_i.head == !up_busy_q[in_vc];
  assign env_header = !(in_valid && in_flit_i.head) ||
      (in_hdr.len != '0 && 32'(in_hdr.len) <= MaxLen && in_flit_i.tail == (in_hdr.len == 1) &&
       (in_mc ? (up_region_q[in_region] == count_t'(MaxPkt) && in_hdr.route.cand != '0 &&
                 in_hdr.ptype == WnPktMcastWrite)
              : (count_t'(in_hdr.len) <= up_shared_q && in_hdr.ptype != WnPktMcastWrite)));
  assign env_body = !(in_valid && in_vc_ok && !in_flit_i.head) ||
      in_flit_i.tail == (up_left_q[in_vc] == 1);
  assign env_offer = (offer_i & (offer_i - 1'b1)) == '0 &&
      (!rd_valid_i || (rd_vc_ok && offer_i == NumVcs'(1) << rd_vc_i));
  assign env_read = !rd_valid_i || (rd_vc_ok && vc_ready_o[rd_vc_i]);
  assign env_branch = !rd_mc || (rd_branch_i != '0 &&
      (vc_pick_o[rd_vc_i] != '0 ? (rd_branch_i & ~vc_pick_o[rd_vc_i]) == '0
                               : (rd_branch_i & ~(mc_live_now[rd_region] & ~vc_held_i[rd_vc_i])) == '0));

  // The router holds a VC per live branch from its grant until that branch
  // reads the tail, and a branch that has read a flit always holds one.
  always_comb begin
    env_held = 1'b1;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (32'(vc) < UcVcs) begin
        if (vc_held_i[vc] != '0) env_held = 1'b0;
      end else begin
        for (int b = 0; b < Ports; b++) begin
          if (vc_held_i[vc][b] && !mc_live_now[vc-UcVcs][b]) env_held = 1'b0;
          if (vc_held_i[vc][b] && mc_start[vc-UcVcs]) env_held = 1'b0;
          if (mc_live_now[vc-UcVcs][b] && !vc_held_i[vc][b] && !mc_start[vc-UcVcs] &&
              (mc_cursor_q[vc-UcVcs][b] != '0 || mc_held_q[vc-UcVcs][b]))
            env_held = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (env_reset);
    assume (env_vc);
    assume (env_frame);
    assume (env_header);
    assume (env_body);
    assume (env_offer);
    assume (env_read);
    assume (env_branch);
    assume (env_held);
  end
`else
  a_mc_env_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_header);
  a_mc_env_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_offer && env_read && env_branch);
  a_mc_env_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_held);
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [NumVcs-1:0] branch_ok;
  logic [NumVcs-1:0] pick_ok;
  logic [NumVcs-1:0] ready_ok;
  logic [NumVcs-1:0] flags_ok;
  logic [NumVcs-1:0] free_ok;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    if (vc < UcVcs) begin : g_unicast
      assign branch_ok[vc] = vc_branch_o[vc] == '0 && vc_pick_o[vc] == '0;
      assign pick_ok[vc]   = 1'b1;
      assign ready_ok[vc]  = 1'b1;
      assign flags_ok[vc]  = 1'b1;
      assign free_ok[vc]   = 1'b1;
    end else begin : g_mcast
      localparam int unsigned M = vc - UcVcs;
      assign branch_ok[vc] = vc_branch_o[vc] == mc_live_now[M];
      assign pick_ok[vc] = vc_pick_o[vc] == mc_pick[M];
      assign ready_ok[vc] = vc_ready_o[vc] == mc_ready[M];
      assign flags_ok[vc] = !mc_ready[M] || (vc_head_o[vc] == (mc_index[M] == '0) &&
          vc_tail_o[vc] == (mc_index[M] + 1'b1 == mc_len_now[M]));
      assign free_ok[vc] = up_region_q[M] != count_t'(MaxPkt) ||
          (vc_branch_o[vc] == '0 && mc_live_q[M] == '0 && mc_released_q[M] == mc_arrived_q[M] &&
           !(exp_credit_q && exp_credit_vc_q == WnVcBits'(vc)));
    end
  end

  logic mc_reuse;

  always_comb begin
    mc_reuse = 1'b0;
    for (int m = 0; m < McVcs; m++) if (mc_start[m] && mc_len_q[m] != '0) mc_reuse = 1'b1;
  end

  logic p_mc_credit;
  logic p_mc_occupancy;
  logic p_mc_model;
  logic p_mc_branch;
  logic p_mc_pick;
  logic p_mc_ready;
  logic p_mc_flags;
  logic p_mc_data;
  logic p_mc_free;

  assign p_mc_credit = credit_o.valid == exp_credit_q &&
      (!exp_credit_q || credit_o.vc == exp_credit_vc_q);
  assign p_mc_occupancy = count_t'(occupancy_o) + count_t'(credit_o.valid) == outstanding_q;
  assign p_mc_model = up_shared_q + up_region_total + up_unsent + outstanding_q == count_t'(Depth);
  assign p_mc_branch = &branch_ok;
  assign p_mc_pick = &pick_ok;
  assign p_mc_ready = &ready_ok;
  assign p_mc_flags = &flags_ok;
  assign p_mc_data = !exp_s2_q || (s2_flit_o.valid && s2_flit_o.vc == exp_vc_q &&
      s2_flit_o.head == exp_head_q && s2_flit_o.tail == exp_tail_q &&
      pack(
      s2_flit_o.data
  ) == exp_word_q);
  assign p_mc_free = &free_ok;

`ifdef FORMAL
  f_mc_credit :
  assert property (@(posedge clk_i) !rst_ni || p_mc_credit);
  f_mc_occupancy :
  assert property (@(posedge clk_i) !rst_ni || p_mc_occupancy);
  f_mc_model :
  assert property (@(posedge clk_i) !rst_ni || p_mc_model);
  f_mc_branch :
  assert property (@(posedge clk_i) !rst_ni || p_mc_branch);
  f_mc_pick :
  assert property (@(posedge clk_i) !rst_ni || p_mc_pick);
  f_mc_ready :
  assert property (@(posedge clk_i) !rst_ni || p_mc_ready);
  f_mc_flags :
  assert property (@(posedge clk_i) !rst_ni || p_mc_flags);
  f_mc_data :
  assert property (@(posedge clk_i) !rst_ni || p_mc_data);
  f_mc_free :
  assert property (@(posedge clk_i) !rst_ni || p_mc_free);

  // A release while another live branch is ahead of the readers
  c_mc_behind :
  cover property (@(posedge clk_i) rst_ni && mc_release && (rd_live & ~rd_branch_i) != '0);

  // A second packet in a region, and its header read on arrival
  c_mc_reuse :
  cover property (@(posedge clk_i) rst_ni && mc_reuse);
  c_mc_reuse_read :
  cover property (@(posedge clk_i)
    rst_ni && rd_mc && mc_start[rd_region] && mc_len_q[rd_region] != '0);
`else
  a_mc_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_valid_i && !rd_mc) || mc_release |=> credit_o.valid && credit_o.vc == $past(
      rd_vc_i
  ));
  a_mc_no_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((rd_valid_i && !rd_mc) || mc_release) |=> !credit_o.valid);
  a_mc_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_occupancy);
  a_mc_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_model);
  a_mc_branch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_branch);
  a_mc_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_pick);
  a_mc_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_ready);
  a_mc_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_flags);
  a_mc_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_mc |=> s2_flit_o.valid && s2_flit_o.vc == $past(
      rd_vc_i
  ) && s2_flit_o.head == $past(
      rd_index == '0
  ) && s2_flit_o.tail == $past(
      rd_index + 1'b1 == mc_len_now[rd_region]
  ) && pack(
      s2_flit_o.data
  ) == $past(
      rd_word
  ));
  a_mc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_mc_free);
`endif

endmodule
