// ============================================================================
// wn_ni_init_rd.sv : AR decode and read packet issue
// ============================================================================

module wn_ni_init_rd
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned IdBits    = Cfg.axi_id_width,
    localparam int unsigned AddrBits  = Cfg.axi_addr_width,
    localparam int unsigned LocalBits = Cfg.local_addr_width
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  wn_harvest_t                     harvest_i,
    input  logic                            net_ready_i,
    input  logic                            net_up_i,
    input  logic                            ar_valid_i,
    output logic                            ar_ready_o,
    input  logic          [     IdBits-1:0] ar_id_i,
    input  logic          [   AddrBits-1:0] ar_addr_i,
    input  logic          [            7:0] ar_len_i,
    input  logic          [            2:0] ar_size_i,
    input  logic          [            1:0] ar_burst_i,
    input  logic          [            2:0] ar_prot_i,
    input  logic          [            3:0] ar_qos_i,
    input  wn_mc_entry_t  [WnMcEntries-1:0] mc_table_i,
    input  wn_red_window_t [WnRedGroups-1:0] red_window_i,
    input  logic          [            3:0] qos_thresh_i,
    output logic                            pkt_valid_o,
    input  logic                            pkt_ready_i,
    output wn_hdr_t                         hdr_o,
    output logic                            alloc_valid_o,
    input  logic                            alloc_ready_i,
    output logic          [     IdBits-1:0] alloc_id_o,
    output rob_alloc_t                      alloc_o,
    input  logic                            hazard_i,
    output wn_err_event_t                   event_o,
    output logic                            cut_o
);

  // --------------------------------------------------------------------------
  // AR queue
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [IdBits-1:0]   id;
    logic [AddrBits-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } ar_t;

  ar_t  ar_in;
  ar_t  ar_head;
  logic ar_fifo_ready;
  logic ar_head_valid;
  logic ar_pop;
  logic ar_bypass;
  logic ar_load;
  ar_t  ar_next;

  assign ar_in = '{
          id: ar_id_i,
          addr: ar_addr_i,
          len: ar_len_i,
          size: ar_size_i,
          burst: ar_burst_i,
          prot: ar_prot_i,
          qos: ar_qos_i
      };
  logic       open;
  logic [1:0] ar_count;

  assign open       = net_ready_i && net_up_i;
  assign ar_ready_o = open && ar_fifo_ready;

  // The queue input closes with the port, which can drop a waiting AR
  // from it, so the hold rule is checked on the port instead
  wn_fifo #(
      .Depth    (2),
      .data_t   (ar_t),
      .HoldCheck(1'b0)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_valid_i && open && !ar_bypass),
      .in_ready_o (ar_fifo_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_head_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_head),
      .count_o    (ar_count)
  );

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic                   decode_mcast;
  logic                   decode_red;
  logic                   decode_window;
  logic                   decode_error;
  logic [WnCoordBits-1:0] decode_x;
  logic [WnCoordBits-1:0] decode_y;
  logic [  LocalBits-1:0] decode_local;

  wn_ni_init_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .addr_i    (ar_next.addr),
      .harvest_i (harvest_i),
      .mc_table_i(mc_table_i),
      .red_window_i(red_window_i),
      .red_o     (decode_red),
      .mcast_o   (decode_mcast),
      // Reads of a window send nothing, so they need no set or group
      /* verilator lint_off PINCONNECTEMPTY */
      .red_first_o(),
      .set_o     (),
      .empty_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .error_o   (decode_error),
      .x_o       (decode_x),
      .y_o       (decode_y),
      .local_o   (decode_local)
  );

  // A read of a reduction window is answered as a read of a multicast window
  assign decode_window = decode_mcast || decode_red;

  // --------------------------------------------------------------------------
  // Burst in progress
  // --------------------------------------------------------------------------

  logic                         active_q;
  logic                         local_q;
  wn_resp_e                     status_q;
  logic       [     IdBits-1:0] id_q;
  logic       [WnCoordBits-1:0] x_q;
  logic       [WnCoordBits-1:0] y_q;
  logic       [  LocalBits-1:0] addr_q;
  logic       [            2:0] size_q;
  wn_burst_e                    burst_q;
  logic       [            7:0] len_q;
  logic       [            8:0] left_q;
  logic                         qos_high_q;
  logic       [            2:0] prot_q;

  logic       [            8:0] pkt_beats;
  wn_burst_e                    pkt_burst;
  logic       [            8:0] pkt_bytes;
  logic       [           11:0] next_addr;
  logic                         pkt_last;
  logic                         advance;
  logic                         fire_local;
  rob_place_t                   place;

  wn_ni_init_geom #(
      .Cfg(Cfg)
  ) u_geom (
      .addr_i     (addr_q[11:0]),
      .size_i     (size_q),
      .burst_i    (burst_q),
      .len_i      (len_q),
      .left_i     (left_q),
      .local_i    (local_q),
      .beats_o    (pkt_beats),
      .burst_o    (pkt_burst),
      .bytes_o    (pkt_bytes),
      // Payload layout matters for write packets only
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     (),
      .flits_o    (),
      .words_o    (),
      .window_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .next_addr_o(next_addr)
  );

  assign pkt_last = (pkt_beats == left_q);
  assign place = '{all_tiles: 1'b0, x: x_q, y: y_q, block: RobBlockBits'(addr_q >> 8)};

  // A local answer needs only its slot; a packet also waits for the hazard
  // check and the header channel.
  assign fire_local = active_q && local_q && alloc_ready_i;
  assign pkt_valid_o = active_q && !local_q && !hazard_i && alloc_ready_i && net_up_i;
  assign advance = fire_local || (pkt_valid_o && pkt_ready_i);
  // An AR that finds the queue empty goes straight to the burst register
  assign ar_next = ar_head_valid ? ar_head : ar_in;
  assign ar_load = ((ar_head_valid && net_up_i) || (ar_valid_i && open)) && (!active_q || (advance && pkt_last));
  assign ar_pop = ar_load && ar_head_valid;
  assign ar_bypass = ar_load && !ar_head_valid;

  // --------------------------------------------------------------------------
  // Network reset
  // --------------------------------------------------------------------------

  // Every burst accepted before a network reset is answered locally with
  // SLVERR from the packet it had reached, and sends nothing into the new
  // network. Queue entries are counted, because the queue cannot mark them,
  // and wait in the queue until the network is back.
  logic [1:0] stale_q;
  logic       kill;
  logic       cut_burst;

  assign kill      = ar_head_valid && stale_q != '0;
  assign cut_burst = !net_up_i && active_q && !local_q;
  assign cut_o     = cut_burst || (!net_up_i && ar_count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (!net_up_i) begin
      stale_q <= ar_count;
    end else if (ar_pop && stale_q != '0) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      local_q  <= 1'b0;
      left_q   <= '0;
    end else if (ar_load) begin
      active_q <= 1'b1;
      local_q  <= decode_window || decode_error || kill;
      left_q   <= {1'b0, ar_next.len} + 9'd1;
    end else begin
      if (advance) begin
        if (pkt_last) active_q <= 1'b0;
        left_q <= left_q - pkt_beats;
      end
      if (cut_burst) local_q <= 1'b1;
    end
  end

  // A burst cut short keeps its decode status, which is SLVERR for a burst
  // that had packets to send
  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      status_q   <= decode_error ? WnRespDecerr : WnRespSlverr;
      id_q       <= ar_next.id;
      x_q        <= decode_x;
      y_q        <= decode_y;
      addr_q     <= decode_local;
      size_q     <= ar_next.size;
      burst_q    <= wn_burst_e'(ar_next.burst);
      len_q      <= ar_next.len;
      qos_high_q <= (ar_next.qos >= qos_thresh_i);
      prot_q     <= ar_next.prot;
    end else if (advance) begin
      addr_q[11:0] <= next_addr;
    end
  end

  // --------------------------------------------------------------------------
  // Header and slot
  // --------------------------------------------------------------------------

  always_comb begin
    hdr_o            = '0;
    hdr_o.ptype      = WnPktReadReq;
    hdr_o.dst_x      = x_q;
    hdr_o.dst_y      = y_q;
    hdr_o.qos_high   = qos_high_q;
    hdr_o.len        = WnLenBits'(1);
    hdr_o.resp_count = WnRespCntBits'(1);
    hdr_o.last       = pkt_last;
    hdr_o.addr       = WnLocalAddrMax'(addr_q);
    hdr_o.beats      = 8'(pkt_beats - 9'd1);
    hdr_o.size       = size_q;
    hdr_o.burst      = pkt_burst;
    hdr_o.bytes      = pkt_bytes;
    hdr_o.prot       = prot_q;
    hdr_o.resp       = WnRespOkay;
  end

  assign alloc_valid_o = advance;
  assign alloc_id_o = id_q;
  assign alloc_o = '{
          place: place,
          local_resp: local_q,
          status: status_q,
          last: pkt_last,
          offset: addr_q[7:0],
          size: size_q,
          beats: 8'(pkt_beats - 9'd1),
          burst: pkt_burst,
          expected: WnRespCntBits'(1)
      };

  // --------------------------------------------------------------------------
  // Decode errors
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o.valid <= ar_load && (decode_window || decode_error);
      event_o.kind  <= decode_error ? (WnErrBits'(1) << WnErrDecode) : (WnErrBits'(1) << WnErrMcastRead);
      event_o.addr <= 64'(ar_next.addr);
      event_o.id <= 16'(ar_next.id);
      event_o.write <= 1'b0;
      event_o.resp <= decode_error ? WnRespDecerr : WnRespSlverr;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Legal AXI bursts only: INCR within 4 KB, WRAP of 2 to 16 aligned beats
  logic [12:0] ar_incr_end;
  logic        ar_hold_q;

  assign ar_incr_end = {1'b0, ar_next.addr[11:0] & ~12'((13'd1 << ar_next.size) - 13'd1)} +
      13'((14'(ar_next.len) + 14'd1) << ar_next.size);

  // Stalled read address of the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_hold_q <= 1'b0;
    else ar_hold_q <= ar_valid_i && !ar_ready_o && net_ready_i;
  end

  a_ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!ar_hold_q || ar_valid_i) &&
                   (!ar_load || ((32'd1 << ar_next.size) <= Cfg.axi_data_width / 8 &&
                                 ar_next.burst != 2'b11 &&
                                 (ar_next.burst != WnBurstIncr || ar_incr_end <= 13'd4096) &&
                                 (ar_next.burst != WnBurstWrap ||
                                  (ar_next.len inside {8'd1, 8'd3, 8'd7, 8'd15} &&
                                   (ar_next.addr[6:0] & 7'((8'd1 << ar_next.size) - 8'd1)) == '0)))));

  a_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !active_q || (pkt_beats != '0 && pkt_beats <= left_q &&
                                 (local_q || (pkt_bytes != '0 && pkt_bytes <= 9'd256))));

  a_pkt_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !net_up_i)
                   pkt_valid_o && !pkt_ready_i |=> pkt_valid_o && $stable(
      hdr_o
  ));

  // No packet leaves on an invalid map, and none for a disabled tile
  a_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!ar_load || harvest_i.valid || decode_error) &&
                   (!pkt_valid_o || (harvest_i.valid && harvest_i.x.enabled[hdr_o.dst_x] &&
                                     harvest_i.y.enabled[hdr_o.dst_y])));
`endif

endmodule
