// ============================================================================
// fv_reduce.sv : formal harness of the reduction engine
// ============================================================================

`include "wn_typedef.svh"

module fv_reduce #(
    parameter int unsigned Bound  = 18,
    parameter bit          Prompt = 1'b0
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input wn_pkg::wn_red_group_t [  wn_pkg::WnRedGroups-1:0] group_i,
    input logic                  [                      2:0] part_ctrl_i,
    input logic                  [                      3:0] part_lanes_i,
    input logic                  [                     23:0] part_hdr_i,
    input logic                  [                      2:0] loc_ctrl_i,
    input logic                  [                      3:0] loc_lanes_i,
    input logic                  [                     23:0] loc_hdr_i,
    input logic                                              out_hdr_ready_i,
    input logic                                              out_data_ready_i,
    input logic                  [wn_pkg::WnRedGroupBits-1:0] track_group_i,
    input logic                  [  wn_pkg::WnRedSeqBits-1:0] track_seq_i
);

  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  localparam wn_cfg_t Cfg = '{
      num_x: 2,
      num_y: 2,
      flit_width: 128,
      vc_adaptive: 1,
      vc_escape: 1,
      vc_mcast: 1,
      buf_packets: 2,
      link_stages: 0,
      axi_data_width: 128,
      axi_id_width: 4,
      axi_addr_width: 32,
      local_addr_width: 16,
      rob_read_slots: 32,
      rob_write_slots: 32,
      targ_outstanding: 4,
      age_threshold: 12,
      net_base: 64'h0,
      tile_sync: 1'b1,
      red_slots: 4
  };

  localparam int unsigned FW = Cfg.flit_width;
  localparam int unsigned FB = FW / 8;
  localparam int unsigned Lanes = red_lanes(Cfg);
  localparam int unsigned Slots = Cfg.red_slots;
  localparam int unsigned TblSize = WnRedGroups * Slots;

  `WN_TYPEDEF_FLIT(flit_t, 128)

  // --------------------------------------------------------------------------
  // Reset in the first cycle only
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // --------------------------------------------------------------------------
  // Group settings
  // --------------------------------------------------------------------------

  // The settings are free but held from the first cycle, so no group aborts.
  // The operation is tied to the integer add, which leaves the FP32 adders
  // out of the model. The root takes one bit per coordinate and the set the
  // four tiles of the array.
  wn_red_group_t [   WnRedGroups-1:0] group;
  wn_red_group_t [   WnRedGroups-1:0] group_q;
  logic          [WnRedGroupBits-1:0] track_group_q;
  logic          [  WnRedSeqBits-1:0] track_seq_q;

  always_comb begin
    for (int g = 0; g < int'(WnRedGroups); g++) begin
      group[g]        = group_i[g];
      group[g].op     = WnRedOpInt;
      group[g].root_x = {3'b0, group_i[g].root_x[0]};
      group[g].root_y = {3'b0, group_i[g].root_y[0]};
      group[g].set    = {252'b0, group_i[g].set[3:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    group_q       <= group;
    track_group_q <= track_group_i;
    track_seq_q   <= track_seq_i;
  end

  always_comb begin
    if (!first_q) begin
      assume (group == group_q);
      assume (track_group_i == track_group_q);
      assume (track_seq_i == track_seq_q);
    end
  end

  // Legal roles of tile (0, 0): a node has one to five inputs (four off the
  // root), the root is a member with its own bit in the set, and every other
  // node has a parent port and another root
  logic [WnRedGroups-1:0] role_ok;

  always_comb begin
    for (int g = 0; g < int'(WnRedGroups); g++) begin
      if (!group[g].on_tree) begin
        role_ok[g] = group[g].inputs == '0 && !group[g].member && !group[g].is_root &&
            group[g].parent == WnPortLocal;
      end else if (group[g].is_root) begin
        role_ok[g] = group[g].inputs != '0 && group[g].inputs <= 3'd5 && group[g].member &&
            group[g].set[0] && group[g].parent == WnPortLocal && group[g].root_x == '0 &&
            group[g].root_y == '0;
      end else begin
        role_ok[g] = group[g].inputs != '0 && group[g].inputs <= 3'd4 &&
            group[g].parent != WnPortLocal && 32'(group[g].parent) <= 32'(WnPortSouth) &&
            (group[g].root_x != '0 || group[g].root_y != '0);
      end
    end
  end

  always_comb assume (&role_ok);

  // The wait bound is checked on two groups off the root, tracked among them,
  // because result copies and four-way round robin make the fair wait longer
  // than the depth that the proof reaches
  always_comb begin
    if (Prompt) begin
      assume (!group[2].enable && !group[3].enable);
      assume (!group[0].is_root && !group[1].is_root);
      assume (!track_group_i[1]);
    end
  end

  // --------------------------------------------------------------------------
  // Input flits
  // --------------------------------------------------------------------------

  // Only the header fields that the engine checks are free, a few bits each.
  // Data flits carry zero lanes with free enables of whole lanes, because no
  // property reads the sums.
  function automatic wn_red_hdr_t red_hdr(input logic [23:0] bits, input wn_pkt_type_e ptype);
    wn_red_hdr_t hdr;
    hdr        = '0;
    hdr.ptype  = ptype;
    hdr.seq    = bits[7:0];
    hdr.group  = bits[9:8];
    hdr.gen    = bits[11:10];
    hdr.root_x = {3'b0, bits[12]};
    hdr.root_y = {3'b0, bits[13]};
    hdr.addr   = {30'b0, bits[15:14]};
    hdr.bytes  = {8'b0, bits[16]};
    hdr.len    = bits[21:17];
    hdr.resp   = wn_resp_e'(bits[23:22]);
    return hdr;
  endfunction

  function automatic logic [FB-1:0] lane_be(input logic [Lanes-1:0] lanes);
    logic [FB-1:0] be;
    for (int l = 0; l < int'(Lanes); l++) be[4*l+:4] = {4{lanes[l]}};
    return be;
  endfunction

  flit_t                part_flit;
  logic                 loc_valid;
  logic                 loc_head;
  logic                 loc_tail;
  logic        [FB-1:0] loc_be;
  logic        [FW-1:0] loc_data;
  wn_red_hdr_t          part_hdr;
  wn_red_hdr_t          loc_hdr;

  assign part_hdr = red_hdr(part_hdr_i, WnPktRedPartial);
  assign loc_hdr  = red_hdr(loc_hdr_i, WnPktRedContrib);

  always_comb begin
    part_flit       = '0;
    part_flit.valid = part_ctrl_i[0];
    part_flit.head  = part_ctrl_i[1];
    part_flit.tail  = part_ctrl_i[2];
    part_flit.vc    = WnVcBits'(1);
    part_flit.be    = part_ctrl_i[1] ? '0 : lane_be(part_lanes_i);
    part_flit.data  = part_ctrl_i[1] ? FW'(part_hdr) : '0;
  end

  assign loc_valid = loc_ctrl_i[0];
  assign loc_head  = loc_ctrl_i[1];
  assign loc_tail  = loc_ctrl_i[2];
  assign loc_be    = loc_head ? '0 : lane_be(loc_lanes_i);
  assign loc_data  = loc_head ? FW'(loc_hdr) : '0;

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------

  logic                      loc_ready;
  logic                      part_credit;
  logic                      out_hdr_valid;
  logic          [FW+FB-1:0] out_hdr;
  logic                      out_data_valid;
  logic          [   FB-1:0] out_data_be;
  logic          [   FW-1:0] out_data;
  wn_red_event_t             red_event;

  wn_reduce #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_x_i        ('0),
      .tile_y_i        ('0),
      .harvest_i       (harvest_map(Cfg, '0, '0)),
      .group_i         (group),
      .part_flit_i     (part_flit),
      .part_credit_o   (part_credit),
      .loc_valid_i     (loc_valid),
      .loc_ready_o     (loc_ready),
      .loc_head_i      (loc_head),
      .loc_tail_i      (loc_tail),
      .loc_be_i        (loc_be),
      .loc_data_i      (loc_data),
      .out_hdr_valid_o (out_hdr_valid),
      .out_hdr_ready_i (out_hdr_ready_i),
      .out_hdr_o       (out_hdr),
      .out_data_valid_o(out_data_valid),
      .out_data_ready_i(out_data_ready_i),
      .out_data_be_o   (out_data_be),
      .out_data_o      (out_data),
      .event_o         (red_event)
  );

  // --------------------------------------------------------------------------
  // Engine state for the checker
  // --------------------------------------------------------------------------

  logic        [TblSize-1:0]                     slot_busy;
  logic        [TblSize-1:0][  WnRedSeqBits-1:0] slot_seq;
  logic        [TblSize-1:0][WnRedInputBits-1:0] slot_cnt;
  wn_red_hdr_t                                   chk_hdr;

  for (genvar i = 0; i < int'(TblSize); i++) begin : g_slot
    assign slot_busy[i] = u_dut.slot_q[i].busy;
    assign slot_seq[i]  = u_dut.slot_q[i].seq;
    assign slot_cnt[i]  = u_dut.slot_q[i].cnt;
  end

  assign chk_hdr = u_dut.hdr;

  fv_reduce_check #(
      .Cfg   (Cfg),
      .Bound (Bound),
      .Prompt(Prompt)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .group_i         (group),
      .track_group_i   (track_group_i),
      .track_seq_i     (track_seq_i),
      .part_valid_i    (part_flit.valid),
      .part_head_i     (part_flit.head),
      .part_tail_i     (part_flit.tail),
      .part_len_i      (part_hdr.len),
      .part_credit_i   (part_credit),
      .loc_valid_i     (loc_valid),
      .loc_ready_i     (loc_ready),
      .loc_head_i      (loc_head),
      .loc_tail_i      (loc_tail),
      .loc_flit_i      ({loc_be, loc_data}),
      .loc_len_i       (loc_hdr.len),
      .out_hdr_valid_i (out_hdr_valid),
      .out_hdr_ready_i (out_hdr_ready_i),
      .out_hdr_i       (out_hdr),
      .out_data_valid_i(out_data_valid),
      .out_data_ready_i(out_data_ready_i),
      .part_count_i    (8'(u_dut.u_in.part_count)),
      .part_room_i     (u_dut.u_in.part_room),
      .out_room_i      (u_dut.out_room),
      .chk_take_i      (u_dut.chk_take),
      .chk_accept_i    (u_dut.chk_accept),
      .chk_ct_i        (u_dut.chk_ct),
      .chk_hdr_i       (chk_hdr),
      .r1_head_i       (u_dut.r1_valid_q && u_dut.r1_head_q),
      .stall_i         (u_dut.stall),
      .fwd_start_i     (u_dut.fwd_start),
      .pick_any_i      (u_dut.pick_any),
      .pick_group_i    (u_dut.pick_g),
      .next_seq_i      (u_dut.next_q),
      .slot_busy_i     (slot_busy),
      .slot_seq_i      (slot_seq),
      .slot_cnt_i      (slot_cnt)
  );

endmodule
