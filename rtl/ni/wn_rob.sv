// ============================================================================
// wn_rob.sv : per-ID reorder buffer for read and write responses
// ============================================================================

module wn_rob
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    localparam int unsigned IdBits   = Cfg.axi_id_width,
    localparam int unsigned DataBits = Cfg.axi_data_width
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           rd_alloc_valid_i,
    output logic                           rd_alloc_ready_o,
    output logic          [WnSlotBits-1:0] rd_alloc_slot_o,
    input  logic          [    IdBits-1:0] rd_alloc_id_i,
    input  rob_alloc_t                     rd_alloc_i,
    input  logic          [    IdBits-1:0] rd_query_id_i,
    input  rob_place_t                     rd_query_i,
    output logic                           rd_hazard_o,
    input  logic                           wr_alloc_valid_i,
    output logic                           wr_alloc_ready_o,
    output logic          [WnSlotBits-1:0] wr_alloc_slot_o,
    input  logic          [    IdBits-1:0] wr_alloc_id_i,
    input  rob_alloc_t                     wr_alloc_i,
    input  logic          [    IdBits-1:0] wr_query_id_i,
    input  rob_place_t                     wr_query_i,
    output logic                           wr_hazard_o,
    input  logic                           rsp_hdr_valid_i,
    output logic                           rsp_hdr_ready_o,
    input  wn_hdr_t                        rsp_hdr_i,
    input  logic                           rsp_data_valid_i,
    output logic                           rsp_data_ready_o,
    input  logic          [  DataBits-1:0] rsp_data_i,
    input  logic                           rsp_last_i,
    output logic                           b_valid_o,
    input  logic                           b_ready_i,
    output logic          [    IdBits-1:0] b_id_o,
    output wn_resp_e                       b_resp_o,
    output logic                           r_valid_o,
    input  logic                           r_ready_i,
    output logic          [    IdBits-1:0] r_id_o,
    output logic          [  DataBits-1:0] r_data_o,
    output wn_resp_e                       r_resp_o,
    output logic                           r_last_o,
    output wn_err_event_t                  err_event_o,
    output logic                           cut_o
);

  localparam int unsigned LocalBits = Cfg.local_addr_width;
  localparam int unsigned AddrBits = Cfg.axi_addr_width;

  // --------------------------------------------------------------------------
  // Response dispatch
  // --------------------------------------------------------------------------

  // A read response header waits while the data of the one before is still
  // being stored, so headers and data words stay paired. Acks never wait.
  // While the network is in reset everything that arrives is dropped.
  logic                    hdr_fire;
  logic                    hdr_is_read;
  logic                    rd_hdr_ready;
  logic                    ack_valid;
  logic       [IdBits-1:0] rd_err_id;
  logic       [IdBits-1:0] wr_err_id;
  rob_place_t              rd_err_place;
  rob_place_t              wr_err_place;
  logic       [       7:0] rd_err_offset;
  logic       [       7:0] wr_err_offset;

  logic                    rd_data_ready;
  logic                    rd_cut;
  logic                    wr_cut;

  assign hdr_is_read      = (rsp_hdr_i.ptype == WnPktReadResp);
  assign rsp_hdr_ready_o  = (hdr_is_read && !flush_i) ? rd_hdr_ready : 1'b1;
  assign hdr_fire         = rsp_hdr_valid_i && rsp_hdr_ready_o && !flush_i;
  assign ack_valid        = hdr_fire && !hdr_is_read;
  assign rsp_data_ready_o = rd_data_ready || flush_i;
  assign cut_o            = rd_cut || wr_cut;

  // --------------------------------------------------------------------------
  // Read and write sides
  // --------------------------------------------------------------------------

  wn_rob_rd #(
      .Cfg   (Cfg),
      .IdBits(IdBits)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_valid_i(rd_alloc_valid_i),
      .alloc_ready_o(rd_alloc_ready_o),
      .alloc_slot_o (rd_alloc_slot_o),
      .alloc_id_i   (rd_alloc_id_i),
      .alloc_i      (rd_alloc_i),
      .query_id_i   (rd_query_id_i),
      .query_place_i(rd_query_i),
      .hazard_o     (rd_hazard_o),
      .hdr_valid_i  (rsp_hdr_valid_i && hdr_is_read && !flush_i),
      .hdr_ready_o  (rd_hdr_ready),
      .hdr_slot_i   (rsp_hdr_i.tag.slot),
      .hdr_resp_i   (rsp_hdr_i.resp),
      .hdr_len_i    (rsp_hdr_i.len),
      .hdr_id_o     (rd_err_id),
      .hdr_place_o  (rd_err_place),
      .hdr_offset_o (rd_err_offset),
      .data_valid_i (rsp_data_valid_i && !flush_i),
      .data_ready_o (rd_data_ready),
      .data_i       (rsp_data_i),
      .data_last_i  (rsp_last_i),
      .r_valid_o    (r_valid_o),
      .r_ready_i    (r_ready_i),
      .r_id_o       (r_id_o),
      .r_data_o     (r_data_o),
      .r_resp_o     (r_resp_o),
      .r_last_o     (r_last_o),
      .cut_o        (rd_cut)
  );

  wn_rob_wr #(
      .IdBits(IdBits)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_valid_i(wr_alloc_valid_i),
      .alloc_ready_o(wr_alloc_ready_o),
      .alloc_slot_o (wr_alloc_slot_o),
      .alloc_id_i   (wr_alloc_id_i),
      .alloc_i      (wr_alloc_i),
      .query_id_i   (wr_query_id_i),
      .query_place_i(wr_query_i),
      .hazard_o     (wr_hazard_o),
      .ack_valid_i  (ack_valid),
      .ack_slot_i   (rsp_hdr_i.tag.slot),
      .ack_resp_i   (rsp_hdr_i.resp),
      .ack_id_o     (wr_err_id),
      .ack_place_o  (wr_err_place),
      .ack_offset_o (wr_err_offset),
      .b_valid_o    (b_valid_o),
      .b_ready_i    (b_ready_i),
      .b_id_o       (b_id_o),
      .b_resp_o     (b_resp_o),
      .cut_o        (wr_cut)
  );

  // --------------------------------------------------------------------------
  // Error responses
  // --------------------------------------------------------------------------

  wn_err_event_t        event_q;
  wn_resp_e             hdr_resp;
  rob_place_t           err_place;
  logic          [ 7:0] err_offset;
  logic          [63:0] err_addr;

  assign hdr_resp   = resp_clean(rsp_hdr_i.resp);
  assign err_place  = hdr_is_read ? rd_err_place : wr_err_place;
  assign err_offset = hdr_is_read ? rd_err_offset : wr_err_offset;

  // The address is rebuilt from the slot, as the first byte of the packet
  localparam logic [63:0] TileMask = (64'd1 << (LocalBits + 8)) - 64'd1;
  localparam logic [63:0] AddrMask = (AddrBits >= 64) ? '1 : ((64'd1 << AddrBits) - 64'd1);

  // A multicast ack names the tile that answered instead
  logic [WnCoordBits-1:0] err_x;
  logic [WnCoordBits-1:0] err_y;

  assign err_x = err_place.all_tiles ? rsp_hdr_i.src_x : err_place.x;
  assign err_y = err_place.all_tiles ? rsp_hdr_i.src_y : err_place.y;
  assign err_addr = (Cfg.net_base & ~TileMask & AddrMask) |
      64'({err_y, err_x, err_place.block[LocalBits-9:0], err_offset});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q.valid <= hdr_fire && (hdr_resp != WnRespOkay);
      event_q.kind  <= WnErrBits'(1) << WnErrResp;
      event_q.addr  <= err_addr;
      event_q.id    <= 16'(hdr_is_read ? rd_err_id : wr_err_id);
      event_q.write <= !hdr_is_read;
      event_q.resp  <= hdr_resp;
    end
  end

  assign err_event_o = event_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_hdr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !rsp_hdr_valid_i || (rsp_hdr_i.ptype inside {WnPktReadResp, WnPktWriteAck} &&
                                        rsp_hdr_i.tag.is_write == !hdr_is_read));

  a_hdr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   rsp_hdr_valid_i && !rsp_hdr_ready_o |=> rsp_hdr_valid_i && $stable(
      rsp_hdr_i
  ));
  a_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   rsp_data_valid_i && !rsp_data_ready_o |=> rsp_data_valid_i &&
                   $stable(
      rsp_data_i
  ));
`endif

endmodule
