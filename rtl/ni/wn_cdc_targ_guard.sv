// ============================================================================
// wn_cdc_targ_guard.sv : target request slots and error responses
// ============================================================================

module wn_cdc_targ_guard
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           tile_up_i,
    input  logic        [ WnCoordBits-1:0] tile_x_i,
    input  logic        [ WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                    harvest_i,
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  logic                           req_head_i,
    input  logic                           req_last_i,
    input  logic        [  EntryBytes-1:0] req_be_i,
    input  logic        [EntryBytes*8-1:0] req_data_i,
    output logic                           req_valid_o,
    input  logic                           req_ready_i,
    output logic                           req_head_o,
    output logic                           req_last_o,
    output logic        [  EntryBytes-1:0] req_be_o,
    output logic        [EntryBytes*8-1:0] req_data_o,
    input  logic                           rsp_valid_i,
    output logic                           rsp_ready_o,
    input  logic                           rsp_head_i,
    input  logic                           rsp_last_i,
    input  logic        [  EntryBytes-1:0] rsp_be_i,
    input  logic        [EntryBytes*8-1:0] rsp_data_i,
    output logic                           rsp_valid_o,
    input  logic                           rsp_ready_i,
    output logic                           rsp_head_o,
    output logic                           rsp_last_o,
    output logic        [  EntryBytes-1:0] rsp_be_o,
    output logic        [EntryBytes*8-1:0] rsp_data_o,
    output logic                           rsp_flush_o
);

  localparam int unsigned NumSlots = Cfg.targ_outstanding;
  localparam int unsigned SlotBits = (NumSlots <= 2) ? 1 : $clog2(NumSlots);

  // Request fields that an error response needs
  typedef struct packed {
    logic                      write;
    logic [WnCoordBits-1:0]    src_x;
    logic [WnCoordBits-1:0]    src_y;
    wn_tag_t                   tag;
    logic                      qos_high;
    logic                      last;
    logic [WnLocalAddrMax-1:0] addr;
    logic [7:0]                beats;
    logic [2:0]                size;
    wn_burst_e                 burst;
    logic [8:0]                bytes;
  } context_t;

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  // A slot is kept while its request is in the tile domain, and pending
  // while its error response waits to be built. A slot loaded into the error
  // register stays busy until that response has been taken.
  logic     [NumSlots-1:0] busy_q;
  logic     [NumSlots-1:0] kept_q;
  logic     [NumSlots-1:0] pending_q;
  context_t                ctx_q       [NumSlots];
  logic                    tile_up_q;
  logic                    advance;
  logic     [SlotBits-1:0] free_slot;
  logic                    any_free;
  logic     [SlotBits-1:0] err_slot;
  logic                    any_pending;

  assign advance = tile_up_q && !tile_up_i;

  always_comb begin
    free_slot   = '0;
    any_free    = 1'b0;
    err_slot    = '0;
    any_pending = 1'b0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = SlotBits'(slot);
        any_free  = 1'b1;
      end
      if (pending_q[slot]) begin
        err_slot    = SlotBits'(slot);
        any_pending = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Requests into the tile
  // --------------------------------------------------------------------------

  // A request passes only while the tile is up and no error response is
  // outstanding. Otherwise its header takes a slot for an error response
  // and its payload is dropped.
  // The route and multicast fields of a request are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  wn_hdr_t  req_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  context_t req_ctx;
  logic     err_valid_q;
  logic     req_pass_q;
  logic     req_forward;
  logic     req_fire;
  logic     req_alloc;
  logic     req_hold;

  assign req_hdr = hdr_of(req_data_i[WnHdrBits-1:0]);
  assign req_ctx = '{
          write: (req_hdr.ptype != WnPktReadReq),
          src_x: req_hdr.src_x,
          src_y: req_hdr.src_y,
          tag: req_hdr.tag,
          qos_high: req_hdr.qos_high,
          last: req_hdr.last,
          addr: req_hdr.addr,
          beats: req_hdr.beats,
          size: req_hdr.size,
          burst: req_hdr.burst,
          bytes: req_hdr.bytes
      };

  // A tile that is back up waits for the error responses of its reset
  assign req_hold = tile_up_i && (any_pending || err_valid_q);
  assign req_forward = tile_up_i && (req_head_i || req_pass_q);

  always_comb begin
    req_valid_o = req_valid_i && req_forward;
    req_ready_o = req_forward ? req_ready_i : 1'b1;
    if (req_head_i) begin
      req_valid_o = req_valid_o && any_free && !req_hold;
      req_ready_o = req_ready_o && any_free && !req_hold;
    end
  end

  assign req_head_o = req_head_i;
  assign req_last_o = req_last_i;
  assign req_be_o   = req_be_i;
  assign req_data_o = req_data_i;
  assign req_fire   = req_valid_i && req_ready_o;
  assign req_alloc  = req_fire && req_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pass_q <= 1'b0;
    end else if (req_alloc) begin
      req_pass_q <= tile_up_i;
    end else if (!tile_up_i) begin
      req_pass_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_alloc) ctx_q[free_slot] <= req_ctx;
  end

  // --------------------------------------------------------------------------
  // Responses from the tile
  // --------------------------------------------------------------------------

  // A response retires its slot when its last entry is in the injection
  // queue. One cut off by a tile reset is flushed from the queue, and its
  // slot, still kept, becomes an error response.
  // A response is matched by its destination and tag alone
  /* verilator lint_off UNUSEDSIGNAL */
  wn_hdr_t                rsp_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [NumSlots-1:0] match;
  logic    [SlotBits-1:0] match_slot;
  logic    [SlotBits-1:0] open_slot_q;
  logic                   tile_pkt_q;
  logic                   tile_fire;
  logic                   tile_turn;
  logic                   retire;
  logic    [SlotBits-1:0] retire_slot;

  assign rsp_hdr = hdr_of(rsp_data_i[WnHdrBits-1:0]);

  always_comb begin
    match_slot = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      match[slot] = kept_q[slot] && ctx_q[slot].src_x == rsp_hdr.dst_x &&
          ctx_q[slot].src_y == rsp_hdr.dst_y && ctx_q[slot].tag == rsp_hdr.tag;
      if (match[slot]) match_slot = SlotBits'(slot);
    end
  end

  assign rsp_flush_o = tile_pkt_q && !tile_up_i;

  // --------------------------------------------------------------------------
  // Error responses
  // --------------------------------------------------------------------------

  context_t                 err_ctx;
  wn_route_t                err_route;
  wn_hdr_t                  err_hdr;
  wn_hdr_t                  err_hdr_q;
  logic      [SlotBits-1:0] err_slot_q;
  logic                     err_fire;
  logic                     err_load;

  assign err_ctx = ctx_q[err_slot];

  wn_route #(
      .Cfg(Cfg)
  ) u_route (
      .cur_x_i  (tile_x_i),
      .cur_y_i  (tile_y_i),
      .dst_x_i  (err_ctx.src_x),
      .dst_y_i  (err_ctx.src_y),
      .harvest_i(harvest_i),
      .route_o  (err_route)
  );

  always_comb begin
    err_hdr          = '0;
    err_hdr.ptype    = err_ctx.write ? WnPktWriteAck : WnPktReadResp;
    err_hdr.dst_x    = err_ctx.src_x;
    err_hdr.dst_y    = err_ctx.src_y;
    err_hdr.src_x    = tile_x_i;
    err_hdr.src_y    = tile_y_i;
    err_hdr.tag      = err_ctx.tag;
    err_hdr.qos_high = err_ctx.qos_high;
    err_hdr.len      = WnLenBits'(1);
    err_hdr.last     = err_ctx.last;
    err_hdr.addr     = err_ctx.addr;
    err_hdr.beats    = err_ctx.beats;
    err_hdr.size     = err_ctx.size;
    err_hdr.burst    = err_ctx.burst;
    err_hdr.bytes    = err_ctx.bytes;
    err_hdr.resp     = WnRespSlverr;
    err_hdr.route    = err_route;
  end

  // The guard takes the stream between the tile's packets, ahead of them
  assign tile_turn = !err_valid_q || tile_pkt_q;
  assign err_load  = any_pending && (!err_valid_q || err_fire);
  assign err_fire  = err_valid_q && !tile_pkt_q && rsp_ready_i;

  always_comb begin
    if (tile_turn) begin
      rsp_valid_o = rsp_valid_i && !rsp_flush_o;
      rsp_head_o  = rsp_head_i;
      rsp_last_o  = rsp_last_i;
      rsp_be_o    = rsp_be_i;
      rsp_data_o  = rsp_data_i;
    end else begin
      rsp_valid_o = 1'b1;
      rsp_head_o  = 1'b1;
      rsp_last_o  = 1'b1;
      rsp_be_o    = '0;
      rsp_data_o  = (EntryBytes * 8)'(err_hdr_q);
    end
  end

  // The ready is kept out of the block above, because the injection queue
  // takes its own ready from the head that block drives
  assign rsp_ready_o = tile_turn && rsp_ready_i && !rsp_flush_o;

  assign tile_fire   = tile_turn && rsp_valid_o && rsp_ready_i;
  assign retire      = tile_fire && rsp_last_i;
  assign retire_slot = rsp_head_i ? match_slot : open_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_pkt_q  <= 1'b0;
      open_slot_q <= '0;
    end else if (rsp_flush_o) begin
      tile_pkt_q <= 1'b0;
    end else if (tile_fire) begin
      tile_pkt_q <= !rsp_last_i;
      if (rsp_head_i) open_slot_q <= match_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_slot_q  <= '0;
    end else if (err_load) begin
      err_valid_q <= 1'b1;
      err_slot_q  <= err_slot;
    end else if (err_fire) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_load) err_hdr_q <= err_hdr;
  end

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      kept_q    <= '0;
      pending_q <= '0;
      tile_up_q <= 1'b0;
    end else begin
      tile_up_q <= tile_up_i;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (req_alloc && free_slot == SlotBits'(slot)) begin
          busy_q[slot]    <= 1'b1;
          kept_q[slot]    <= tile_up_i;
          pending_q[slot] <= !tile_up_i;
        end else if (retire && retire_slot == SlotBits'(slot)) begin
          busy_q[slot] <= 1'b0;
          kept_q[slot] <= 1'b0;
        end else if (advance && kept_q[slot]) begin
          kept_q[slot]    <= 1'b0;
          pending_q[slot] <= 1'b1;
        end else if (err_load && err_slot == SlotBits'(slot)) begin
          pending_q[slot] <= 1'b0;
        end
        if (err_fire && err_slot_q == SlotBits'(slot)) busy_q[slot] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (NumSlots >= 2)
    else $fatal(1, "wn_cdc_targ_guard: at least two slots");
  end

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(tile_fire && rsp_head_i) || $onehot(
      match
  )) && (!retire || kept_q[retire_slot]) && (kept_q | pending_q) == (kept_q ^ pending_q) &&
      ((kept_q | pending_q) & ~busy_q) == '0);

  a_err_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   err_valid_q && !err_fire |=> err_valid_q && $stable(
      err_hdr_q
  ));
`endif

endmodule
