// ============================================================================
// fv_inbuf_check.sv : input buffer properties and upstream constraints
// ============================================================================

module fv_inbuf_check #(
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
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input flit_t                                        in_flit_i,
    input wn_pkg::wn_credit_t                           credit_o,
    input logic                 [           NumVcs-1:0] vc_ready_o,
    input logic                 [           NumVcs-1:0] vc_head_o,
    input wn_pkg::wn_hdr_info_t [           NumVcs-1:0] vc_info_o,
    input logic                                         rd_valid_i,
    input logic                 [ wn_pkg::WnVcBits-1:0] rd_vc_i,
    input flit_t                                        s2_flit_o,
    input logic                 [wn_pkg::WnCntBits-1:0] occupancy_o,
    input logic                                         track_i
);

  import wn_pkg::*;

  typedef logic [WnCntBits-1:0] count_t;

  // --------------------------------------------------------------------------
  // Input decode
  // --------------------------------------------------------------------------

  wn_hdr_t                in_hdr;
  logic                   in_valid;
  logic    [WnVcBits-1:0] in_vc;
  logic                   in_vc_ok;
  logic                   rd_vc_ok;

  assign in_hdr   = hdr_of(in_flit_i.data[WnHdrBits-1:0]);
  assign in_valid = in_flit_i.valid;
  assign in_vc    = in_flit_i.vc;
  assign in_vc_ok = 32'(in_vc) < NumVcs;
  assign rd_vc_ok = 32'(rd_vc_i) < NumVcs;

  // --------------------------------------------------------------------------
  // Upstream model
  // --------------------------------------------------------------------------

  // The sender charges a whole packet against its credits when the header
  // leaves, so the credits plus the unsent flits of open packets plus the
  // buffer's own count always make up Depth.
  logic   [NumVcs-1:0]                up_busy_q;
  logic   [NumVcs-1:0][WnLenBits-1:0] up_left_q;
  count_t                             up_credits_q;
  count_t                             up_unsent;

  always_comb begin
    up_unsent = '0;
    for (int vc = 0; vc < NumVcs; vc++) up_unsent += count_t'(up_left_q[vc]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_busy_q    <= '0;
      up_left_q    <= '0;
      up_credits_q <= count_t'(Depth);
    end else begin
      up_credits_q <= up_credits_q + count_t'(credit_o.valid)
                      - ((in_valid && in_flit_i.head) ? count_t'(in_hdr.len) : count_t'(0));
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (in_valid && 32'(in_vc) == vc) begin
          up_busy_q[vc] <= !in_flit_i.tail;
          up_left_q[vc] <= in_flit_i.head ? in_hdr.len - 1'b1 : up_left_q[vc] - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer model
  // --------------------------------------------------------------------------

  // held: received and not yet read, owed: read and not yet credited
  count_t [NumVcs-1:0] held_q;
  count_t [NumVcs-1:0] owed_q;
  count_t              held_total;
  count_t              owed_total;

  always_comb begin
    held_total = '0;
    owed_total = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      held_total += held_q[vc];
      owed_total += owed_q[vc];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      owed_q <= '0;
    end else begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        held_q[vc] <= held_q[vc] + count_t'(in_valid && 32'(in_vc) == vc)
                      - count_t'(rd_valid_i && 32'(rd_vc_i) == vc);
        owed_q[vc] <= owed_q[vc] + count_t'(rd_valid_i && 32'(rd_vc_i) == vc)
                      - count_t'(credit_o.valid && 32'(credit_o.vc) == vc);
      end
    end
  end

  // Read of the previous cycle
  logic         rd_q;
  logic         rd_head;
  logic         rd_head_q;
  wn_hdr_info_t rd_info;
  wn_hdr_info_t rd_info_q;
  wn_hdr_info_t s2_info;

  assign rd_head = rd_vc_ok && vc_head_o[rd_vc_i];
  assign rd_info = rd_vc_ok ? vc_info_o[rd_vc_i] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q      <= 1'b0;
      rd_head_q <= 1'b0;
      rd_info_q <= '0;
    end else begin
      rd_q      <= rd_valid_i;
      rd_head_q <= rd_head;
      rd_info_q <= rd_info;
    end
  end

  assign s2_info = hdr_info(hdr_of(s2_flit_o.data[WnHdrBits-1:0]));

  // --------------------------------------------------------------------------
  // Tracked flit
  // --------------------------------------------------------------------------

  // One flit at a time is followed, picked by track_i on arrival. Its place
  // in its VC is the number of flits ahead of it, and it must leave on the
  // read that finds that number at zero, whole and exactly once.
  logic                  track_active_q;
  logic                  track_check_q;
  logic   [WnVcBits-1:0] track_vc_q;
  count_t                track_ahead_q;
  flit_t                 track_flit_q;
  logic                  track_read;
  logic                  track_match;

  assign track_read = track_active_q && rd_valid_i && rd_vc_i == track_vc_q;
  assign track_match = s2_flit_o.valid && s2_flit_o.head == track_flit_q.head &&
      s2_flit_o.tail == track_flit_q.tail && s2_flit_o.vc == track_flit_q.vc &&
      s2_flit_o.be == track_flit_q.be &&
      (s2_flit_o.data & DataMask) == (track_flit_q.data & DataMask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_active_q <= 1'b0;
      track_check_q  <= 1'b0;
      track_vc_q     <= '0;
      track_ahead_q  <= '0;
      track_flit_q   <= '0;
    end else begin
      track_check_q <= track_read && track_ahead_q == '0;
      if (track_read) begin
        track_ahead_q <= track_ahead_q - 1'b1;
        if (track_ahead_q == '0) track_active_q <= 1'b0;
      end
      if (!track_active_q && track_i && in_valid && in_vc_ok) begin
        track_active_q <= 1'b1;
        track_vc_q     <= in_vc;
        track_flit_q   <= in_flit_i;
        track_ahead_q  <= held_q[in_vc] - count_t'(rd_valid_i && rd_vc_i == in_vc);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Upstream constraints
  // --------------------------------------------------------------------------

  logic env_reset;
  logic env_vc;
  logic env_frame;
  logic env_header;
  logic env_body;
  logic env_read;

  assign env_reset = rst_ni || (!in_valid && !rd_valid_i);
  assign env_vc = !in_valid || in_vc_ok;
  assign env_frame = !(in_valid && in_vc_ok) || in_flit_i.head == !up_busy_q[in_vc];
  assign env_header = !(in_valid && in_flit_i.head) ||
                      (in_hdr.len != '0 && 32'(in_hdr.len) <= MaxLen &&
                       count_t'(in_hdr.len) <= up_credits_q && in_flit_i.tail == (in_hdr.len == 1));
  assign env_body   = !(in_valid && in_vc_ok && !in_flit_i.head) ||
                      in_flit_i.tail == (up_left_q[in_vc] == 1);
  assign env_read = !rd_valid_i || (rd_vc_ok && vc_ready_o[rd_vc_i]);

`ifdef FORMAL
  always_comb begin
    assume (env_reset);
    assume (env_vc);
    assume (env_frame);
    assume (env_header);
    assume (env_body);
    assume (env_read);
  end
`else
  // Idle inputs during reset are assumed in the proof only, because a
  // testbench may start from a random register state before its reset.
  a_env_vc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid |-> in_vc_ok);
  a_env_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid && in_vc_ok |-> in_flit_i.head == !up_busy_q[in_vc]);
  a_env_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid && in_flit_i.head |-> in_hdr.len != '0 && 32'(in_hdr.len) <= MaxLen &&
      count_t'(in_hdr.len) <= up_credits_q && in_flit_i.tail == (in_hdr.len == 1));
  a_env_body :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid && in_vc_ok && !in_flit_i.head |-> in_flit_i.tail == (up_left_q[in_vc] == 1));
  a_env_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> rd_vc_ok && vc_ready_o[rd_vc_i]);
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [NumVcs-1:0] ready_ok;
  logic [NumVcs-1:0] open_ok;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_ready
    assign ready_ok[vc] = vc_ready_o[vc] == (held_q[vc] != '0);
    assign open_ok[vc]  = up_busy_q[vc] == (up_left_q[vc] != '0);
  end

  logic p_model;
  logic p_track;
  logic p_track_place;
  logic p_s2_valid;
  logic p_occupancy;
  logic p_credit_vc;
  logic p_credit_prompt;
  logic p_ready;
  logic p_head;
  logic p_info;

  assign p_model = up_credits_q + up_unsent + held_total + owed_total == count_t'(Depth) &&
      up_credits_q <= count_t'(Depth) && up_unsent <= count_t'(Depth) &&
      held_total <= count_t'(Depth) && owed_total <= count_t'(Depth) && &open_ok;
  assign p_track = !track_check_q || track_match;
  assign p_track_place = !track_active_q || track_ahead_q < held_q[track_vc_q];
  assign p_s2_valid = s2_flit_o.valid == rd_q;
  assign p_occupancy = count_t'(occupancy_o) + count_t'(credit_o.valid) == held_total + owed_total;
  assign p_credit_vc = !credit_o.valid || (32'(credit_o.vc) < NumVcs && owed_q[credit_o.vc] != '0);
  assign p_credit_prompt = owed_total <= 1;
  assign p_ready = &ready_ok;
  assign p_head = !rd_q || s2_flit_o.head == rd_head_q;
  assign p_info = !(rd_q && rd_head_q) || s2_info == rd_info_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_model : assert (p_model);
      f_track : assert (p_track);
      f_track_place : assert (p_track_place);
      f_s2_valid : assert (p_s2_valid);
      f_occupancy : assert (p_occupancy);
      f_credit_vc : assert (p_credit_vc);
      f_credit_prompt : assert (p_credit_prompt);
      f_ready : assert (p_ready);
      f_head : assert (p_head);
      f_info : assert (p_info);
    end
  end
`else
  a_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_model);
  a_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_check_q |-> track_match);
  a_track_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_active_q |-> track_ahead_q < held_q[track_vc_q]);
  a_s2_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |=> s2_flit_o.valid);
  a_s2_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_valid_i |=> !s2_flit_o.valid);
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_t'(occupancy_o) + count_t'(credit_o.valid) == held_total + owed_total);
  a_credit_vc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_o.valid |-> 32'(credit_o.vc) < NumVcs && owed_q[credit_o.vc] != '0);
  a_credit_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_total <= 1);
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ready_ok);
  a_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |=> s2_flit_o.head == $past(
      rd_head
  ));
  a_info :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i && rd_head |=> s2_info == $past(
      rd_info
  ));
`endif

endmodule
