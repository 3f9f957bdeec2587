// ============================================================================
// wn_ni_targ.sv : AXI4 manager port into the tile SRAM
// ============================================================================

module wn_ni_targ
  import wn_pkg::*;
  import wn_ni_targ_pkg::*;
#(
    parameter  wn_cfg_t     Cfg         = WnCfgDefault,
    parameter  type         targ_req_t  = logic,
    parameter  type         targ_resp_t = logic,
    localparam int unsigned DataBits    = Cfg.axi_data_width,
    localparam int unsigned StrbBits    = Cfg.axi_data_width / 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [WnCoordBits-1:0] tile_x_i,
    input  logic        [WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                   harvest_i,
    input  logic                          net_up_i,
    output targ_req_t                     axi_req_o,
    input  targ_resp_t                    axi_resp_i,
    input  logic                          req_hdr_valid_i,
    output logic                          req_hdr_ready_o,
    // The multicast map of a request plays no part at its destination
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_pkt_hdr_t                   req_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          req_data_valid_i,
    output logic                          req_data_ready_o,
    input  logic        [   DataBits-1:0] req_data_i,
    input  logic        [   StrbBits-1:0] req_be_i,
    input  logic                          req_last_i,
    output logic                          rsp_hdr_valid_o,
    input  logic                          rsp_hdr_ready_i,
    output wn_pkt_hdr_t                   rsp_hdr_o,
    output logic                          rsp_data_valid_o,
    input  logic                          rsp_data_ready_i,
    output logic        [   DataBits-1:0] rsp_data_o,
    output logic        [   StrbBits-1:0] rsp_be_o,
    output logic                          rsp_last_o
);

  localparam int unsigned NumIds = Cfg.targ_outstanding;
  localparam int unsigned IdBits = (NumIds <= 2) ? 1 : $clog2(NumIds);
  localparam int unsigned FlitShift = $clog2(Cfg.flit_width / 8);

  // Request fields kept until the response has left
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
    wn_resp_e                  resp;
  } context_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    wn_resp_e          resp;
  } done_t;

  // Address and control of one AXI request
  typedef struct packed {
    logic [WnTargIdBits-1:0]         id;
    logic [Cfg.local_addr_width-1:0] addr;
    logic [7:0]                      len;
    logic [2:0]                      size;
    logic [1:0]                      burst;
    logic [2:0]                      prot;
  } ax_t;

  // --------------------------------------------------------------------------
  // Port opening
  // --------------------------------------------------------------------------

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // ID allocation
  // --------------------------------------------------------------------------

  logic [NumIds-1:0] busy_q;
  logic [IdBits-1:0] free_id;
  logic              id_free;
  logic              release_id;
  logic [IdBits-1:0] release_index;

  always_comb begin
    free_id = '0;
    id_free = 1'b0;
    for (int id = NumIds - 1; id >= 0; id--) begin
      if (!busy_q[id]) begin
        free_id = IdBits'(id);
        id_free = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Network reset
  // --------------------------------------------------------------------------

  // Requests held when the network goes down are finished on the port, and
  // their responses are dropped. No new request is taken until they are done.
  logic [NumIds-1:0] lost_q;
  logic              lost_any;

  assign lost_any = (lost_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (release_id && release_index == IdBits'(id)) lost_q[id] <= 1'b0;
        else if (!net_up_i && busy_q[id]) lost_q[id] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request headers
  // --------------------------------------------------------------------------

  wn_hdr_t        req_hdr;
  logic           req_write;
  logic           req_fire;
  logic           aw_valid;
  logic           ar_valid;
  ax_t            aw;
  ax_t            ar;
  logic           aw_fire;
  logic           slot_free;
  logic           aw_room;
  logic           ar_room;
  ax_t            ax_new;
  context_t       ctx_q     [NumIds];
  // Two entries bound each queue and the fill levels go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [1:0] aw_count;
  logic     [1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_hdr = req_hdr_i.hdr;
  assign req_write = (req_hdr.ptype == WnPktWriteReq) || (req_hdr.ptype == WnPktMcastWrite);
  assign aw_fire = aw_valid && axi_resp_i.aw_ready;

  // AW and AR queues load from the header, which arrives ahead of its
  // payload, so a write's AW never waits for W data. Each queue holds two
  // requests so that its room comes from a register and not from AWREADY
  // or ARREADY, which arrive late at the tile port.
  assign req_hdr_ready_o = running_q && id_free && !lost_any &&
      (req_write ? (aw_room && slot_free) : ar_room);
  assign req_fire = req_hdr_valid_i && req_hdr_ready_o;

  assign ax_new.id = WnTargIdBits'(free_id);
  assign ax_new.addr = Cfg.local_addr_width'(req_hdr.addr);
  assign ax_new.len = req_hdr.beats;
  assign ax_new.size = req_hdr.size;
  assign ax_new.burst = req_hdr.burst;
  assign ax_new.prot = req_hdr.prot;

  wn_fifo #(
      .Depth (2),
      .data_t(ax_t)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_fire && req_write),
      .in_ready_o (aw_room),
      .in_data_i  (ax_new),
      .out_valid_o(aw_valid),
      .out_ready_i(axi_resp_i.aw_ready),
      .out_data_o (aw),
      .count_o    (aw_count)
  );

  wn_fifo #(
      .Depth (2),
      .data_t(ax_t)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_fire && !req_write),
      .in_ready_o (ar_room),
      .in_data_i  (ax_new),
      .out_valid_o(ar_valid),
      .out_ready_i(axi_resp_i.ar_ready),
      .out_data_o (ar),
      .count_o    (ar_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (req_fire && free_id == IdBits'(id)) busy_q[id] <= 1'b1;
        else if (release_id && release_index == IdBits'(id)) busy_q[id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      ctx_q[free_id] <= '{
          write: req_write,
          src_x: req_hdr.src_x,
          src_y: req_hdr.src_y,
          tag: req_hdr.tag,
          qos_high: req_hdr.qos_high,
          last: req_hdr.last,
          addr: req_hdr.addr,
          beats: req_hdr.beats,
          size: req_hdr.size,
          burst: req_hdr.burst,
          bytes: req_hdr.bytes,
          resp: req_hdr.resp
      };
    end
  end

  // --------------------------------------------------------------------------
  // Write payload and W beats
  // --------------------------------------------------------------------------

  logic                w_valid;
  logic                req_data_ready_raw;
  logic                fill_open;
  logic                fill_last;
  logic                pad;
  logic [DataBits-1:0] w_data;
  logic [StrbBits-1:0] w_strb;
  logic                w_last;

  wn_ni_targ_wdata #(
      .Cfg(Cfg)
  ) u_wdata (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (req_fire && req_write),
      .alloc_hdr_i (req_hdr),
      .slot_free_o (slot_free),
      .aw_done_i   (aw_fire),
      .data_valid_i(pad || (req_data_valid_i && running_q)),
      .data_ready_o(req_data_ready_raw),
      .data_i      (pad ? '0 : req_data_i),
      .be_i        (pad ? '0 : req_be_i),
      .last_i      (pad ? fill_last : req_last_i),
      .fill_open_o (fill_open),
      .fill_last_o (fill_last),
      .w_valid_o   (w_valid),
      .w_ready_i   (axi_resp_i.w_ready),
      .w_data_o    (w_data),
      .w_strb_o    (w_strb),
      .w_last_o    (w_last)
  );

  // A write whose payload was cut off by a network reset is completed with
  // zero-enable words, so its burst ends with zero strobes
  assign pad              = lost_any && fill_open;
  assign req_data_ready_o = req_data_ready_raw && running_q && !pad;

  // --------------------------------------------------------------------------
  // Read data and response payload
  // --------------------------------------------------------------------------

  logic                        rsp_data_valid;
  logic                        rsp_data_ready;
  logic                        discard_q;
  logic                        rd_done_valid;
  logic                        rd_done_ready;
  logic     [WnTargIdBits-1:0] rd_done_id;
  wn_resp_e                    rd_done_resp;
  logic                        emit;
  logic                        emit_busy;
  logic     [WnTargIdBits-1:0] emit_id;
  logic                        r_ready;

  wn_ni_targ_rdata #(
      .Cfg(Cfg)
  ) u_rdata (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .setup_i     (req_fire && !req_write),
      .setup_id_i  (WnTargIdBits'(free_id)),
      .setup_hdr_i (req_hdr),
      .r_valid_i   (axi_resp_i.r_valid && running_q),
      .r_ready_o   (r_ready),
      .r_id_i      (axi_resp_i.r.id),
      .r_data_i    (axi_resp_i.r.data),
      .r_resp_i    (wn_resp_e'(axi_resp_i.r.resp)),
      .r_last_i    (axi_resp_i.r.last),
      .done_valid_o(rd_done_valid),
      .done_ready_i(rd_done_ready),
      .done_id_o   (rd_done_id),
      .done_resp_o (rd_done_resp),
      .emit_i      (emit),
      .emit_id_i   (emit_id),
      .emit_busy_o (emit_busy),
      .out_valid_o (rsp_data_valid),
      .out_ready_i (rsp_data_ready),
      .out_data_o  (rsp_data_o),
      .out_be_o    (rsp_be_o),
      .out_last_o  (rsp_last_o)
  );

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------

  logic                         wr_done_valid;
  logic                         wr_done_ready;
  done_t                        wr_done;
  done_t                        b_done;
  logic                         b_in_ready;
  // The ID count bounds this queue and its fill level goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [$clog2(NumIds+1)-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_done = '{
          id: IdBits'(axi_resp_i.b.id),
          resp:
          (
          wn_resp_e'(axi_resp_i.b.resp) == WnRespExokay
          ) ?
          WnRespOkay
          :
          wn_resp_e
          '(
          axi_resp_i.b.resp
          )
      };

  wn_fifo #(
      .Depth (NumIds),
      .data_t(done_t)
  ) u_b_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_resp_i.b_valid && running_q),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_done),
      .out_valid_o(wr_done_valid),
      .out_ready_i(wr_done_ready),
      .out_data_o (wr_done),
      .count_o    (b_count)
  );

  // --------------------------------------------------------------------------
  // Response headers
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    EmitIdle = 2'd0,
    EmitHdr  = 2'd1,
    EmitData = 2'd2
  } emit_state_e;

  emit_state_e              state_q;
  logic        [IdBits-1:0] rsp_id_q;
  wn_resp_e                 rsp_resp_q;
  logic                     rsp_data_q;
  logic                     prefer_write_q;
  logic                     pick_write;
  logic                     pick_read;
  // The request status joins a write ack as it is picked
  /* verilator lint_off UNUSEDSIGNAL */
  context_t                 rsp_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wn_route_t                rsp_route;
  wn_hdr_t                  rsp_hdr;
  logic                     hdr_fire;
  logic                     data_end;

  // Between a write ack and a read response a high one goes first, until a
  // waiting low one has been passed WnQosHighRun times
  localparam int unsigned RunBits = $clog2(WnQosHighRun + 1);

  logic               wr_done_high;
  wn_resp_e           wr_done_resp;
  logic               rd_done_high;
  logic               classes_differ;
  logic               low_due;
  logic [RunBits-1:0] high_run_q;

  assign wr_done_high = ctx_q[wr_done.id].qos_high;

  // A write ack carries the worse of its request's status and its B, so a
  // request that arrives with SLVERR completes with SLVERR
  assign wr_done_resp = resp_worse(ctx_q[wr_done.id].resp, wr_done.resp) ?
      ctx_q[wr_done.id].resp : wr_done.resp;
  assign rd_done_high = ctx_q[IdBits'(rd_done_id)].qos_high;
  assign classes_differ = wr_done_valid && rd_done_valid && !emit_busy &&
      (wr_done_high != rd_done_high);
  assign low_due = (high_run_q == RunBits'(WnQosHighRun));

  assign pick_write = (state_q == EmitIdle) && wr_done_valid &&
      (classes_differ ? (wr_done_high ^ low_due) : (prefer_write_q || !rd_done_valid));
  assign pick_read = (state_q == EmitIdle) && rd_done_valid && !pick_write && !emit_busy;
  assign wr_done_ready = pick_write;
  assign rd_done_ready = pick_read;

  // A read that ends in OKAY starts its payload as the header is offered
  assign emit = pick_read && (rd_done_resp == WnRespOkay);
  assign emit_id = rd_done_id;

  // A response is dropped whole when its request was held across a network
  // reset, and the choice is made as it is picked
  assign hdr_fire = (state_q == EmitHdr) && (discard_q || rsp_hdr_ready_i);
  assign data_end = rsp_data_valid && rsp_data_ready && rsp_last_o;
  assign rsp_data_valid_o = rsp_data_valid && !discard_q;
  assign rsp_data_ready = discard_q ? (state_q == EmitData) : rsp_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= EmitIdle;
      rsp_id_q       <= '0;
      rsp_resp_q     <= WnRespOkay;
      rsp_data_q     <= 1'b0;
      prefer_write_q <= 1'b0;
      discard_q      <= 1'b0;
    end else begin
      if (pick_write) discard_q <= lost_q[wr_done.id] || !net_up_i;
      else if (pick_read) discard_q <= lost_q[IdBits'(rd_done_id)] || !net_up_i;
      case (state_q)
        EmitIdle: begin
          if (pick_write) begin
            state_q        <= EmitHdr;
            rsp_id_q       <= wr_done.id;
            rsp_resp_q     <= wr_done_resp;
            rsp_data_q     <= 1'b0;
            prefer_write_q <= 1'b0;
          end else if (pick_read) begin
            state_q        <= EmitHdr;
            rsp_id_q       <= IdBits'(rd_done_id);
            rsp_resp_q     <= rd_done_resp;
            rsp_data_q     <= emit;
            prefer_write_q <= 1'b1;
          end
        end
        EmitHdr: begin
          if (hdr_fire) state_q <= rsp_data_q ? EmitData : EmitIdle;
        end
        default: begin
          if (data_end) state_q <= EmitIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_run_q <= '0;
    end else if (classes_differ && (pick_write || pick_read)) begin
      high_run_q <= (pick_write ? !wr_done_high : !rd_done_high) ? '0 :
          low_due ? high_run_q : high_run_q + 1'b1;
    end else if ((pick_write && !wr_done_high) || (pick_read && !rd_done_high)) begin
      high_run_q <= '0;
    end
  end

  // The ID is free again once the response has been handed over whole
  assign release_id    = (state_q == EmitHdr && hdr_fire && !rsp_data_q) ||
      (state_q == EmitData && data_end);
  assign release_index = rsp_id_q;

  assign rsp_ctx = ctx_q[rsp_id_q];

  wn_route #(
      .Cfg(Cfg)
  ) u_route (
      .cur_x_i  (tile_x_i),
      .cur_y_i  (tile_y_i),
      .harvest_i(harvest_i),
      .dst_x_i  (rsp_ctx.src_x),
      .dst_y_i  (rsp_ctx.src_y),
      .route_o  (rsp_route)
  );

  always_comb begin
    rsp_hdr          = '0;
    rsp_hdr.ptype    = rsp_ctx.write ? WnPktWriteAck : WnPktReadResp;
    rsp_hdr.dst_x    = rsp_ctx.src_x;
    rsp_hdr.dst_y    = rsp_ctx.src_y;
    rsp_hdr.src_x    = tile_x_i;
    rsp_hdr.src_y    = tile_y_i;
    rsp_hdr.tag      = rsp_ctx.tag;
    rsp_hdr.qos_high = rsp_ctx.qos_high;
    rsp_hdr.len      = WnLenBits'(1);
    rsp_hdr.last     = rsp_ctx.last;
    rsp_hdr.addr     = rsp_ctx.addr;
    rsp_hdr.beats    = rsp_ctx.beats;
    rsp_hdr.size     = rsp_ctx.size;
    rsp_hdr.burst    = rsp_ctx.burst;
    rsp_hdr.bytes    = rsp_ctx.bytes;
    rsp_hdr.resp     = rsp_resp_q;
    rsp_hdr.route    = rsp_route;
    if (rsp_data_q) begin
      rsp_hdr.len = WnLenBits'(1) + payload_flits(
        '{
            size: rsp_ctx.size,
            burst: rsp_ctx.burst,
            beats: rsp_ctx.beats,
            start: rsp_ctx.addr[7:0],
            wrap_mask: 8'(((10'(rsp_ctx.beats) + 10'd1) << rsp_ctx.size) - 10'd1)
        },
        FlitShift
      );
    end
  end

  assign rsp_hdr_valid_o = (state_q == EmitHdr) && !discard_q;
  assign rsp_hdr_o       = '{mc_map: '0, hdr: rsp_hdr};

  // --------------------------------------------------------------------------
  // AXI manager port
  // --------------------------------------------------------------------------

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id    = aw.id;
    axi_req_o.aw.addr  = aw.addr;
    axi_req_o.aw.len   = aw.len;
    axi_req_o.aw.size  = aw.size;
    axi_req_o.aw.burst = aw.burst;
    axi_req_o.aw.prot  = aw.prot;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.b_ready  = running_q;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id    = ar.id;
    axi_req_o.ar.addr  = ar.addr;
    axi_req_o.ar.len   = ar.len;
    axi_req_o.ar.size  = ar.size;
    axi_req_o.ar.burst = ar.burst;
    axi_req_o.ar.prot  = ar.prot;
    axi_req_o.r_ready  = r_ready && running_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (NumIds <= 2 ** WnTargIdBits)
    else $fatal(1, "wn_ni_targ: targ_outstanding above the ID space");
  end

  a_axi_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!axi_resp_i.b_valid || (b_in_ready && busy_q[IdBits'(axi_resp_i.b.id)] &&
                                            ctx_q[IdBits'(axi_resp_i.b.id)].write)) &&
                   (!axi_resp_i.r_valid || (busy_q[IdBits'(axi_resp_i.r.id)] &&
                                            !ctx_q[IdBits'(axi_resp_i.r.id)].write)));

  a_flow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!req_hdr_valid_i || req_hdr.ptype inside {WnPktReadReq, WnPktWriteReq,
                                                              WnPktMcastWrite}) &&
                   (!(rsp_hdr_valid_o && rsp_hdr_ready_i && net_up_i) || !lost_q[rsp_id_q]) &&
                   high_run_q <= RunBits'(WnQosHighRun) &&
                   (!(classes_differ && low_due && state_q == EmitIdle) ||
                    (wr_done_high ? pick_read : pick_write)) &&
                   (!release_id || busy_q[release_index]));
  c_low_due :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  classes_differ && low_due && state_q == EmitIdle);

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid && !axi_resp_i.aw_ready |=> aw_valid && $stable(
      aw
  ));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid && !axi_resp_i.ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_rsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_hdr_valid_o && !rsp_hdr_ready_i && net_up_i |=> rsp_hdr_valid_o && $stable(
      rsp_hdr_o
  ));
`endif

endmodule
