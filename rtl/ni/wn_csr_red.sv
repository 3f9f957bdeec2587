// ============================================================================
// wn_csr_red.sv : reduction group registers of the register block
// ============================================================================

module wn_csr_red
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  clk_noc_i,
    input  logic                                                  rst_noc_ni,
    input  wn_harvest_t                                           harvest_i,
    input  logic           [   WnCoordBits-1:0]                   self_x_i,
    input  logic           [   WnCoordBits-1:0]                   self_y_i,
    input  logic           [   WnMcEntries-1:0][  WnMaxTiles-1:0] mc_sets_i,
    input  logic                                                  setup_i,
    input  logic                                                  write_i,
    input  logic           [WnRedGroupBits-1:0]                   group_i,
    input  logic           [               2:0]                   word_i,
    input  logic                                                  status_clear_i,
    input  logic           [              31:0]                   wdata_i,
    output logic           [              31:0]                   group_rdata_o,
    output logic           [              31:0]                   status_rdata_o,
    output logic           [              31:0]                   capture_rdata_o,
    output logic           [              31:0]                   drops_rdata_o,
    output logic                                                  fault_o,
    output logic                                                  fault_next_o,
    output wn_red_group_t  [   WnRedGroups-1:0]                   red_group_noc_o,
    output wn_red_window_t [   WnRedGroups-1:0]                   red_window_o,
    input  logic           [   WnRedGroups-1:0][  WnRedGenBits:0] red_state_i,
    input  logic           [   WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq_i,
    input  logic           [   WnRedGroups-1:0][WnRedSeqBits-1:0] red_done_i,
    input  wn_red_event_t                                         red_event_i,
    input  logic           [              15:0]                   red_drops_i,
    input  wn_red_event_t                                         red_port_event_i
);

  // --------------------------------------------------------------------------
  // Group register words
  // --------------------------------------------------------------------------

  typedef logic [31:0] word_t;

  localparam int unsigned RedWordBits = 3;
  localparam logic [RedWordBits-1:0] RedCtrl = 3'd0;
  localparam logic [RedWordBits-1:0] RedRoot = 3'd1;
  localparam logic [RedWordBits-1:0] RedBaseLo = 3'd2;
  localparam logic [RedWordBits-1:0] RedBaseHi = 3'd3;
  localparam logic [RedWordBits-1:0] RedMaskLo = 3'd4;
  localparam logic [RedWordBits-1:0] RedMaskHi = 3'd5;
  localparam logic [RedWordBits-1:0] RedRole = 3'd6;
  localparam logic [RedWordBits-1:0] RedCount = 3'd7;

  localparam int unsigned AddrBits = Cfg.axi_addr_width;
  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned McIndexBits = $clog2(WnMcEntries);
  localparam int unsigned GroupBits = WnRedGroupBits;
  localparam int unsigned GenBits = WnRedGenBits;
  localparam bit HasRed = (Cfg.red_slots != 0);

  function automatic logic [63:0] write_dword(input logic [63:0] old_value, input logic upper,
                                              input word_t new_value);
    return upper ? {new_value, old_value[31:0]} : {old_value[63:32], new_value};
  endfunction

  // --------------------------------------------------------------------------
  // Group registers
  // --------------------------------------------------------------------------

  // The group registers, the generation, the taken set and the role are reset
  // by the network reset alone, brought into the tile clock, so that a tile
  // reset leaves the tree running
  logic rst_red_n;

  wn_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_red_rst (
      .clk_i (clk_i),
      .rst_ni(rst_noc_ni),
      .d_i   (1'b1),
      .q_o   (rst_red_n)
  );

  logic [WnRedGroups-1:0]                    red_enable_q;
  logic [WnRedGroups-1:0]                    red_op_q;
  logic [WnRedGroups-1:0]                    red_prio_q;
  logic [WnRedGroups-1:0][  McIndexBits-1:0] red_mc_q;
  logic [WnRedGroups-1:0][      GenBits-1:0] red_gen_q;
  logic [WnRedGroups-1:0][2*WnCoordBits-1:0] red_root_q;
  logic [   AddrBits-1:0]                    red_base_q     [WnRedGroups];
  logic [   AddrBits-1:0]                    red_mask_q     [WnRedGroups];
  logic [WnRedGroups-1:0]                    red_ctrl_write;
  logic [WnRedGroups-1:0]                    red_take;
  logic [WnRedGroups-1:0]                    red_rise;
  logic [WnRedGroups-1:0]                    red_fall;
  logic [WnRedGroups-1:0]                    red_enable_d;

  // ENABLE written from 0 to 1. The group's set is taken in the setup phase
  // of that write, when the table already holds what the write will see, so
  // the role is loaded with ENABLE itself and never reads stale.
  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      red_ctrl_write[g] = group_i == GroupBits'(g) && word_i == RedCtrl;
      red_take[g]       = setup_i && red_ctrl_write[g] && wdata_i[0] && !red_enable_q[g];
      red_rise[g]       = write_i && red_ctrl_write[g] && wdata_i[0] && !red_enable_q[g];
      red_fall[g]       = write_i && red_ctrl_write[g] && !wdata_i[0] && red_enable_q[g];
      red_enable_d[g]   = (red_enable_q[g] || red_rise[g]) && !red_fall[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_red_n) begin
    if (!rst_red_n) begin
      red_enable_q <= '0;
      red_op_q     <= '0;
      red_prio_q   <= '0;
      red_mc_q     <= '0;
      red_gen_q    <= '0;
      red_root_q   <= '0;
      for (int g = 0; g < WnRedGroups; g++) begin
        red_base_q[g] <= '0;
        red_mask_q[g] <= '0;
      end
    end else begin
      red_enable_q <= red_enable_d;
      for (int g = 0; g < WnRedGroups; g++) begin
        // Writing ENABLE from 1 to 0 aborts the group and advances GEN
        if (red_fall[g]) red_gen_q[g] <= red_gen_q[g] + GenBits'(1);
        if (write_i && group_i == GroupBits'(g)) begin
          case (word_i)
            RedCtrl: begin
              red_op_q[g]   <= wdata_i[1];
              red_prio_q[g] <= wdata_i[2];
              red_mc_q[g]   <= wdata_i[4+:McIndexBits];
            end
            RedRoot: red_root_q[g] <= {wdata_i[8+:WnCoordBits], wdata_i[0+:WnCoordBits]};
            RedBaseLo, RedBaseHi: begin
              red_base_q[g] <= AddrBits'(write_dword(64'(red_base_q[g]), word_i[0], wdata_i));
            end
            RedMaskLo, RedMaskHi: begin
              red_mask_q[g] <= AddrBits'(write_dword(64'(red_mask_q[g]), word_i[0], wdata_i));
            end
            default: ;
          endcase
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Roles and network domain settings
  // --------------------------------------------------------------------------

  // Role and physical set of each group, loaded with the enable. The enable
  // reaches the network domain two cycles after them, and each field then
  // crosses through a synchronizer of its own, as the QoS settings do.
  localparam int unsigned RoleBits = 8 + WnRedInputBits;
  localparam int unsigned SettingBits = $bits(wn_red_group_t) - WnMaxTiles;

  wn_red_group_t [WnRedGroups-1:0]               red_role;
  wn_red_group_t [WnRedGroups-1:0]               red_group_tile;
  logic          [WnRedGroups-1:0][RoleBits-1:0] role_word;
  logic          [WnRedGroups-1:0][         1:0] arm_q;
  logic          [WnRedGroups-1:0]               noc_enable_q;

  for (genvar g = 0; g < WnRedGroups; g++) begin : g_red
    wn_red_role #(
        .Cfg(Cfg)
    ) u_role (
        .clk_i    (clk_i),
        .rst_ni   (rst_red_n),
        .take_i   (red_take[g]),
        .set_i    (mc_sets_i[wdata_i[4+:McIndexBits]]),
        .root_x_i (red_root_q[g][0+:WnCoordBits]),
        .root_y_i (red_root_q[g][WnCoordBits+:WnCoordBits]),
        .load_i   (red_rise[g]),
        .harvest_i(harvest_i),
        .self_x_i (self_x_i),
        .self_y_i (self_y_i),
        .role_o   (red_role[g])
    );

    assign role_word[g] = {
      red_role[g].inputs,
      1'b0,
      red_role[g].parent,
      1'b0,
      red_role[g].is_root,
      red_role[g].member,
      red_role[g].on_tree
    };

    always_comb begin
      red_group_tile[g]          = red_role[g];
      red_group_tile[g].enable   = noc_enable_q[g];
      red_group_tile[g].gen      = red_gen_q[g];
      red_group_tile[g].op       = wn_red_op_e'(red_op_q[g]);
      red_group_tile[g].qos_high = red_prio_q[g];
    end

    wn_sync #(
        .Width     (SettingBits),
        .Stages    (2),
        .ResetValue('0)
    ) u_sync_group (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (red_group_tile[g][WnMaxTiles+:SettingBits]),
        .q_o   (red_group_noc_o[g][WnMaxTiles+:SettingBits])
    );

    wn_sync #(
        .Width     (NumTiles),
        .Stages    (2),
        .ResetValue('0)
    ) u_sync_set (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (red_role[g].set[NumTiles-1:0]),
        .q_o   (red_group_noc_o[g].set[NumTiles-1:0])
    );

    if (NumTiles < WnMaxTiles) begin : g_absent
      assign red_group_noc_o[g].set[WnMaxTiles-1:NumTiles] = '0;
    end
  end

  // The role registers load with ENABLE, and the enable for the network
  // domain follows two cycles later
  always_ff @(posedge clk_i or negedge rst_red_n) begin
    if (!rst_red_n) begin
      arm_q        <= '0;
      noc_enable_q <= '0;
    end else begin
      for (int g = 0; g < WnRedGroups; g++) begin
        arm_q[g]        <= red_enable_d[g] ? {arm_q[g][0], red_rise[g]} : 2'b00;
        noc_enable_q[g] <= red_enable_d[g] && (noc_enable_q[g] || arm_q[g][1]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group windows
  // --------------------------------------------------------------------------

  // ACTIVE once the network half has reported the enable and generation for
  // two cycles in a row. A build without an engine has no network half to
  // report, and ACTIVE stays 0 there.
  logic [WnRedGroups-1:0] state_match;
  logic [WnRedGroups-1:0] state_match_q;
  logic [WnRedGroups-1:0] red_active_q;

  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      state_match[g] = HasRed && red_enable_q[g] &&
          (red_state_i[g] == {red_enable_q[g], red_gen_q[g]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_red_n) begin
    if (!rst_red_n) begin
      state_match_q <= '0;
      red_active_q  <= '0;
    end else begin
      state_match_q <= state_match & red_enable_d;
      red_active_q  <= state_match & state_match_q & red_enable_d;
    end
  end

  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      red_window_o[g].enable = red_enable_q[g];
      red_window_o[g].active = red_active_q[g];
      red_window_o[g].gen    = red_gen_q[g];
      red_window_o[g].base   = 64'(red_base_q[g]);
      red_window_o[g].mask   = 64'(red_mask_q[g]);
    end
  end

  // --------------------------------------------------------------------------
  // Fault status and capture
  // --------------------------------------------------------------------------

  // Faults, their capture and the refused bursts, reset by the tile reset.
  // The initiator port's fault is captured ahead of the network domain's.
  logic          [WnRedErrBits-1:0]       red_status_q;
  logic          [WnRedErrBits-1:0]       red_status_d;
  logic          [WnRedErrBits-1:0]       red_clear;
  logic          [WnRedErrBits-1:0]       red_new;
  logic                                   red_capture;
  wn_red_event_t                          red_first;
  logic          [             2:0]       red_bit;
  word_t                                  red_capture_q;
  logic          [ WnRedGroups-1:0][15:0] red_refused_q;
  logic                                   unused_red_valid;

  // The captured fault is one whose valid is set
  assign unused_red_valid = red_first.valid;

  assign red_clear = status_clear_i ? wdata_i[WnRedErrBits-1:0] : '0;
  assign red_new = (red_event_i.valid ? red_event_i.kind : '0) |
      (red_port_event_i.valid ? red_port_event_i.kind : '0);
  assign red_first = (red_port_event_i.valid && red_port_event_i.kind != '0) ?
      red_port_event_i : red_event_i;
  assign red_status_d = (red_status_q & ~red_clear) | red_new;
  assign red_capture = ((red_status_q & ~red_clear) == '0) && (red_new != '0);
  assign fault_next_o = |red_status_d;
  assign fault_o = |red_status_q;

  always_comb begin
    red_bit = '0;
    for (int b = WnRedErrBits - 1; b >= 0; b--) if (red_first.kind[b]) red_bit = 3'(b);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_status_q  <= '0;
      red_capture_q <= '0;
      red_refused_q <= '0;
    end else begin
      red_status_q <= red_status_d;
      if (red_capture) begin
        red_capture_q <= {
          1'b1,
          7'b0,
          line_pos(harvest_i.y, red_first.src_y, Cfg.num_y),
          line_pos(harvest_i.x, red_first.src_x, Cfg.num_x),
          red_first.seq,
          3'b0,
          red_bit,
          red_first.group
        };
      end
      if (red_port_event_i.valid && red_port_event_i.kind[WnRedErrRefused]) begin
        red_refused_q[red_port_event_i.group] <= red_refused_q[red_port_event_i.group] + 16'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read values
  // --------------------------------------------------------------------------

  assign status_rdata_o  = 32'(red_status_q);
  assign capture_rdata_o = red_capture_q;
  assign drops_rdata_o   = {16'b0, red_drops_i};

  always_comb begin
    group_rdata_o = '0;
    case (word_i)
      RedCtrl: begin
        group_rdata_o = {
          15'b0,
          red_active_q[group_i],
          6'b0,
          red_gen_q[group_i],
          red_mc_q[group_i],
          1'b0,
          red_prio_q[group_i],
          red_op_q[group_i],
          red_enable_q[group_i]
        };
      end
      RedRoot: group_rdata_o = {20'b0, red_root_q[group_i][4+:4], 4'b0, red_root_q[group_i][0+:4]};
      RedBaseLo: group_rdata_o = red_window_o[group_i].base[31:0];
      RedBaseHi: group_rdata_o = red_window_o[group_i].base[63:32];
      RedMaskLo: group_rdata_o = red_window_o[group_i].mask[31:0];
      RedMaskHi: group_rdata_o = red_window_o[group_i].mask[63:32];
      RedRole: group_rdata_o = red_enable_q[group_i] ? 32'(role_word[group_i]) : '0;
      RedCount: begin
        group_rdata_o = {red_refused_q[group_i], red_done_i[group_i], red_seq_i[group_i]};
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!red_event_i.valid || red_event_i.kind != '0) &&
                   (!red_port_event_i.valid || red_port_event_i.kind != '0));

  a_no_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   HasRed || (red_active_q == '0 && red_status_q == '0));
`endif

endmodule
