// ============================================================================
// wn_cdc.sv : tile and network clock crossings with width conversion
// ============================================================================

module wn_cdc
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    parameter  type         flit_t   = logic,
    localparam int unsigned DataBits = Cfg.axi_data_width,
    localparam int unsigned StrbBits = Cfg.axi_data_width / 8,
    localparam int unsigned RedBeBits = Cfg.flit_width / 8,
    localparam int unsigned RedImageBits = Cfg.flit_width + Cfg.flit_width / 8
) (
    input  logic                          clk_tile_i,
    input  logic                          rst_tile_ni,
    input  logic                          clk_noc_i,
    input  logic                          rst_noc_ni,
    input  logic        [WnCoordBits-1:0] tile_x_i,
    input  logic        [WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                   harvest_i,
    output logic                          net_up_o,
    output logic                          net_ready_o,
    output logic                          mc_room_o,
    input  logic                          ini_req_hdr_valid_i,
    output logic                          ini_req_hdr_ready_o,
    input  wn_pkt_hdr_t                   ini_req_hdr_i,
    input  logic                          ini_req_data_valid_i,
    output logic                          ini_req_data_ready_o,
    input  logic        [   DataBits-1:0] ini_req_data_i,
    input  logic        [   StrbBits-1:0] ini_req_be_i,
    input  logic                          ini_req_last_i,
    output logic                          ini_rsp_hdr_valid_o,
    input  logic                          ini_rsp_hdr_ready_i,
    output wn_pkt_hdr_t                   ini_rsp_hdr_o,
    output logic                          ini_rsp_data_valid_o,
    input  logic                          ini_rsp_data_ready_i,
    output logic        [   DataBits-1:0] ini_rsp_data_o,
    output logic        [   StrbBits-1:0] ini_rsp_be_o,
    output logic                          ini_rsp_last_o,
    output logic                          targ_req_hdr_valid_o,
    input  logic                          targ_req_hdr_ready_i,
    output wn_pkt_hdr_t                   targ_req_hdr_o,
    output logic                          targ_req_data_valid_o,
    input  logic                          targ_req_data_ready_i,
    output logic        [   DataBits-1:0] targ_req_data_o,
    output logic        [   StrbBits-1:0] targ_req_be_o,
    output logic                          targ_req_last_o,
    input  logic                          targ_rsp_hdr_valid_i,
    output logic                          targ_rsp_hdr_ready_o,
    input  wn_pkt_hdr_t                   targ_rsp_hdr_i,
    input  logic                          targ_rsp_data_valid_i,
    output logic                          targ_rsp_data_ready_o,
    input  logic        [   DataBits-1:0] targ_rsp_data_i,
    input  logic        [   StrbBits-1:0] targ_rsp_be_i,
    input  logic                          targ_rsp_last_i,
    output flit_t                         req_inj_flit_o,
    input  wn_credit_t                    req_inj_credit_i,
    input  flit_t                         req_ej_flit_i,
    output wn_credit_t                    req_ej_credit_o,
    output flit_t                         rsp_inj_flit_o,
    input  wn_credit_t                    rsp_inj_credit_i,
    input  flit_t                         rsp_ej_flit_i,
    output wn_credit_t                    rsp_ej_credit_o,
    input  wn_qos_cfg_t                   qos_req_i,
    input  wn_qos_cfg_t                   qos_rsp_i,
    output logic        [  WnCntBits-1:0] req_inj_credits_o,
    output logic        [  WnCntBits-1:0] rsp_inj_credits_o,
    output logic        [  WnCntBits-1:0] req_ej_occupancy_o,
    output logic        [  WnCntBits-1:0] rsp_ej_occupancy_o,
    // Reduction (used when Cfg.red_slots != 0, tied off otherwise)
    input  wn_red_group_t [WnRedGroups-1:0] red_group_i,
    output logic                          red_loc_valid_o,
    input  logic                          red_loc_ready_i,
    output logic                          red_loc_head_o,
    output logic                          red_loc_tail_o,
    output logic        [  RedBeBits-1:0] red_loc_be_o,
    output logic        [Cfg.flit_width-1:0] red_loc_data_o,
    input  logic                          red_out_hdr_valid_i,
    output logic                          red_out_hdr_ready_o,
    input  logic        [RedImageBits-1:0] red_out_hdr_i,
    input  logic                          red_out_data_valid_i,
    output logic                          red_out_data_ready_o,
    input  logic        [  RedBeBits-1:0] red_out_data_be_i,
    input  logic        [Cfg.flit_width-1:0] red_out_data_i,
    input  logic                          red_part_credit_i,
    input  wn_red_event_t                 red_event_i,
    output logic [WnRedGroups-1:0][WnRedGenBits:0] red_state_o,
    output logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq_o,
    output logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_done_o,
    output logic        [         15:0] red_drops_o,
    output wn_red_event_t                 red_event_o
);

  localparam wn_cfg_t RspCfg = rsp_cfg(Cfg);
  localparam int unsigned WordBytes = Cfg.axi_data_width / 8;
  localparam int unsigned FlitBytes = Cfg.flit_width / 8;
  localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes;
  localparam int unsigned EntryBits = 2 + EntryBytes * 9;

  // Eight slots where they fit in flops, four for the widest entries
  localparam int unsigned AsyncDepth = (8 * EntryBits <= 4096) ? 8 : 4;
  localparam bit Sync = Cfg.tile_sync;
  localparam bit HasRed = (Cfg.red_slots != 0);

  typedef struct packed {
    logic                    head;
    logic                    last;
    logic [EntryBytes-1:0]   be;
    logic [EntryBytes*8-1:0] data;
  } entry_t;

  // --------------------------------------------------------------------------
  // Link resets and port openings
  // --------------------------------------------------------------------------

  // Either reset empties every crossing. Each link reset comes from a
  // synchronizer of its own, so no gate follows a reset register.
  //
  // The tile half is cleared at once by either reset, because the tile's
  // ports stop offering at that moment and its ejection outputs must be low
  // during a tile reset. Its synchronizer alone takes both resets.
  //
  // The network half is cleared by the network reset and loaded with the
  // tile level, which the tile reset clears at once. It therefore follows a
  // tile reset within one network clock, ahead of any pointer step through
  // the two-stage pointer synchronizers.
  logic tile_open;
  logic tile_up;
  logic link_tile_n;
  logic link_noc_n;
  logic link_up;
  logic ini_guard_open;
  logic ini_open;

  if (Sync) begin : g_open_sync

    // With one clock both resets are already synchronized to it, and the
    // port opens in the first cycle after both have ended
    assign net_up_o    = rst_noc_ni && rst_tile_ni;
    assign tile_open   = rst_noc_ni && rst_tile_ni;
    assign tile_up     = tile_open;
    assign net_ready_o = ini_open;

    wn_sync #(
        .Width (1),
        .Stages(1)
    ) u_link_tile_sync (
        .clk_i (clk_tile_i),
        .rst_ni(rst_tile_ni && rst_noc_ni),
        .d_i   (1'b1),
        .q_o   (link_tile_n)
    );

    wn_sync #(
        .Width (1),
        .Stages(1)
    ) u_link_noc_sync (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (rst_tile_ni),
        .q_o   (link_noc_n)
    );

    wn_sync #(
        .Width (1),
        .Stages(1)
    ) u_link_up_sync (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (rst_tile_ni),
        .q_o   (link_up)
    );

  end else begin : g_open_async

    logic ini_open_tile;

    // Tile half
    wn_sync #(
        .Width (1),
        .Stages(2)
    ) u_link_tile_sync (
        .clk_i (clk_tile_i),
        .rst_ni(rst_tile_ni && rst_noc_ni),
        .d_i   (1'b1),
        .q_o   (link_tile_n)
    );

    // One stage more than the link reset, so the tile side never offers into
    // a crossing whose tile half is still held
    wn_sync #(
        .Width (1),
        .Stages(3)
    ) u_net_up_sync (
        .clk_i (clk_tile_i),
        .rst_ni(rst_tile_ni && rst_noc_ni),
        .d_i   (1'b1),
        .q_o   (net_up_o)
    );

    // Network half
    wn_sync #(
        .Width (1),
        .Stages(2)
    ) u_tile_open_sync (
        .clk_i (clk_noc_i),
        .rst_ni(rst_tile_ni),
        .d_i   (rst_noc_ni),
        .q_o   (tile_open)
    );

    wn_sync #(
        .Width (1),
        .Stages(1)
    ) u_link_noc_sync (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (tile_open),
        .q_o   (link_noc_n)
    );

    wn_sync #(
        .Width (1),
        .Stages(1)
    ) u_link_up_sync (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (tile_open),
        .q_o   (link_up)
    );

    // The guards take the tile level through a synchronizer of their own,
    // because it falls asynchronously to the network clock
    wn_sync #(
        .Width (1),
        .Stages(2)
    ) u_tile_up_sync (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (tile_open),
        .q_o   (tile_up)
    );

    wn_sync #(
        .Width (1),
        .Stages(2)
    ) u_ini_open_sync (
        .clk_i (clk_tile_i),
        .rst_ni(link_tile_n),
        .d_i   (ini_open),
        .q_o   (ini_open_tile)
    );

    assign net_ready_o = net_up_o && ini_open_tile;

  end

  // The port closes at once on either reset, and reopens through the guard
  assign ini_open = tile_open && ini_guard_open;

  // --------------------------------------------------------------------------
  // Request injection
  // --------------------------------------------------------------------------

  entry_t req_inj_tile;
  entry_t req_inj_cross;
  entry_t req_inj_net;
  logic   req_inj_tile_valid;
  logic   req_inj_tile_ready;
  logic   req_inj_cross_valid;
  logic   req_inj_cross_ready;
  logic   req_inj_net_valid;
  logic   req_inj_net_ready;
  logic   mc_enter;
  logic   mc_leave;

  entry_t rsp_ej_net;
  entry_t rsp_ej_guard;
  logic   rsp_ej_net_valid;
  logic   rsp_ej_net_ready;
  logic   rsp_ej_guard_valid;
  logic   rsp_ej_guard_ready;

  wn_cdc_tile_inj #(
      .Cfg      (Cfg),
      .DropToEnd(1'b0)
  ) u_req_inj_tile (
      .clk_i       (clk_tile_i),
      .rst_ni      (rst_tile_ni),
      .open_i      (net_up_o),
      .hdr_valid_i (ini_req_hdr_valid_i),
      .hdr_ready_o (ini_req_hdr_ready_o),
      .hdr_i       (ini_req_hdr_i),
      .data_valid_i(ini_req_data_valid_i),
      .data_ready_o(ini_req_data_ready_o),
      .data_i      (ini_req_data_i),
      .be_i        (ini_req_be_i),
      .last_i      (ini_req_last_i),
      .out_valid_o (req_inj_tile_valid),
      .out_ready_i (req_inj_tile_ready),
      .out_head_o  (req_inj_tile.head),
      .out_last_o  (req_inj_tile.last),
      .out_be_o    (req_inj_tile.be),
      .out_data_o  (req_inj_tile.data)
  );

  wn_cdc_async_fifo #(
      .Width($bits(entry_t)),
      .Depth(AsyncDepth),
      .Sync (Sync)
  ) u_req_inj_fifo (
      .clk_wr_i  (clk_tile_i),
      .rst_wr_ni (link_tile_n),
      .wr_valid_i(req_inj_tile_valid),
      .wr_ready_o(req_inj_tile_ready),
      .wr_data_i (req_inj_tile),
      .clk_rd_i  (clk_noc_i),
      .rst_rd_ni (link_noc_n),
      .rd_valid_o(req_inj_cross_valid),
      .rd_ready_i(req_inj_cross_ready),
      .rd_data_o (req_inj_cross)
  );

  wn_cdc_ini_guard #(
      .Cfg(Cfg)
  ) u_ini_guard (
      .clk_i      (clk_noc_i),
      .rst_ni     (rst_noc_ni),
      .tile_up_i  (tile_up),
      .open_o     (ini_guard_open),
      .req_valid_i(req_inj_cross_valid),
      .req_ready_o(req_inj_cross_ready),
      .req_head_i (req_inj_cross.head),
      .req_last_i (req_inj_cross.last),
      .req_be_i   (req_inj_cross.be),
      .req_data_i (req_inj_cross.data),
      .req_valid_o(req_inj_net_valid),
      .req_ready_i(req_inj_net_ready),
      .req_head_o (req_inj_net.head),
      .req_last_o (req_inj_net.last),
      .req_be_o   (req_inj_net.be),
      .req_data_o (req_inj_net.data),
      .rsp_valid_i(rsp_ej_net_valid),
      .rsp_ready_o(rsp_ej_net_ready),
      .rsp_head_i (rsp_ej_net.head),
      .rsp_last_i (rsp_ej_net.last),
      .rsp_be_i   (rsp_ej_net.be),
      .rsp_data_i (rsp_ej_net.data),
      .rsp_valid_o(rsp_ej_guard_valid),
      .rsp_ready_i(rsp_ej_guard_ready),
      .rsp_head_o (rsp_ej_guard.head),
      .rsp_last_o (rsp_ej_guard.last),
      .rsp_be_o   (rsp_ej_guard.be),
      .rsp_data_o (rsp_ej_guard.data)
  );

  // Contributions are steered to the reduction half per packet, at the header
  logic req_to_red;
  logic req_inj_ready;
  logic red_in_ready;

  if (HasRed) begin : g_red_steer
    logic steer_red_q;
    logic is_red;

    assign is_red     = req_inj_net.head &&
        (hdr_of(req_inj_net.data[WnHdrBits-1:0]).ptype == WnPktRedContrib);
    assign req_to_red = req_inj_net.head ? is_red : steer_red_q;

    always_ff @(posedge clk_noc_i or negedge rst_noc_ni) begin
      if (!rst_noc_ni) steer_red_q <= 1'b0;
      else if (req_inj_net_valid && req_inj_net_ready && req_inj_net.head) steer_red_q <= is_red;
    end
  end else begin : g_no_red_steer
    assign req_to_red = 1'b0;
  end

  assign req_inj_net_ready = req_to_red ? red_in_ready : req_inj_ready;

  wn_cdc_inj #(
      .Cfg       (Cfg),
      .flit_t    (flit_t),
      .CutThrough(Sync && (WordBytes >= FlitBytes))
  ) u_req_inj (
      .clk_i           (clk_noc_i),
      .rst_ni          (rst_noc_ni),
      .in_valid_i      (req_inj_net_valid && !req_to_red),
      .in_ready_o      (req_inj_ready),
      .in_head_i       (req_inj_net.head),
      .in_last_i       (req_inj_net.last),
      .in_be_i         (req_inj_net.be),
      .in_data_i       (req_inj_net.data),
      .flush_i         (1'b0),
      .flit_o          (req_inj_flit_o),
      .credit_i        (req_inj_credit_i),
      .qos_cfg_i       (qos_req_i),
      .credits_o       (req_inj_credits_o),
      .mc_enter_o      (mc_enter),
      .mc_leave_o      (mc_leave),
      .red_hdr_valid_i (HasRed && red_out_hdr_valid_i),
      .red_hdr_ready_o (red_out_hdr_ready_o),
      .red_hdr_i       (red_out_hdr_i),
      .red_data_valid_i(HasRed && red_out_data_valid_i),
      .red_data_ready_o(red_out_data_ready_o),
      .red_data_be_i   (red_out_data_be_i),
      .red_data_i      (red_out_data_i)
  );

  // --------------------------------------------------------------------------
  // Multicast queue credits
  // --------------------------------------------------------------------------

  // The initiator offers a multicast copy only against a credit for the
  // network-side multicast queue, so a held copy never stops the shared
  // request crossing. A credit is one whole packet of payload room. Copies
  // that were queued when the link reset fell leave without returning one,
  // because the tile side starts again with every credit.
  localparam int unsigned McCredits = 2;
  localparam int unsigned McCountBits = 3;

  logic [McCountBits-1:0] mc_held_q;
  logic [McCountBits-1:0] mc_held_d;
  logic [McCountBits-1:0] mc_old_q;
  logic                   mc_return;
  logic [McCountBits-1:0] mc_returned_q;
  logic [McCountBits-1:0] mc_returned_tile;
  logic [McCountBits-1:0] mc_seen_q;
  logic [McCountBits-1:0] mc_credits_q;
  logic                   mc_take;

  assign mc_held_d = mc_held_q + McCountBits'(mc_enter) - McCountBits'(mc_leave);
  assign mc_return = mc_leave && (mc_old_q == '0);

  always_ff @(posedge clk_noc_i or negedge rst_noc_ni) begin
    if (!rst_noc_ni) begin
      mc_held_q <= '0;
      mc_old_q  <= '0;
    end else begin
      mc_held_q <= mc_held_d;
      if (!link_up) mc_old_q <= mc_held_d;
      else if (mc_leave && mc_old_q != '0) mc_old_q <= mc_old_q - 1'b1;
    end
  end

  always_ff @(posedge clk_noc_i or negedge link_noc_n) begin
    if (!link_noc_n) mc_returned_q <= '0;
    else if (mc_return) mc_returned_q <= mc_returned_q + 1'b1;
  end

  if (Sync) begin : g_mc_sync
    assign mc_returned_tile = mc_returned_q;
  end else begin : g_mc_async
    logic [McCountBits-1:0] gray_q;
    logic [McCountBits-1:0] gray_tile;

    // The count crosses in Gray code from a register of its own
    always_ff @(posedge clk_noc_i or negedge link_noc_n) begin
      if (!link_noc_n) gray_q <= '0;
      else gray_q <= mc_returned_q ^ (mc_returned_q >> 1);
    end

    wn_sync #(
        .Width (McCountBits),
        .Stages(2)
    ) u_mc_returned_sync (
        .clk_i (clk_tile_i),
        .rst_ni(link_tile_n),
        .d_i   (gray_q),
        .q_o   (gray_tile)
    );

    always_comb begin
      mc_returned_tile[McCountBits-1] = gray_tile[McCountBits-1];
      for (int bit_index = McCountBits - 2; bit_index >= 0; bit_index--) begin
        mc_returned_tile[bit_index] = mc_returned_tile[bit_index+1] ^ gray_tile[bit_index];
      end
    end
  end

  assign mc_take = ini_req_hdr_valid_i && ini_req_hdr_ready_o &&
      (ini_req_hdr_i.hdr.ptype == WnPktMcastWrite);

  always_ff @(posedge clk_tile_i or negedge link_tile_n) begin
    if (!link_tile_n) begin
      mc_seen_q    <= '0;
      mc_credits_q <= McCountBits'(McCredits);
    end else begin
      mc_seen_q    <= mc_returned_tile;
      mc_credits_q <= mc_credits_q + (mc_returned_tile - mc_seen_q) - McCountBits'(mc_take);
    end
  end

  assign mc_room_o = (mc_credits_q != '0);

  // --------------------------------------------------------------------------
  // Response injection
  // --------------------------------------------------------------------------

  entry_t rsp_inj_tile;
  entry_t rsp_inj_cross;
  entry_t rsp_inj_net;
  logic   rsp_inj_tile_valid;
  logic   rsp_inj_tile_ready;
  logic   rsp_inj_cross_valid;
  logic   rsp_inj_cross_ready;
  logic   rsp_inj_net_valid;
  logic   rsp_inj_net_ready;
  logic   rsp_inj_flush;
  // Responses are never multicast
  /* verilator lint_off UNUSEDSIGNAL */
  logic   rsp_mc_enter;
  logic   rsp_mc_leave;
  /* verilator lint_on UNUSEDSIGNAL */

  entry_t req_ej_net;
  entry_t req_ej_red;
  entry_t req_ej_guard;
  logic   req_ej_red_valid;
  logic   req_ej_red_ready;
  logic   req_ej_net_valid;
  logic   req_ej_net_ready;
  logic   req_ej_guard_valid;
  logic   req_ej_guard_ready;

  wn_cdc_tile_inj #(
      .Cfg      (Cfg),
      .DropToEnd(1'b1)
  ) u_rsp_inj_tile (
      .clk_i       (clk_tile_i),
      .rst_ni      (rst_tile_ni),
      .open_i      (net_up_o),
      .hdr_valid_i (targ_rsp_hdr_valid_i),
      .hdr_ready_o (targ_rsp_hdr_ready_o),
      .hdr_i       (targ_rsp_hdr_i),
      .data_valid_i(targ_rsp_data_valid_i),
      .data_ready_o(targ_rsp_data_ready_o),
      .data_i      (targ_rsp_data_i),
      .be_i        (targ_rsp_be_i),
      .last_i      (targ_rsp_last_i),
      .out_valid_o (rsp_inj_tile_valid),
      .out_ready_i (rsp_inj_tile_ready),
      .out_head_o  (rsp_inj_tile.head),
      .out_last_o  (rsp_inj_tile.last),
      .out_be_o    (rsp_inj_tile.be),
      .out_data_o  (rsp_inj_tile.data)
  );

  wn_cdc_async_fifo #(
      .Width($bits(entry_t)),
      .Depth(AsyncDepth),
      .Sync (Sync)
  ) u_rsp_inj_fifo (
      .clk_wr_i  (clk_tile_i),
      .rst_wr_ni (link_tile_n),
      .wr_valid_i(rsp_inj_tile_valid),
      .wr_ready_o(rsp_inj_tile_ready),
      .wr_data_i (rsp_inj_tile),
      .clk_rd_i  (clk_noc_i),
      .rst_rd_ni (link_noc_n),
      .rd_valid_o(rsp_inj_cross_valid),
      .rd_ready_i(rsp_inj_cross_ready),
      .rd_data_o (rsp_inj_cross)
  );

  wn_cdc_targ_guard #(
      .Cfg(Cfg)
  ) u_targ_guard (
      .clk_i      (clk_noc_i),
      .rst_ni     (rst_noc_ni),
      .tile_up_i  (tile_up),
      .tile_x_i   (tile_x_i),
      .tile_y_i   (tile_y_i),
      .harvest_i  (harvest_i),
      .req_valid_i(req_ej_red_valid),
      .req_ready_o(req_ej_red_ready),
      .req_head_i (req_ej_red.head),
      .req_last_i (req_ej_red.last),
      .req_be_i   (req_ej_red.be),
      .req_data_i (req_ej_red.data),
      .req_valid_o(req_ej_guard_valid),
      .req_ready_i(req_ej_guard_ready),
      .req_head_o (req_ej_guard.head),
      .req_last_o (req_ej_guard.last),
      .req_be_o   (req_ej_guard.be),
      .req_data_o (req_ej_guard.data),
      .rsp_valid_i(rsp_inj_cross_valid),
      .rsp_ready_o(rsp_inj_cross_ready),
      .rsp_head_i (rsp_inj_cross.head),
      .rsp_last_i (rsp_inj_cross.last),
      .rsp_be_i   (rsp_inj_cross.be),
      .rsp_data_i (rsp_inj_cross.data),
      .rsp_valid_o(rsp_inj_net_valid),
      .rsp_ready_i(rsp_inj_net_ready),
      .rsp_head_o (rsp_inj_net.head),
      .rsp_last_o (rsp_inj_net.last),
      .rsp_be_o   (rsp_inj_net.be),
      .rsp_data_o (rsp_inj_net.data),
      .rsp_flush_o(rsp_inj_flush)
  );

  // The response network has no engine
  /* verilator lint_off UNUSEDSIGNAL */
  logic rsp_red_hdr_ready;
  logic rsp_red_data_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wn_cdc_inj #(
      .Cfg   (RspCfg),
      .flit_t(flit_t)
  ) u_rsp_inj (
      .clk_i           (clk_noc_i),
      .rst_ni          (rst_noc_ni),
      .in_valid_i      (rsp_inj_net_valid),
      .in_ready_o      (rsp_inj_net_ready),
      .in_head_i       (rsp_inj_net.head),
      .in_last_i       (rsp_inj_net.last),
      .in_be_i         (rsp_inj_net.be),
      .in_data_i       (rsp_inj_net.data),
      .flush_i         (rsp_inj_flush),
      .flit_o          (rsp_inj_flit_o),
      .credit_i        (rsp_inj_credit_i),
      .qos_cfg_i       (qos_rsp_i),
      .credits_o       (rsp_inj_credits_o),
      .mc_enter_o      (rsp_mc_enter),
      .mc_leave_o      (rsp_mc_leave),
      .red_hdr_valid_i (1'b0),
      .red_hdr_ready_o (rsp_red_hdr_ready),
      .red_hdr_i       ('0),
      .red_data_valid_i(1'b0),
      .red_data_ready_o(rsp_red_data_ready),
      .red_data_be_i   ('0),
      .red_data_i      ('0)
  );

  // --------------------------------------------------------------------------
  // Request ejection
  // --------------------------------------------------------------------------

  entry_t     req_ej_tile;
  logic       req_ej_tile_valid;
  logic       req_ej_tile_ready;
  wn_credit_t req_ej_credit_vc0;

  wn_cdc_ej #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_req_ej (
      .clk_i      (clk_noc_i),
      .rst_ni     (rst_noc_ni),
      .flit_i     (req_ej_flit_i),
      .credit_o   (req_ej_credit_vc0),
      .occupancy_o(req_ej_occupancy_o),
      .open_i     (1'b1),
      .out_valid_o(req_ej_net_valid),
      .out_ready_i(req_ej_net_ready),
      .out_head_o (req_ej_net.head),
      .out_last_o (req_ej_net.last),
      .out_be_o   (req_ej_net.be),
      .out_data_o (req_ej_net.data)
  );

  wn_cdc_async_fifo #(
      .Width($bits(entry_t)),
      .Depth(AsyncDepth),
      .Sync (Sync)
  ) u_req_ej_fifo (
      .clk_wr_i  (clk_noc_i),
      .rst_wr_ni (link_noc_n),
      .wr_valid_i(req_ej_guard_valid),
      .wr_ready_o(req_ej_guard_ready),
      .wr_data_i (req_ej_guard),
      .clk_rd_i  (clk_tile_i),
      .rst_rd_ni (link_tile_n),
      .rd_valid_o(req_ej_tile_valid),
      .rd_ready_i(req_ej_tile_ready),
      .rd_data_o (req_ej_tile)
  );

  wn_cdc_tile_ej #(
      .Cfg(Cfg)
  ) u_req_ej_tile (
      .clk_i       (clk_tile_i),
      .rst_ni      (link_tile_n),
      .in_valid_i  (req_ej_tile_valid),
      .in_ready_o  (req_ej_tile_ready),
      .in_head_i   (req_ej_tile.head),
      .in_last_i   (req_ej_tile.last),
      .in_be_i     (req_ej_tile.be),
      .in_data_i   (req_ej_tile.data),
      .hdr_valid_o (targ_req_hdr_valid_o),
      .hdr_ready_i (targ_req_hdr_ready_i),
      .hdr_o       (targ_req_hdr_o),
      .data_valid_o(targ_req_data_valid_o),
      .data_ready_i(targ_req_data_ready_i),
      .data_o      (targ_req_data_o),
      .be_o        (targ_req_be_o),
      .last_o      (targ_req_last_o)
  );

  // --------------------------------------------------------------------------
  // Response ejection
  // --------------------------------------------------------------------------

  entry_t rsp_ej_tile;
  logic   rsp_ej_tile_valid;
  logic   rsp_ej_tile_ready;

  wn_cdc_ej #(
      .Cfg   (RspCfg),
      .flit_t(flit_t)
  ) u_rsp_ej (
      .clk_i      (clk_noc_i),
      .rst_ni     (rst_noc_ni),
      .flit_i     (rsp_ej_flit_i),
      .credit_o   (rsp_ej_credit_o),
      .occupancy_o(rsp_ej_occupancy_o),
      .open_i     (1'b1),
      .out_valid_o(rsp_ej_net_valid),
      .out_ready_i(rsp_ej_net_ready),
      .out_head_o (rsp_ej_net.head),
      .out_last_o (rsp_ej_net.last),
      .out_be_o   (rsp_ej_net.be),
      .out_data_o (rsp_ej_net.data)
  );

  wn_cdc_async_fifo #(
      .Width($bits(entry_t)),
      .Depth(AsyncDepth),
      .Sync (Sync)
  ) u_rsp_ej_fifo (
      .clk_wr_i  (clk_noc_i),
      .rst_wr_ni (link_noc_n),
      .wr_valid_i(rsp_ej_guard_valid),
      .wr_ready_o(rsp_ej_guard_ready),
      .wr_data_i (rsp_ej_guard),
      .clk_rd_i  (clk_tile_i),
      .rst_rd_ni (link_tile_n),
      .rd_valid_o(rsp_ej_tile_valid),
      .rd_ready_i(rsp_ej_tile_ready),
      .rd_data_o (rsp_ej_tile)
  );

  wn_cdc_tile_ej #(
      .Cfg(Cfg)
  ) u_rsp_ej_tile (
      .clk_i       (clk_tile_i),
      .rst_ni      (link_tile_n),
      .in_valid_i  (rsp_ej_tile_valid),
      .in_ready_o  (rsp_ej_tile_ready),
      .in_head_i   (rsp_ej_tile.head),
      .in_last_i   (rsp_ej_tile.last),
      .in_be_i     (rsp_ej_tile.be),
      .in_data_i   (rsp_ej_tile.data),
      .hdr_valid_o (ini_rsp_hdr_valid_o),
      .hdr_ready_i (ini_rsp_hdr_ready_i),
      .hdr_o       (ini_rsp_hdr_o),
      .data_valid_o(ini_rsp_data_valid_o),
      .data_ready_i(ini_rsp_data_ready_i),
      .data_o      (ini_rsp_data_o),
      .be_o        (ini_rsp_be_o),
      .last_o      (ini_rsp_last_o)
  );

  // --------------------------------------------------------------------------
  // Reduction half
  // --------------------------------------------------------------------------

  if (HasRed) begin : g_red

    localparam int unsigned PendBits = $clog2(max_pkt(Cfg) + 2);

    logic [WnRedGroups-1:0][WnRedGenBits:0]   state_noc;
    logic [WnRedGroups-1:0][WnRedSeqBits-1:0] seq_noc;
    logic [WnRedGroups-1:0][WnRedSeqBits-1:0] done_noc;
    logic [15:0]                              drops_noc;
    wn_red_event_t                            event_noc;

    wn_cdc_red #(
        .Cfg(Cfg)
    ) u_red (
        .clk_i         (clk_noc_i),
        .rst_ni        (rst_noc_ni),
        .tile_x_i      (tile_x_i),
        .tile_y_i      (tile_y_i),
        .tile_up_i     (tile_up),
        .group_i       (red_group_i),
        .in_valid_i    (req_inj_net_valid && req_to_red),
        .in_ready_o    (red_in_ready),
        .in_head_i     (req_inj_net.head),
        .in_last_i     (req_inj_net.last),
        .in_be_i       (req_inj_net.be),
        .in_data_i     (req_inj_net.data),
        .loc_valid_o   (red_loc_valid_o),
        .loc_ready_i   (red_loc_ready_i),
        .loc_head_o    (red_loc_head_o),
        .loc_tail_o    (red_loc_tail_o),
        .loc_be_o      (red_loc_be_o),
        .loc_data_o    (red_loc_data_o),
        .ej_valid_i    (req_ej_net_valid),
        .ej_ready_o    (req_ej_net_ready),
        .ej_head_i     (req_ej_net.head),
        .ej_last_i     (req_ej_net.last),
        .ej_be_i       (req_ej_net.be),
        .ej_data_i     (req_ej_net.data),
        .ej_valid_o    (req_ej_red_valid),
        .ej_ready_i    (req_ej_red_ready),
        .ej_head_o     (req_ej_red.head),
        .ej_last_o     (req_ej_red.last),
        .ej_be_o       (req_ej_red.be),
        .ej_data_o     (req_ej_red.data),
        .engine_event_i(red_event_i),
        .state_o       (state_noc),
        .seq_o         (seq_noc),
        .done_o        (done_noc),
        .drops_o       (drops_noc),
        .event_o       (event_noc)
    );

    wn_cdc_red_cross #(
        .Sync(Sync)
    ) u_red_cross (
        .clk_noc_i   (clk_noc_i),
        .rst_noc_ni  (rst_noc_ni),
        .link_noc_ni (link_noc_n),
        .clk_tile_i  (clk_tile_i),
        .link_tile_ni(link_tile_n),
        .state_i     (state_noc),
        .seq_i       (seq_noc),
        .done_i      (done_noc),
        .drops_i     (drops_noc),
        .event_a_i   (red_event_i),
        .event_b_i   (event_noc),
        .state_o     (red_state_o),
        .seq_o       (red_seq_o),
        .done_o      (red_done_o),
        .drops_o     (red_drops_o),
        .event_o     (red_event_o)
    );

    // The local output's VC 1 credits come from the engine and follow the
    // VC 0 credit of the same cycle
    logic [PendBits-1:0] pend_q;
    logic                vc1_send;

    assign vc1_send = !req_ej_credit_vc0.valid && (pend_q != '0 || red_part_credit_i);

    always_ff @(posedge clk_noc_i or negedge rst_noc_ni) begin
      if (!rst_noc_ni) pend_q <= '0;
      else pend_q <= pend_q + PendBits'(red_part_credit_i) - PendBits'(vc1_send);
    end

    always_comb begin
      req_ej_credit_o = req_ej_credit_vc0;
      if (vc1_send) begin
        req_ej_credit_o.valid = 1'b1;
        req_ej_credit_o.vc    = WnVcBits'(1);
      end
    end

`ifndef SYNTHESIS
    a_red_credit :
    assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                     32'(pend_q) <= max_pkt(Cfg) && (!req_ej_credit_vc0.valid ||
                     req_ej_credit_vc0.vc == '0));
`endif

  end else begin : g_no_red

    assign red_in_ready       = 1'b1;
    assign red_loc_valid_o    = 1'b0;
    assign red_loc_head_o     = 1'b0;
    assign red_loc_tail_o     = 1'b0;
    assign red_loc_be_o       = '0;
    assign red_loc_data_o     = '0;
    assign req_ej_red_valid   = req_ej_net_valid;
    assign req_ej_net_ready   = req_ej_red_ready;
    assign req_ej_red         = req_ej_net;
    assign red_state_o        = '0;
    assign red_seq_o          = '0;
    assign red_done_o         = '0;
    assign red_drops_o        = '0;
    assign red_event_o        = '0;
    assign req_ej_credit_o    = req_ej_credit_vc0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_red;
    assign unused_red = (|red_group_i) ^ red_loc_ready_i ^ red_part_credit_i ^ (|red_event_i);
    /* verilator lint_on UNUSEDSIGNAL */

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (cfg_valid(Cfg))
    else $fatal(1, "wn_cdc: configuration out of range");
  end

  a_noc_credits :
  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   req_ej_occupancy_o <= WnCntBits'(eject_depth(
      Cfg
  )) && (!mc_leave || mc_held_q != '0) && rsp_inj_credits_o <= WnCntBits'(buf_depth(
      RspCfg
  )));

  // Link resets asserted with their domain resets, and the network half
  // within one clock of the tile level falling. A reset that is low from
  // time zero clears a link register only at the first edge, so the domain
  // resets are checked over two samples.
  a_link_noc :
  assert property (@(posedge clk_noc_i) (!rst_noc_ni [* 2] |-> !link_noc_n && !link_up) and
                   (rst_noc_ni [* 2] |-> link_noc_n == link_up));

  a_link_tile :
  assert property (@(posedge clk_tile_i) !(rst_tile_ni && rst_noc_ni) [* 2] |-> !link_tile_n);

  if (Sync) begin : g_link_sync_check
    a_link_follow :
    assert property (@(posedge clk_noc_i) !rst_tile_ni [* 2] |-> !link_noc_n);
  end else begin : g_link_async_check
    a_link_follow :
    assert property (@(posedge clk_noc_i) !tile_open |=> !link_noc_n);

    // Nothing is offered into a crossing whose tile half is held
    a_tile_order :
    assert property (@(posedge clk_tile_i) disable iff (!rst_tile_ni || !rst_noc_ni)
                     !link_tile_n |-> !net_up_o && !net_ready_o);
  end

  a_mc_credits :
  assert property (@(posedge clk_tile_i) disable iff (!link_tile_n || !rst_tile_ni || !rst_noc_ni)
                   mc_credits_q <= McCountBits'(McCredits) && (!mc_take || mc_room_o));
`endif

endmodule
