// ============================================================================
// wn_reduce_fwd.sv : forwarder and header builder of the engine
// ============================================================================

// On an abort of its group the packet being sent finishes and no further copy
// starts. The slot is not freed here, because the abort has cleared it.

module wn_reduce_fwd
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned Slots     = Cfg.red_slots,
    localparam int unsigned TblBits   = WnRedGroupBits + clog2_min1(Slots),
    localparam int unsigned Depth     = WnRedGroups * Slots * data_flits_max(Cfg),
    localparam int unsigned AddrBits  = (Depth <= 2) ? 1 : $clog2(Depth),
    localparam int unsigned ImageBits = Cfg.flit_width + Cfg.flit_width / 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic          [   WnCoordBits-1:0] tile_x_i,
    input  logic          [   WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                        harvest_i,
    // Only the parent, root, priority and set of a group are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_red_group_t [   WnRedGroups-1:0] group_i,
    input  wn_red_hdr_t                        ct_job_i,
    input  wn_red_hdr_t                        pick_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   WnRedGroups-1:0] abort_i,
    input  logic          [   WnRedGroups-1:0] set_any_i,
    // Cut-through taken by the check stage, and its last flit out of the adder
    input  logic                               ct_i,
    input  logic          [       TblBits-1:0] ct_idx_i,
    input  logic                               ct_end_i,
    // Next done slot of a group
    input  logic                               pick_valid_i,
    input  logic          [       TblBits-1:0] pick_idx_i,
    // Array ports shared with the inputs
    input  logic                               in_read_i,
    input  logic                               ram_we_i,
    input  logic          [      AddrBits-1:0] ram_waddr_i,
    output logic                               re_o,
    output logic          [      AddrBits-1:0] raddr_o,
    // A data flit read in the cycle before enters the output buffer
    output logic                               rdv_o,
    input  logic                               room_i,
    output logic                               hdr_push_o,
    output logic          [     ImageBits-1:0] hdr_o,
    output logic                               idle_o,
    output logic                               start_o,
    output logic                               free_o,
    output logic          [WnRedGroupBits-1:0] free_g_o,
    output logic          [       TblBits-1:0] free_idx_o
);

  localparam int unsigned DataFlits = data_flits_max(Cfg);
  localparam int unsigned LineBits = clog2_min1(DataFlits);
  localparam int unsigned SpanBits = WnCoordBits + 1;

  function automatic logic [AddrBits-1:0] line_addr(input logic [TblBits-1:0] idx,
                                                    input logic [LineBits-1:0] line);
    return AddrBits'(int'(idx) * int'(DataFlits) + int'(line));
  endfunction

  typedef enum logic [2:0] {
    FwdIdle = 3'd0,
    FwdCt   = 3'd1,  // cut-through packet coming out of the adder
    FwdCopy = 3'd2,  // waiting for the next copy of the split
    FwdRead = 3'd3,  // reading the slot out
    FwdFree = 3'd4
  } fwd_state_e;

  fwd_state_e                       state_q;
  // A job keeps the reduction fields of the packets it sends
  /* verilator lint_off UNUSEDSIGNAL */
  wn_red_hdr_t                      job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [WnRedGroupBits-1:0] g_q;
  logic        [       TblBits-1:0] idx_q;
  logic                             root_q;
  logic                             abort_q;
  logic        [        LineBits:0] issued_q;
  logic        [        LineBits:0] got_q;
  logic        [        LineBits:0] lines;
  logic                             rdv_q;
  logic                             split_go_q;
  logic                             packet_end;

  // Split of the root's set, one copy per band
  logic                             copy_valid;
  logic                             copy_ready;
  wn_mc_t                           copy_mc;
  logic        [   WnMcMapBits-1:0] copy_map;
  logic        [   WnCoordBits-1:0] copy_dst_x;
  logic        [   WnCoordBits-1:0] copy_dst_y;
  wn_route_t                        copy_route;
  logic                             copy_last;
  logic                             split_busy;
  // The result view has no resp_count: group and generation take its place
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ WnRespCntBits-1:0] copy_count;
  logic        [ WnRespCntBits-1:0] copy_total;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle_o = (state_q == FwdIdle);
  // A cut-through takes the forwarder in the cycle of its check
  assign start_o = idle_o && pick_valid_i && room_i && !ct_i;
  assign lines = (LineBits + 1)'(job_q.len - 1'b1);

  // Reads of the slot in cycles without an input read, never onto a write
  assign raddr_o = line_addr(idx_q, issued_q[LineBits-1:0]);
  assign re_o    = (state_q == FwdRead) && issued_q < lines && !in_read_i &&
      !(ram_we_i && ram_waddr_i == raddr_o);
  assign rdv_o = rdv_q;

  // End of one packet: the header follows its last data flit
  always_comb begin
    packet_end = 1'b0;
    if (state_q == FwdCt) packet_end = ct_end_i;
    if (state_q == FwdRead) packet_end = got_q == lines && !rdv_q && (!root_q || copy_valid);
  end

  assign hdr_push_o = packet_end;
  assign copy_ready = (packet_end && root_q) || (state_q == FwdCopy && abort_q);
  assign free_o     = (state_q == FwdFree) && !abort_q;
  assign free_g_o   = g_q;
  assign free_idx_o = idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= FwdIdle;
      job_q      <= '0;
      g_q        <= '0;
      idx_q      <= '0;
      root_q     <= 1'b0;
      abort_q    <= 1'b0;
      issued_q   <= '0;
      got_q      <= '0;
      rdv_q      <= 1'b0;
      split_go_q <= 1'b0;
    end else begin
      split_go_q <= 1'b0;
      rdv_q      <= re_o;
      if (re_o) issued_q <= issued_q + 1'b1;
      if (rdv_q) got_q <= got_q + 1'b1;
      if (!idle_o && abort_i[g_q]) abort_q <= 1'b1;

      unique case (state_q)
        FwdIdle: begin
          issued_q <= '0;
          got_q    <= '0;
          abort_q  <= 1'b0;
          if (ct_i) begin
            state_q    <= FwdCt;
            job_q      <= ct_job_i;
            g_q        <= ct_job_i.group;
            idx_q      <= ct_idx_i;
            root_q     <= group_i[ct_job_i.group].is_root;
            split_go_q <= group_i[ct_job_i.group].is_root;
          end else if (start_o) begin
            job_q  <= pick_job_i;
            g_q    <= pick_job_i.group;
            idx_q  <= pick_idx_i;
            root_q <= group_i[pick_job_i.group].is_root;
            if (!group_i[pick_job_i.group].is_root) begin
              state_q <= FwdRead;
            end else if (set_any_i[pick_job_i.group]) begin
              state_q    <= FwdCopy;
              split_go_q <= 1'b1;
            end else begin
              state_q <= FwdFree;
            end
          end
        end
        FwdCt, FwdRead: begin
          if (packet_end) begin
            issued_q <= '0;
            got_q    <= '0;
            if (root_q && !copy_last) state_q <= FwdCopy;
            else state_q <= FwdFree;
          end
        end
        FwdCopy: begin
          // An aborted group starts no further copy, its split is drained
          if (abort_q || abort_i[g_q]) begin
            if (copy_valid && copy_last && abort_q) state_q <= FwdFree;
          end else if (copy_valid && room_i) begin
            state_q <= FwdRead;
          end
        end
        FwdFree: state_q <= FwdIdle;
        default: state_q <= FwdIdle;
      endcase
    end
  end

  wn_mc_split #(
      .Cfg(Cfg)
  ) u_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (split_go_q),
      .set_i       (group_i[g_q].set),
      .src_x_i     (tile_x_i),
      .src_y_i     (tile_y_i),
      .harvest_i   (harvest_i),
      .busy_o      (split_busy),
      .copy_valid_o(copy_valid),
      .copy_ready_i(copy_ready),
      .copy_mc_o   (copy_mc),
      .copy_map_o  (copy_map),
      .copy_count_o(copy_count),
      .copy_dst_x_o(copy_dst_x),
      .copy_dst_y_o(copy_dst_y),
      .copy_route_o(copy_route),
      .copy_last_o (copy_last),
      .total_o     (copy_total)
  );

  // --------------------------------------------------------------------------
  // Header of the packet sent
  // --------------------------------------------------------------------------

  logic          [WnCoordBits-1:0] parent_x;
  logic          [WnCoordBits-1:0] parent_y;
  wn_route_t                       parent_route;
  /* verilator lint_off UNUSEDSIGNAL */
  wn_red_group_t                   grp;
  /* verilator lint_on UNUSEDSIGNAL */
  wn_red_hdr_t                     hdr;

  assign grp = group_i[g_q];

  // Physical neighbour on the parent port, wrapping at the torus edge
  always_comb begin
    logic [SpanBits-1:0] xp;
    logic [SpanBits-1:0] yp;
    xp       = {1'b0, tile_x_i} + 1'b1;
    yp       = {1'b0, tile_y_i} + 1'b1;
    parent_x = tile_x_i;
    parent_y = tile_y_i;
    unique case (grp.parent)
      WnPortEast: parent_x = (xp >= SpanBits'(Cfg.num_x)) ? '0 : xp[WnCoordBits-1:0];
      WnPortWest: parent_x = (tile_x_i == '0) ? WnCoordBits'(Cfg.num_x - 1) : tile_x_i - 1'b1;
      WnPortNorth: parent_y = (yp >= SpanBits'(Cfg.num_y)) ? '0 : yp[WnCoordBits-1:0];
      WnPortSouth: parent_y = (tile_y_i == '0) ? WnCoordBits'(Cfg.num_y - 1) : tile_y_i - 1'b1;
      default: ;
    endcase
  end

  wn_route #(
      .Cfg(Cfg)
  ) u_route (
      .cur_x_i  (tile_x_i),
      .cur_y_i  (tile_y_i),
      .dst_x_i  (parent_x),
      .dst_y_i  (parent_y),
      .harvest_i(harvest_i),
      .route_o  (parent_route)
  );

  always_comb begin
    hdr          = '0;
    hdr.src_x    = tile_x_i;
    hdr.src_y    = tile_y_i;
    hdr.seq      = job_q.seq;
    hdr.qos_high = grp.qos_high;
    hdr.len      = job_q.len;
    hdr.group    = g_q;
    hdr.gen      = job_q.gen;
    hdr.addr     = job_q.addr;
    hdr.root_x   = grp.root_x;
    hdr.root_y   = grp.root_y;
    hdr.bytes    = job_q.bytes;
    hdr.resp     = job_q.resp;
    if (root_q) begin
      hdr.ptype = WnPktRedResult;
      hdr.dst_x = copy_dst_x;
      hdr.dst_y = copy_dst_y;
      hdr.route = copy_route;
      hdr.mc    = copy_mc;
      hdr_o     = ImageBits'({copy_map, WnHdrBits'(hdr)});
    end else begin
      hdr.ptype = WnPktRedPartial;
      hdr.dst_x = parent_x;
      hdr.dst_y = parent_y;
      hdr.route = parent_route;
      hdr_o     = ImageBits'(WnHdrBits'(hdr));
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A cut-through or a start finds the forwarder idle, a root header finds
  // its copy offered, a split starts only when idle, and the read port is
  // never taken from an input
  a_fwd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!ct_i || idle_o) && (!(hdr_push_o && root_q) || copy_valid) &&
                   (!split_go_q || !split_busy) && (!(re_o && in_read_i)) &&
                   (!(state_q == FwdCt && rdv_q)));
`endif

endmodule
