// ============================================================================
// wn_ni_init.sv : AXI4 initiator port with its reorder buffer
// ============================================================================

module wn_ni_init
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    parameter  type         ini_req_t  = logic,
    parameter  type         ini_resp_t = logic,
    localparam int unsigned DataBits   = Cfg.axi_data_width,
    localparam int unsigned StrbBits   = DataBits / 8
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [WnCoordBits-1:0] tile_x_i,
    input  logic          [WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                     harvest_i,
    input  logic                            net_ready_i,
    input  logic                            net_up_i,
    input  logic                            mc_room_i,
    input  ini_req_t                        axi_req_i,
    output ini_resp_t                       axi_resp_o,
    input  wn_mc_entry_t  [WnMcEntries-1:0] mc_table_i,
    input  logic          [            3:0] qos_thresh_i,
    output wn_err_event_t [            1:0] err_event_o,
    // Reduction windows, and the stamped and result counts of the network
    // half, all in the tile clock
    input  wn_red_window_t [WnRedGroups-1:0] red_window_i,
    input  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq_i,
    input  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_done_i,
    output wn_red_event_t                   red_event_o,
    output logic                            req_hdr_valid_o,
    input  logic                            req_hdr_ready_i,
    output wn_pkt_hdr_t                     req_hdr_o,
    output logic                            req_data_valid_o,
    input  logic                            req_data_ready_i,
    output logic          [   DataBits-1:0] req_data_o,
    output logic          [   StrbBits-1:0] req_be_o,
    output logic                            req_last_o,
    input  logic                            rsp_hdr_valid_i,
    output logic                            rsp_hdr_ready_o,
    // Responses carry no multicast map
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_pkt_hdr_t                     rsp_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            rsp_data_valid_i,
    output logic                            rsp_data_ready_o,
    input  logic          [   DataBits-1:0] rsp_data_i,
    // Read response enables repeat what the slot already knows
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [   StrbBits-1:0] rsp_be_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            rsp_last_i
);

  localparam int unsigned IdBits = Cfg.axi_id_width;

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------

  logic                           rd_pkt_valid;
  logic                           rd_pkt_ready;
  wn_hdr_t                        rd_hdr;
  logic                           rd_alloc_valid;
  logic                           rd_alloc_ready;
  logic          [WnSlotBits-1:0] rd_alloc_slot;
  logic          [    IdBits-1:0] rd_alloc_id;
  rob_alloc_t                     rd_alloc;
  logic                           rd_hazard;
  wn_err_event_t                  rd_event;
  logic                           rd_cut;

  wn_ni_init_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .harvest_i    (harvest_i),
      .net_ready_i  (net_ready_i),
      .net_up_i     (net_up_i),
      .ar_valid_i   (axi_req_i.ar_valid),
      .ar_ready_o   (axi_resp_o.ar_ready),
      .ar_id_i      (axi_req_i.ar.id),
      .ar_addr_i    (axi_req_i.ar.addr),
      .ar_len_i     (axi_req_i.ar.len),
      .ar_size_i    (axi_req_i.ar.size),
      .ar_burst_i   (axi_req_i.ar.burst),
      .ar_prot_i    (axi_req_i.ar.prot),
      .ar_qos_i     (axi_req_i.ar.qos),
      .mc_table_i   (mc_table_i),
      .red_window_i (red_window_i),
      .qos_thresh_i (qos_thresh_i),
      .pkt_valid_o  (rd_pkt_valid),
      .pkt_ready_i  (rd_pkt_ready),
      .hdr_o        (rd_hdr),
      .alloc_valid_o(rd_alloc_valid),
      .alloc_ready_i(rd_alloc_ready),
      .alloc_id_o   (rd_alloc_id),
      .alloc_o      (rd_alloc),
      .hazard_i     (rd_hazard),
      .event_o      (rd_event),
      .cut_o        (rd_cut)
  );

  // --------------------------------------------------------------------------
  // Write requests
  // --------------------------------------------------------------------------

  logic                            wr_pkt_valid;
  logic                            wr_pkt_ready;
  wn_hdr_t                         wr_hdr;
  logic          [WnMcMapBits-1:0] wr_mc_map;
  logic                            wr_alloc_valid;
  logic                            wr_alloc_ready;
  logic          [ WnSlotBits-1:0] wr_alloc_slot;
  logic          [     IdBits-1:0] wr_alloc_id;
  rob_alloc_t                      wr_alloc;
  logic                            wr_hazard;
  wn_err_event_t                   wr_event;
  logic                            wr_cut;

  wn_ni_init_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_x_i     (tile_x_i),
      .tile_y_i     (tile_y_i),
      .harvest_i    (harvest_i),
      .net_ready_i  (net_ready_i),
      .net_up_i     (net_up_i),
      .mc_room_i    (mc_room_i),
      .aw_valid_i   (axi_req_i.aw_valid),
      .aw_ready_o   (axi_resp_o.aw_ready),
      .aw_id_i      (axi_req_i.aw.id),
      .aw_addr_i    (axi_req_i.aw.addr),
      .aw_len_i     (axi_req_i.aw.len),
      .aw_size_i    (axi_req_i.aw.size),
      .aw_burst_i   (axi_req_i.aw.burst),
      .aw_prot_i    (axi_req_i.aw.prot),
      .aw_qos_i     (axi_req_i.aw.qos),
      .w_valid_i    (axi_req_i.w_valid),
      .w_ready_o    (axi_resp_o.w_ready),
      .w_data_i     (axi_req_i.w.data),
      .w_strb_i     (axi_req_i.w.strb),
      .w_last_i     (axi_req_i.w.last),
      .mc_table_i   (mc_table_i),
      .red_window_i (red_window_i),
      .red_seq_i    (red_seq_i),
      .red_done_i   (red_done_i),
      .qos_thresh_i (qos_thresh_i),
      .pkt_valid_o  (wr_pkt_valid),
      .pkt_ready_i  (wr_pkt_ready),
      .hdr_o        (wr_hdr),
      .mc_map_o     (wr_mc_map),
      .data_valid_o (req_data_valid_o),
      .data_ready_i (req_data_ready_i),
      .data_o       (req_data_o),
      .be_o         (req_be_o),
      .last_o       (req_last_o),
      .alloc_valid_o(wr_alloc_valid),
      .alloc_ready_i(wr_alloc_ready),
      .alloc_slot_i (wr_alloc_slot),
      .alloc_id_o   (wr_alloc_id),
      .alloc_o      (wr_alloc),
      .hazard_i     (wr_hazard),
      .event_o      (wr_event),
      .red_event_o  (red_event_o),
      .cut_o        (wr_cut)
  );

  // --------------------------------------------------------------------------
  // Header channel
  // --------------------------------------------------------------------------

  localparam int unsigned RunBits = $clog2(WnQosHighRun + 1);

  // A header that has been offered stays selected until it is taken
  logic                    pick_write;
  logic                    hold_q;
  logic                    hold_write_q;
  logic                    turn_write_q;
  logic                    classes_differ;
  logic                    low_due;
  logic                    hdr_fire;
  logic      [RunBits-1:0] high_run_q;
  wn_hdr_t                 hdr;
  wn_route_t               route;

  // Between directions a high packet goes first, until a waiting low packet
  // has been passed WnQosHighRun times
  assign classes_differ = rd_pkt_valid && wr_pkt_valid && (rd_hdr.qos_high != wr_hdr.qos_high);
  assign low_due        = (high_run_q == RunBits'(WnQosHighRun));

  always_comb begin
    if (hold_q) pick_write = hold_write_q;
    else if (classes_differ) pick_write = wr_hdr.qos_high ^ low_due;
    else if (rd_pkt_valid && wr_pkt_valid) pick_write = turn_write_q;
    else pick_write = wr_pkt_valid;
  end

  assign req_hdr_valid_o = rd_pkt_valid || wr_pkt_valid;
  assign rd_pkt_ready    = req_hdr_ready_i && !pick_write;
  assign wr_pkt_ready    = req_hdr_ready_i && pick_write;
  assign hdr_fire        = req_hdr_valid_o && req_hdr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      hold_write_q <= 1'b0;
      turn_write_q <= 1'b0;
      high_run_q   <= '0;
    end else begin
      hold_q       <= req_hdr_valid_o && !req_hdr_ready_i;
      hold_write_q <= pick_write;
      if (hdr_fire) turn_write_q <= !pick_write;
      if (hdr_fire && classes_differ) begin
        high_run_q <= !hdr.qos_high ? '0 : low_due ? high_run_q : high_run_q + 1'b1;
      end else if (hdr_fire && !hdr.qos_high) begin
        high_run_q <= '0;
      end
    end
  end

  wn_route #(
      .Cfg(Cfg)
  ) u_route (
      .cur_x_i  (tile_x_i),
      .cur_y_i  (tile_y_i),
      .harvest_i(harvest_i),
      .dst_x_i  (hdr.dst_x),
      .dst_y_i  (hdr.dst_y),
      .route_o  (route)
  );

  always_comb begin
    hdr              = pick_write ? wr_hdr : rd_hdr;
    hdr.src_x        = tile_x_i;
    hdr.src_y        = tile_y_i;
    hdr.tag.epoch    = '0;
    hdr.tag.is_write = pick_write;
    hdr.tag.slot     = pick_write ? wr_hdr.tag.slot : rd_alloc_slot;
  end

  // A multicast copy brings the route of its trunk from the split, and a
  // contribution, which never enters a router, has none
  always_comb begin
    req_hdr_o     = '0;
    req_hdr_o.hdr = hdr;
    if (hdr.ptype == WnPktMcastWrite) begin
      req_hdr_o.mc_map = wr_mc_map;
    end else if (hdr.ptype != WnPktRedContrib) begin
      req_hdr_o.hdr.route = route;
    end
  end

  // --------------------------------------------------------------------------
  // Reorder buffer
  // --------------------------------------------------------------------------

  logic                         b_valid;
  logic          [  IdBits-1:0] b_id;
  wn_resp_e                     b_resp;
  logic                         r_valid;
  logic          [  IdBits-1:0] r_id;
  logic          [DataBits-1:0] r_data;
  wn_resp_e                     r_resp;
  logic                         r_last;

  logic                         rob_cut;
  wn_err_event_t                rob_event;

  wn_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (!net_up_i),
      .rd_alloc_valid_i(rd_alloc_valid),
      .rd_alloc_ready_o(rd_alloc_ready),
      .rd_alloc_slot_o (rd_alloc_slot),
      .rd_alloc_id_i   (rd_alloc_id),
      .rd_alloc_i      (rd_alloc),
      .rd_query_id_i   (rd_alloc_id),
      .rd_query_i      (rd_alloc.place),
      .rd_hazard_o     (rd_hazard),
      .wr_alloc_valid_i(wr_alloc_valid),
      .wr_alloc_ready_o(wr_alloc_ready),
      .wr_alloc_slot_o (wr_alloc_slot),
      .wr_alloc_id_i   (wr_alloc_id),
      .wr_alloc_i      (wr_alloc),
      .wr_query_id_i   (wr_alloc_id),
      .wr_query_i      (wr_alloc.place),
      .wr_hazard_o     (wr_hazard),
      .rsp_hdr_valid_i (rsp_hdr_valid_i),
      .rsp_hdr_ready_o (rsp_hdr_ready_o),
      .rsp_hdr_i       (rsp_hdr_i.hdr),
      .rsp_data_valid_i(rsp_data_valid_i),
      .rsp_data_ready_o(rsp_data_ready_o),
      .rsp_data_i      (rsp_data_i),
      .rsp_last_i      (rsp_last_i),
      .b_valid_o       (b_valid),
      .b_ready_i       (axi_req_i.b_ready),
      .b_id_o          (b_id),
      .b_resp_o        (b_resp),
      .r_valid_o       (r_valid),
      .r_ready_i       (axi_req_i.r_ready),
      .r_id_o          (r_id),
      .r_data_o        (r_data),
      .r_resp_o        (r_resp),
      .r_last_o        (r_last),
      .err_event_o     (rob_event),
      .cut_o           (rob_cut)
  );

  assign axi_resp_o.b_valid = b_valid;
  assign axi_resp_o.b.id    = b_id;
  assign axi_resp_o.b.resp  = b_resp;
  assign axi_resp_o.r_valid = r_valid;
  assign axi_resp_o.r.id    = r_id;
  assign axi_resp_o.r.data  = r_data;
  assign axi_resp_o.r.resp  = r_resp;
  assign axi_resp_o.r.last  = r_last;

  // --------------------------------------------------------------------------
  // Response errors
  // --------------------------------------------------------------------------

  // Packets carry physical coordinates, and software reads logical ones, so
  // the X and Y of the reported address become line positions here
  localparam int unsigned TileX = Cfg.local_addr_width;
  localparam int unsigned TileY = TileX + WnCoordBits;

  always_comb begin
    err_event_o[1] = rob_event;
    err_event_o[1].addr[TileX+:WnCoordBits] =
        line_pos(harvest_i.x, rob_event.addr[TileX+:WnCoordBits], Cfg.num_x);
    err_event_o[1].addr[TileY+:WnCoordBits] =
        line_pos(harvest_i.y, rob_event.addr[TileY+:WnCoordBits], Cfg.num_y);
  end

  // --------------------------------------------------------------------------
  // Decode errors and network reset
  // --------------------------------------------------------------------------

  // A network reset is reported once, and only when it ended a transaction
  logic          net_reported_q;
  wn_err_event_t net_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      net_reported_q <= 1'b0;
      net_event_q    <= '0;
    end else begin
      net_event_q.valid <= !net_reported_q && (rd_cut || wr_cut || rob_cut);
      net_event_q.kind  <= WnErrBits'(1) << WnErrNetReset;
      net_event_q.resp  <= WnRespSlverr;
      if (net_up_i) net_reported_q <= 1'b0;
      else if (rd_cut || wr_cut || rob_cut) net_reported_q <= 1'b1;
    end
  end

  // Both kinds are kept when both directions report in one cycle; the
  // address and ID are those of the read, then of the write.
  always_comb begin
    err_event_o[0] = rd_event.valid ? rd_event : wr_event.valid ? wr_event : net_event_q;
    err_event_o[0].kind = (rd_event.valid ? rd_event.kind : '0) |
        (wr_event.valid ? wr_event.kind : '0) | (net_event_q.valid ? net_event_q.kind : '0);
    err_event_o[0].valid = rd_event.valid || wr_event.valid || net_event_q.valid;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The low class is not checked while a header is held
  a_flow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   high_run_q <= RunBits'(WnQosHighRun) &&
                   (hold_q || !(classes_differ && low_due) || pick_write != wr_hdr.qos_high) &&
                   ((net_ready_i && net_up_i) || (!axi_resp_o.aw_ready && !axi_resp_o.w_ready &&
                                                  !axi_resp_o.ar_ready)));
  c_low_due :
  cover property (@(posedge clk_i) disable iff (!rst_ni) classes_differ && low_due && hdr_fire);

  // A unicast header never names a disabled tile
  a_hdr_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !req_hdr_valid_o || hdr.ptype == WnPktMcastWrite || hdr.ptype == WnPktRedContrib ||
                   (harvest_i.valid && harvest_i.x.enabled[hdr.dst_x] &&
                    harvest_i.y.enabled[hdr.dst_y]));

  a_hdr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !net_up_i)
                   req_hdr_valid_o && !req_hdr_ready_i |=> req_hdr_valid_o && $stable(
      req_hdr_o
  ));
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_resp_o.b_valid && !axi_req_i.b_ready |=> axi_resp_o.b_valid &&
                   $stable(
      axi_resp_o.b
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_resp_o.r_valid && !axi_req_i.r_ready |=> axi_resp_o.r_valid &&
                   $stable(
      axi_resp_o.r
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.aw_valid && !axi_resp_o.aw_ready |=> $stable(
      axi_req_i.aw
  ));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.ar_valid && !axi_resp_o.ar_ready |=> $stable(
      axi_req_i.ar
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.w_valid && !axi_resp_o.w_ready |=> axi_req_i.w_valid &&
                   $stable(
      axi_req_i.w
  ));
`endif

endmodule
