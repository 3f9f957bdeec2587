// ============================================================================
// fv_reduce_check.sv : reduction engine properties and port environment
// ============================================================================

module fv_reduce_check #(
    parameter  wn_pkg::wn_cfg_t Cfg     = wn_pkg::WnCfgDefault,
    parameter  int unsigned     Bound   = 18,
    parameter  bit              Prompt  = 1'b0,
    localparam int unsigned     TblSize = wn_pkg::WnRedGroups * Cfg.red_slots
) (
    input logic                                                                      clk_i,
    input logic                                                                      rst_ni,
    input wn_pkg::wn_red_group_t                           [wn_pkg::WnRedGroups-1:0] group_i,
    input logic                                         [wn_pkg::WnRedGroupBits-1:0] track_group_i,
    input logic                                           [wn_pkg::WnRedSeqBits-1:0] track_seq_i,
    input logic                                                                      part_valid_i,
    input logic                                                                      part_head_i,
    input logic                                                                      part_tail_i,
    input logic                                              [wn_pkg::WnLenBits-1:0] part_len_i,
    input logic                                                                      part_credit_i,
    input logic                                                                      loc_valid_i,
    input logic                                                                      loc_ready_i,
    input logic                                                                      loc_head_i,
    input logic                                                                      loc_tail_i,
    input logic                                [Cfg.flit_width+Cfg.flit_width/8-1:0] loc_flit_i,
    input logic                                              [wn_pkg::WnLenBits-1:0] loc_len_i,
    input logic                                                                      out_hdr_valid_i,
    input logic                                                                      out_hdr_ready_i,
    input logic                                [Cfg.flit_width+Cfg.flit_width/8-1:0] out_hdr_i,
    input logic                                                                      out_data_valid_i,
    input logic                                                                      out_data_ready_i,
    input logic                                                                [7:0] part_count_i,
    input logic                                                                      part_room_i,
    input logic                                                                      out_room_i,
    input logic                                                                      chk_take_i,
    input logic                                                                      chk_accept_i,
    input logic                                                                      chk_ct_i,
    input wn_pkg::wn_red_hdr_t                                                       chk_hdr_i,
    input logic                                                                      r1_head_i,
    input logic                                                                      stall_i,
    input logic                                                                      fwd_start_i,
    input logic                                                                      pick_any_i,
    input logic                                         [wn_pkg::WnRedGroupBits-1:0] pick_group_i,
    input logic                  [wn_pkg::WnRedGroups-1:0][wn_pkg::WnRedSeqBits-1:0] next_seq_i,
    input logic                                                        [TblSize-1:0] slot_busy_i,
    input logic                              [TblSize-1:0][wn_pkg::WnRedSeqBits-1:0] slot_seq_i,
    input logic                            [TblSize-1:0][wn_pkg::WnRedInputBits-1:0] slot_cnt_i
);

  import wn_pkg::*;

  localparam int unsigned MaxPkt = max_pkt(Cfg);
  localparam int unsigned Slots = Cfg.red_slots;
  localparam int unsigned SlotBits = clog2_min1(Slots);
  localparam int unsigned TblBits = WnRedGroupBits + SlotBits;

  typedef logic [WnRedSeqBits-1:0] seq_t;
  typedef logic [3:0] count_t;
  typedef logic [WnLenBits-1:0] len_t;

  // --------------------------------------------------------------------------
  // Partial source
  // --------------------------------------------------------------------------

  // The router sends one flit of VC 1 per credit and starts with max_pkt
  logic   part_busy_q;
  len_t   part_left_q;
  count_t part_credits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_busy_q    <= 1'b0;
      part_left_q    <= '0;
      part_credits_q <= count_t'(MaxPkt);
    end else begin
      part_credits_q <= part_credits_q - count_t'(part_valid_i) + count_t'(part_credit_i);
      if (part_valid_i) begin
        part_busy_q <= !part_tail_i;
        part_left_q <= part_head_i ? part_len_i - 1'b1 : part_left_q - 1'b1;
      end
    end
  end

  logic env_part_credit;
  logic env_part_frame;

  assign env_part_credit = !part_valid_i || part_credits_q != '0;
  assign env_part_frame = !part_valid_i || (part_head_i == !part_busy_q &&
      (part_head_i ? part_len_i != '0 && 32'(part_len_i) <= MaxPkt &&
                     part_tail_i == (part_len_i == len_t'(1))
                   : part_tail_i == (part_left_q == len_t'(1))));

  // --------------------------------------------------------------------------
  // Contribution source
  // --------------------------------------------------------------------------

  // A contribution is offered whole: once its header is up, valid stays high
  // through the tail and a flit holds until it is taken
  logic                                       loc_fire;
  logic                                       loc_busy_q;
  len_t                                       loc_left_q;
  logic                                       loc_wait_q;
  logic [Cfg.flit_width+Cfg.flit_width/8+1:0] loc_last_q;

  assign loc_fire = loc_valid_i && loc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_busy_q <= 1'b0;
      loc_left_q <= '0;
      loc_wait_q <= 1'b0;
      loc_last_q <= '0;
    end else begin
      loc_wait_q <= loc_valid_i && !loc_ready_i;
      loc_last_q <= {loc_head_i, loc_tail_i, loc_flit_i};
      if (loc_fire) begin
        loc_busy_q <= !loc_tail_i;
        loc_left_q <= loc_head_i ? loc_len_i - 1'b1 : loc_left_q - 1'b1;
      end
    end
  end

  logic env_loc_whole;
  logic env_loc_hold;
  logic env_loc_frame;

  assign env_loc_whole = !loc_busy_q || loc_valid_i;
  assign env_loc_hold = !loc_wait_q || (loc_valid_i &&
      {loc_head_i, loc_tail_i, loc_flit_i} == loc_last_q);
  assign env_loc_frame = !loc_valid_i || (loc_head_i == !loc_busy_q &&
      (loc_head_i ? loc_len_i != '0 && 32'(loc_len_i) <= MaxPkt &&
                    loc_tail_i == (loc_len_i == len_t'(1))
                  : loc_tail_i == (loc_left_q == len_t'(1))));

  // --------------------------------------------------------------------------
  // Output consumer
  // --------------------------------------------------------------------------

  // Data flits of the headers taken, all taken before the next header
  wn_red_hdr_t out_hdr;
  logic        out_hdr_fire;
  logic        out_data_fire;
  count_t      out_owed_q;

  assign out_hdr       = wn_red_hdr_t'(out_hdr_i[WnHdrBits-1:0]);
  assign out_hdr_fire  = out_hdr_valid_i && out_hdr_ready_i;
  assign out_data_fire = out_data_valid_i && out_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_owed_q <= '0;
    else
      out_owed_q <= out_owed_q + (out_hdr_fire ? count_t'(out_hdr.len - 1'b1) : '0) -
          count_t'(out_data_fire);
  end

  logic env_out;
  logic env_prompt;

  assign env_out = !out_hdr_fire || out_owed_q == '0;
  // Prompt mode: the consumer takes every flit as soon as it may, every input
  // carries data and every input header passes its check
  assign env_prompt = !Prompt || (out_data_ready_i && (out_hdr_ready_i || out_owed_q != '0) &&
                                  !(part_valid_i && part_head_i && part_len_i < len_t'(2)) &&
                                  !(loc_valid_i && loc_head_i && loc_len_i < len_t'(2)) &&
                                  !(chk_take_i && !chk_accept_i));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (env_part_credit);
      assume (env_part_frame);
      assume (env_loc_whole);
      assume (env_loc_hold);
      assume (env_loc_frame);
      assume (env_out);
      assume (env_prompt);
    end
  end
`else
  a_env_part_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_part_credit);
  a_env_part_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_part_frame);
  a_env_loc_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_loc_whole);
  a_env_loc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_loc_hold);
  a_env_loc_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_loc_frame);
  a_env_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_out);
  a_env_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_prompt);
`endif

  // --------------------------------------------------------------------------
  // Forward events
  // --------------------------------------------------------------------------

  // A slot forwards either as a cut-through in the cycle of its last check,
  // or when the forwarder starts it
  logic                      ct_fwd;
  logic                      fwd;
  logic [WnRedGroupBits-1:0] fwd_group;
  seq_t                      fwd_seq;

  assign ct_fwd    = chk_take_i && chk_ct_i;
  assign fwd       = ct_fwd || fwd_start_i;
  assign fwd_group = ct_fwd ? chk_hdr_i.group : pick_group_i;
  assign fwd_seq   = ct_fwd ? chk_hdr_i.seq : next_seq_i[pick_group_i];

  // --------------------------------------------------------------------------
  // Tracked group and sequence
  // --------------------------------------------------------------------------

  logic [WnRedGroupBits-1:0] tg;
  seq_t                      ts;
  logic [       TblBits-1:0] tidx;
  count_t                    inputs;
  logic                      track_in;
  logic                      track_fwd;
  logic                      track_held;
  count_t                    track_in_q;
  count_t                    track_fwd_q;
  count_t                    track_now;
  seq_t                      expect_q;

  assign tg         = track_group_i;
  assign ts         = track_seq_i;
  assign tidx       = {tg, ts[SlotBits-1:0]};
  assign inputs     = count_t'(group_i[tg].inputs);
  assign track_in   = chk_take_i && chk_accept_i && chk_hdr_i.group == tg && chk_hdr_i.seq == ts;
  assign track_fwd  = fwd && fwd_group == tg && fwd_seq == ts;
  assign track_held = slot_busy_i[tidx] && slot_seq_i[tidx] == ts;
  assign track_now  = track_in_q + count_t'(track_in);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_in_q  <= '0;
      track_fwd_q <= '0;
      expect_q    <= '0;
    end else begin
      if (track_in && track_in_q != '1) track_in_q <= track_in_q + 1'b1;
      if (track_fwd && track_fwd_q != '1) track_fwd_q <= track_fwd_q + 1'b1;
      if (fwd && fwd_group == tg) expect_q <= expect_q + 1'b1;
    end
  end

  // Output order of the tracked group: a partial per sequence, or a set of
  // result copies per sequence at the root
  seq_t out_next_q;
  logic out_any_q;
  logic out_group;

  assign out_group = out_hdr_fire && out_hdr.group == tg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_next_q <= '0;
      out_any_q  <= 1'b0;
    end else if (out_group && out_hdr.seq == out_next_q) begin
      out_next_q <= out_next_q + 1'b1;
      out_any_q  <= 1'b1;
    end
  end

  // Cycles that the oldest unforwarded sequence has waited with every input in
  logic [5:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (inputs != '0 && ts == expect_q && track_in_q == inputs && track_fwd_q == '0 &&
             !track_fwd)
      wait_q <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
    else wait_q <= '0;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic p_count;
  logic p_count_max;
  logic p_forward_full;
  logic p_forward_once;
  logic p_order;
  logic p_out_order;
  logic p_part_fill;
  logic p_prompt;

  assign p_count = track_held ? count_t'(slot_cnt_i[tidx]) == track_in_q
                              : (track_in_q == '0 || track_fwd_q != '0);
  assign p_count_max = track_in_q <= inputs;
  assign p_forward_full = !track_fwd || track_now == inputs;
  assign p_forward_once = !track_fwd || track_fwd_q == '0;
  assign p_order = !(fwd && fwd_group == tg) || fwd_seq == expect_q;
  assign p_out_order = !out_group ||
      (out_hdr.ptype == (group_i[tg].is_root ? WnPktRedResult : WnPktRedPartial) &&
       (out_hdr.seq == out_next_q ||
        (group_i[tg].is_root && out_any_q && out_hdr.seq == out_next_q - 1'b1)));
  assign p_part_fill = 32'(part_count_i) <= MaxPkt && (!part_valid_i || part_room_i);
  assign p_prompt = !Prompt || 32'(wait_q) <= Bound;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_count : assert (p_count);
      f_count_max : assert (p_count_max);
      f_forward_full : assert (p_forward_full);
      f_forward_once : assert (p_forward_once);
      f_order : assert (p_order);
      f_out_order : assert (p_out_order);
      f_part_fill : assert (p_part_fill);
      f_prompt : assert (p_prompt);
    end
  end
`else
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count);
  a_count_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count_max);
  a_forward_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_forward_full);
  a_forward_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_forward_once);
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_order);
  a_out_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_out_order);
  a_part_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_part_fill);
  a_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_prompt);
`endif

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------

  // A cut-through whose header is taken at the output, a done slot that
  // waited for output room and then started, a last input held by the
  // hazard rule that still cuts through, and a tracked sequence of three
  // inputs, each with data and OKAY, that forwards
  logic                      ct_seen_q;
  logic [WnRedGroupBits-1:0] ct_group_q;
  seq_t                      ct_seq_q;
  logic                      room_wait_q;
  logic                      hazard_q;
  logic                      track_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_seen_q     <= 1'b0;
      ct_group_q    <= '0;
      ct_seq_q      <= '0;
      room_wait_q   <= 1'b0;
      hazard_q      <= 1'b0;
      track_short_q <= 1'b0;
    end else begin
      if (track_in && (chk_hdr_i.len <= len_t'(1) || chk_hdr_i.resp != WnRespOkay))
        track_short_q <= 1'b1;

      if (ct_fwd) begin
        ct_seen_q  <= 1'b1;
        ct_group_q <= chk_hdr_i.group;
        ct_seq_q   <= chk_hdr_i.seq;
      end

      if (pick_any_i && !out_room_i) room_wait_q <= 1'b1;
      else if (fwd_start_i) room_wait_q <= 1'b0;

      if (r1_head_i && stall_i) hazard_q <= 1'b1;
      else if (chk_take_i) hazard_q <= 1'b0;
    end
  end

  logic c_cut_through;
  logic c_room_stall;
  logic c_hazard;
  logic c_track;

  assign c_cut_through = ct_seen_q && out_hdr_fire && out_hdr.group == ct_group_q &&
      out_hdr.seq == ct_seq_q;
  assign c_room_stall = room_wait_q && fwd_start_i;
  assign c_hazard = hazard_q && ct_fwd;
  assign c_track = track_fwd && inputs >= count_t'(3) && !track_short_q &&
      !(track_in && (chk_hdr_i.len <= len_t'(1) || chk_hdr_i.resp != WnRespOkay));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_cut_through_out : cover (c_cut_through);
      c_room_stall_fwd : cover (c_room_stall);
      c_hazard_ct : cover (c_hazard);
      c_track_three : cover (c_track);
    end
  end
`else
  c_cut_through_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) c_cut_through);
  c_room_stall_fwd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) c_room_stall);
  c_hazard_ct :
  cover property (@(posedge clk_i) disable iff (!rst_ni) c_hazard);
  c_track_three :
  cover property (@(posedge clk_i) disable iff (!rst_ni) c_track);
`endif

endmodule
