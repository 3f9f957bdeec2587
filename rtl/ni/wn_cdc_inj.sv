// ============================================================================
// wn_cdc_inj.sv : injection port into a router's local input
// ============================================================================

module wn_cdc_inj
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    parameter  type         flit_t     = logic,
    parameter  bit          CutThrough = 1'b0,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes,
    localparam int unsigned ImageBits  = Cfg.flit_width + FlitBytes
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  logic                           in_head_i,
    input  logic                           in_last_i,
    input  logic        [  EntryBytes-1:0] in_be_i,
    input  logic        [EntryBytes*8-1:0] in_data_i,
    input  logic                           flush_i,
    output flit_t                          flit_o,
    input  wn_credit_t                     credit_i,
    input  wn_qos_cfg_t                    qos_cfg_i,
    output logic        [   WnCntBits-1:0] credits_o,
    output logic                           mc_enter_o,
    output logic                           mc_leave_o,
    // Engine packets (reduction builds only): header image {be, data} with
    // the multicast row map above the header, then flit-wide data
    input  logic                           red_hdr_valid_i,
    output logic                           red_hdr_ready_o,
    input  logic        [   ImageBits-1:0] red_hdr_i,
    input  logic                           red_data_valid_i,
    output logic                           red_data_ready_o,
    input  logic        [   FlitBytes-1:0] red_data_be_i,
    input  logic        [Cfg.flit_width-1:0] red_data_i
);

  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam bit HasMcast = (Cfg.vc_mcast != 0);
  localparam int unsigned NumQueues = HasMcast ? 2 : 1;
  // The engine's queue is a third one, outside the regulator
  localparam bit HasRed = HasMcast && (Cfg.red_slots != 0);
  localparam int unsigned Pieces = EntryBytes / FlitBytes;
  localparam int unsigned PieceBits = (Pieces <= 2) ? 1 : $clog2(Pieces);
  localparam int unsigned QueueUni = 0;
  localparam int unsigned QueueMc = 1;
  localparam int unsigned EscapeVc = vc_escape_id(Cfg, 0, 0);
  localparam int unsigned McastVc = HasMcast ? vc_mcast_id(Cfg, 0, 0) : 0;
  localparam int unsigned McastVcs = 2 * Cfg.vc_mcast;
  localparam int unsigned VcIndexBits = (NumVcs <= 2) ? 1 : $clog2(NumVcs);

  // --------------------------------------------------------------------------
  // Queue steering
  // --------------------------------------------------------------------------

  // Multicast packets wait in a queue of their own, so one that cannot be
  // admitted never holds up the unicast packets behind it.
  logic [NumQueues-1:0]                   q_in_ready;
  logic [NumQueues-1:0]                   q_hdr_valid;
  logic [NumQueues-1:0]                   q_hdr_ready;
  logic [NumQueues-1:0][   ImageBits-1:0] q_hdr;
  logic [NumQueues-1:0]                   q_data_valid;
  logic [NumQueues-1:0]                   q_data_ready;
  logic [NumQueues-1:0][  EntryBytes-1:0] q_data_be;
  logic [NumQueues-1:0][EntryBytes*8-1:0] q_data;

  logic                                   steer_mc_q;
  logic                                   in_is_mc;
  logic                                   in_to_mc;

  assign in_is_mc = HasMcast && in_head_i && (hdr_of(
      in_data_i[WnHdrBits-1:0]
  ).ptype == WnPktMcastWrite);
  assign in_to_mc = in_head_i ? in_is_mc : steer_mc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steer_mc_q <= 1'b0;
    end else if (in_valid_i && in_ready_o && in_head_i) begin
      steer_mc_q <= in_is_mc;
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic q_select;

    assign q_select = (q == QueueMc) ? in_to_mc : !in_to_mc;

    wn_cdc_inj_queue #(
        .Cfg       (Cfg),
        .CutThrough(CutThrough)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (in_valid_i && q_select),
        .in_ready_o  (q_in_ready[q]),
        .in_head_i   (in_head_i),
        .in_last_i   (in_last_i),
        .in_be_i     (in_be_i),
        .in_data_i   (in_data_i),
        .flush_i     (flush_i),
        .hdr_valid_o (q_hdr_valid[q]),
        .hdr_ready_i (q_hdr_ready[q]),
        .hdr_o       (q_hdr[q]),
        .data_valid_o(q_data_valid[q]),
        .data_ready_i(q_data_ready[q]),
        .data_be_o   (q_data_be[q]),
        .data_o      (q_data[q])
    );
  end

  assign in_ready_o = in_to_mc ? q_in_ready[NumQueues-1] : q_in_ready[QueueUni];

  // --------------------------------------------------------------------------
  // Output port state
  // --------------------------------------------------------------------------

  logic [   NumVcs-1:0]                can_max;
  logic [   NumVcs-1:0]                can_one;
  logic                                admit;
  logic [ WnVcBits-1:0]                admit_vc;
  logic [WnLenBits-1:0]                admit_len;
  logic                                send;
  logic [ WnVcBits-1:0]                send_vc;
  logic                                send_tail;
  logic [WnCntBits-1:0]                port_credits;
  // Injection needs the admit flags but not the free space
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   NumVcs-1:0][WnCntBits-1:0] free_space;
  /* verilator lint_on UNUSEDSIGNAL */

  wn_outport #(
      .NumVcs     (NumVcs),
      .ResFlits   (max_pkt(Cfg)),
      .SharedFlits(shared_flits(Cfg)),
      .McMask     (vc_mcast_mask(Cfg))
  ) u_outport (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .admit_i     (admit),
      .admit_vc_i  (admit_vc),
      .admit_len_i (admit_len),
      .send_i      (send),
      .release_i   (send_tail),
      .release_vc_i(send_vc),
      .credit_i    (credit_i),
      .can_max_o   (can_max),
      .can_one_o   (can_one),
      .free_o      (free_space),
      .credits_o   (port_credits)
  );

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  // An admitted header waits one cycle in the stage register, because the
  // output port charges the VC on the edge before the header is sent.
  logic                               stage_valid_q;
  logic [ImageBits-1:0]               stage_image_q;
  logic [ WnVcBits-1:0]               stage_vc_q;
  logic [WnLenBits-1:0]               stage_len_q;
  logic                               stage_mc_q;
  logic                               stage_send;
  logic                               stage_free;

  logic [NumQueues-1:0]               q_fits;
  logic [NumQueues-1:0][WnVcBits-1:0] q_vc;
  logic [NumQueues-1:0]               q_pick;
  logic                               prefer_mc_q;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      logic [NumVcs-1:0] room;
      room      = (hdr_of(q_hdr[q][WnHdrBits-1:0]).len == WnLenBits'(1)) ? can_one : can_max;
      q_fits[q] = 1'b0;
      q_vc[q]   = '0;
      if (q == QueueMc) begin
        // The local input has no dateline, so every multicast VC of it will do
        for (int v = McastVcs - 1; v >= 0; v--) begin
          if (can_max[VcIndexBits'(McastVc+v)]) begin
            q_fits[q] = 1'b1;
            q_vc[q]   = WnVcBits'(McastVc + v);
          end
        end
      end else begin
        if (room[EscapeVc]) begin
          q_fits[q] = 1'b1;
          q_vc[q]   = WnVcBits'(EscapeVc);
        end
        for (int v = Cfg.vc_adaptive - 1; v >= 0; v--) begin
          if (room[v]) begin
            q_fits[q] = 1'b1;
            q_vc[q]   = WnVcBits'(v);
          end
        end
      end
      q_fits[q] = q_fits[q] && q_hdr_valid[q];
    end
  end

  // Engine queue: a partial takes the unicast VCs, a result the multicast
  // ones, each as the queue of its class would
  logic                red_fits;
  logic [WnVcBits-1:0] red_vc;
  logic                red_pick;
  logic                prefer_red_q;
  logic                stage_red_q;

  always_comb begin
    logic [NumVcs-1:0] room;
    room     = (hdr_of(red_hdr_i[WnHdrBits-1:0]).len == WnLenBits'(1)) ? can_one : can_max;
    red_fits = 1'b0;
    red_vc   = '0;
    if (ptype_mcast(hdr_of(red_hdr_i[WnHdrBits-1:0]).ptype)) begin
      for (int v = McastVcs - 1; v >= 0; v--) begin
        if (can_max[VcIndexBits'(McastVc+v)]) begin
          red_fits = 1'b1;
          red_vc   = WnVcBits'(McastVc + v);
        end
      end
    end else begin
      if (room[EscapeVc]) begin
        red_fits = 1'b1;
        red_vc   = WnVcBits'(EscapeVc);
      end
      for (int v = Cfg.vc_adaptive - 1; v >= 0; v--) begin
        if (room[v]) begin
          red_fits = 1'b1;
          red_vc   = WnVcBits'(v);
        end
      end
    end
    red_fits = HasRed && red_fits && red_hdr_valid_i;
  end

  // The engine alternates with the existing queues, which keep their own
  // alternation between themselves
  assign red_pick = red_fits && (prefer_red_q || !(|q_fits));

  always_comb begin
    q_pick = '0;
    if (NumQueues == 1) q_pick[0] = q_fits[0];
    else if (q_fits[NumQueues-1] && (prefer_mc_q || !q_fits[QueueUni])) q_pick[NumQueues-1] = 1'b1;
    else q_pick[QueueUni] = q_fits[QueueUni];
    if (red_pick) q_pick = '0;
  end

  assign stage_free      = !stage_valid_q || stage_send;
  assign admit           = stage_free && ((|q_pick) || red_pick);
  assign q_hdr_ready     = stage_free ? q_pick : '0;
  assign red_hdr_ready_o = stage_free && red_pick;

  always_comb begin
    admit_vc  = '0;
    admit_len = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (q_pick[q]) begin
        admit_vc  = q_vc[q];
        admit_len = hdr_of(q_hdr[q][WnHdrBits-1:0]).len;
      end
    end
    if (red_pick) begin
      admit_vc  = red_vc;
      admit_len = hdr_of(red_hdr_i[WnHdrBits-1:0]).len;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_vc_q    <= '0;
      stage_len_q   <= '0;
      stage_mc_q    <= 1'b0;
      prefer_mc_q   <= 1'b0;
      stage_red_q   <= 1'b0;
      prefer_red_q  <= 1'b0;
    end else begin
      if (stage_free) stage_valid_q <= admit;
      if (admit) begin
        stage_vc_q   <= admit_vc;
        stage_len_q  <= admit_len;
        stage_mc_q   <= (NumQueues > 1) && q_pick[NumQueues-1];
        stage_red_q  <= red_pick;
        prefer_red_q <= !red_pick;
        if (!red_pick) prefer_mc_q <= !((NumQueues > 1) && q_pick[NumQueues-1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (admit && q_pick[q]) stage_image_q <= q_hdr[q];
    end
    if (admit && red_pick) stage_image_q <= red_hdr_i;
  end

  // --------------------------------------------------------------------------
  // Header and body flits
  // --------------------------------------------------------------------------

  logic                     qos_allow;
  logic                     body_q;
  logic  [    WnVcBits-1:0] body_vc_q;
  logic  [   WnLenBits-1:0] body_left_q;
  logic                     body_mc_q;
  logic                     body_red_q;
  logic  [   PieceBits-1:0] piece_q;
  logic                     body_valid;
  logic                     body_send;
  logic                     body_tail;
  logic                     entry_done;
  logic  [  EntryBytes-1:0] body_entry_be;
  logic  [EntryBytes*8-1:0] body_entry;
  flit_t                    flit_d;

  assign body_valid    = body_red_q ? red_data_valid_i :
                         body_mc_q ? q_data_valid[NumQueues-1] : q_data_valid[QueueUni];
  assign body_entry_be = body_mc_q ? q_data_be[NumQueues-1] : q_data_be[QueueUni];
  assign body_entry    = body_mc_q ? q_data[NumQueues-1] : q_data[QueueUni];
  assign body_send     = body_q && body_valid;
  assign body_tail     = (body_left_q == WnLenBits'(1));
  // Engine packets are not held by the regulator
  assign stage_send    = !body_q && stage_valid_q && (qos_allow || stage_red_q);

  // A wide entry carries several flits. Pieces after a packet's tail are
  // dropped with their entry. An engine flit is one entry of its own.
  assign entry_done    = body_send && (body_red_q || body_tail ||
                                       (piece_q == PieceBits'(Pieces - 1)));
  assign red_data_ready_o = body_send && body_red_q;

  // Piece of the entry for the next body flit
  logic [     FlitBytes-1:0] piece_be;
  logic [Cfg.flit_width-1:0] piece_data;

  if (Pieces == 1) begin : g_one_piece
    assign piece_be   = body_entry_be;
    assign piece_data = body_entry;
  end else begin : g_pieces
    assign piece_be   = body_entry_be[FlitBytes*piece_q+:FlitBytes];
    assign piece_data = body_entry[Cfg.flit_width*piece_q+:Cfg.flit_width];
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      q_data_ready[q] = entry_done && !body_red_q && ((q == QueueMc) == body_mc_q);
    end
  end

  always_comb begin
    flit_d = '0;
    if (stage_send) begin
      flit_d.valid = 1'b1;
      flit_d.head  = 1'b1;
      flit_d.tail  = (stage_len_q == WnLenBits'(1));
      flit_d.vc    = stage_vc_q;
      flit_d.be    = stage_image_q[ImageBits-1:Cfg.flit_width];
      flit_d.data  = stage_image_q[Cfg.flit_width-1:0];
    end else if (body_send) begin
      flit_d.valid = 1'b1;
      flit_d.tail  = body_tail;
      flit_d.vc    = body_vc_q;
      flit_d.be    = body_red_q ? red_data_be_i : piece_be;
      flit_d.data  = body_red_q ? red_data_i : piece_data;
    end
  end

  // A multicast packet enters with its header and leaves with its tail
  assign mc_enter_o = in_valid_i && in_ready_o && in_is_mc;
  assign mc_leave_o = (stage_send && stage_mc_q && stage_len_q == WnLenBits'(1)) ||
      (body_send && body_tail && body_mc_q);

  assign send = stage_send || body_send;
  assign send_vc = stage_send ? stage_vc_q : body_vc_q;
  assign send_tail = flit_d.tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_q      <= 1'b0;
      body_vc_q   <= '0;
      body_left_q <= '0;
      body_mc_q   <= 1'b0;
      body_red_q  <= 1'b0;
      piece_q     <= '0;
    end else begin
      if (stage_send && stage_len_q != WnLenBits'(1)) begin
        body_q      <= 1'b1;
        body_vc_q   <= stage_vc_q;
        body_left_q <= stage_len_q - 1'b1;
        body_mc_q   <= stage_mc_q;
        body_red_q  <= stage_red_q;
        piece_q     <= '0;
      end else if (body_send) begin
        body_q      <= !body_tail;
        body_left_q <= body_left_q - 1'b1;
        piece_q     <= entry_done ? '0 : piece_q + 1'b1;
      end
    end
  end

  // The router's local input register is the output register of this port,
  // which keeps injection within the latency budget
  assign flit_o    = flit_d;

  assign credits_o = port_credits;

  // --------------------------------------------------------------------------
  // Rate regulator
  // --------------------------------------------------------------------------

  // Only the existing queues are charged
  logic qos_flit;
  logic qos_head;

  assign qos_flit = (stage_send && !stage_red_q) || (body_send && !body_red_q);
  assign qos_head = stage_send && !stage_red_q;

  wn_qos #(
      .Cfg(Cfg)
  ) u_qos (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (qos_cfg_i),
      .flit_i (qos_flit),
      .head_i (qos_head),
      .allow_o(qos_allow)
  );

  // Without the engine its ports are tied off by the parent
  if (!HasRed) begin : g_no_red
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_red;
    assign unused_red = red_hdr_valid_i ^ red_data_valid_i ^ (|red_hdr_i) ^ (|red_data_be_i) ^
        (|red_data_i);
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The engine offers a packet's data once its header is taken, so its body
  // never waits
  a_red :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!red_pick || HasRed) && !(red_pick && (|q_pick)) &&
                   (!(stage_red_q && stage_valid_q) || !stage_mc_q));

  a_red_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   red_hdr_valid_i && !red_hdr_ready_o |=> red_hdr_valid_i || !HasRed);

  a_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(body_q && !CutThrough && !body_red_q) || body_valid) && !(stage_send && body_send) &&
                   credits_o <= WnCntBits'(buf_depth(
      Cfg
  )) && (!admit || (admit_len != '0 && admit_len <= WnLenBits'(max_pkt(
      Cfg
  )))));
`endif

endmodule
