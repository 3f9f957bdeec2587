// ============================================================================
// tb_noc.sv : top-level testbench around wn_noc
// ============================================================================

`include "wn_typedef.svh"

// Configuration, chosen when the testbench is built
`ifndef TB_NUM_X
`define TB_NUM_X 8
`endif
`ifndef TB_NUM_Y
`define TB_NUM_Y 8
`endif
`ifndef TB_FLIT_WIDTH
`define TB_FLIT_WIDTH 256
`endif
`ifndef TB_VC_ADAPTIVE
`define TB_VC_ADAPTIVE 2
`endif
`ifndef TB_VC_ESCAPE
`define TB_VC_ESCAPE 1
`endif
`ifndef TB_VC_MCAST
`define TB_VC_MCAST 1
`endif
`ifndef TB_BUF_PACKETS
`define TB_BUF_PACKETS 4
`endif
`ifndef TB_LINK_STAGES
`define TB_LINK_STAGES 0
`endif
`ifndef TB_AXI_DATA_WIDTH
`define TB_AXI_DATA_WIDTH 512
`endif
`ifndef TB_AXI_ID_WIDTH
`define TB_AXI_ID_WIDTH 6
`endif
`ifndef TB_AXI_ADDR_WIDTH
`define TB_AXI_ADDR_WIDTH 40
`endif
`ifndef TB_LOCAL_ADDR_WIDTH
`define TB_LOCAL_ADDR_WIDTH 24
`endif
`ifndef TB_TARG_OUTSTANDING
`define TB_TARG_OUTSTANDING 16
`endif
`ifndef TB_NET_BASE_BIT
`define TB_NET_BASE_BIT -1
`endif
`ifndef TB_TILE_SYNC
`define TB_TILE_SYNC 0
`endif
`ifndef TB_RED_SLOTS
`define TB_RED_SLOTS ((`TB_VC_MCAST == 0) ? 0 : 8)
`endif

module tb_noc (
    input logic                           clk_noc_i,
    input logic                           clk_tile_i,
    input logic                           rst_noc_ni,
    input logic                           rst_tile_ni,
    input logic [`TB_NUM_X*`TB_NUM_Y-1:0] rst_tiles_ni,
    input logic [          `TB_NUM_X-1:0] disabled_x_i,
    input logic [          `TB_NUM_Y-1:0] disabled_y_i,
    input logic                           strict_reset_i,
    input logic                           stall_window_i
);

  import wn_pkg::*;
  import tb_dpi_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration and types
  // --------------------------------------------------------------------------

  localparam wn_cfg_t Cfg = '{
      num_x: `TB_NUM_X,
      num_y: `TB_NUM_Y,
      flit_width: `TB_FLIT_WIDTH,
      vc_adaptive: `TB_VC_ADAPTIVE,
      vc_escape: `TB_VC_ESCAPE,
      vc_mcast: `TB_VC_MCAST,
      buf_packets: `TB_BUF_PACKETS,
      link_stages: `TB_LINK_STAGES,
      axi_data_width: `TB_AXI_DATA_WIDTH,
      axi_id_width: `TB_AXI_ID_WIDTH,
      axi_addr_width: `TB_AXI_ADDR_WIDTH,
      local_addr_width: `TB_LOCAL_ADDR_WIDTH,
      rob_read_slots: 32,
      rob_write_slots: 32,
      targ_outstanding: `TB_TARG_OUTSTANDING,
      age_threshold: 12,
      net_base: (`TB_NET_BASE_BIT >= 0) ? 64'd1 << `TB_NET_BASE_BIT : 64'd0,
      tile_sync: `TB_TILE_SYNC,
      red_slots: `TB_RED_SLOTS
  };

  localparam int unsigned NumTiles = Cfg.num_x * Cfg.num_y;
  localparam int unsigned DataBits = Cfg.axi_data_width;
  localparam int unsigned StrbBits = Cfg.axi_data_width / 8;
  localparam int unsigned ReqDepth = buf_depth(Cfg);
  localparam int unsigned RspDepth = buf_depth(rsp_cfg(Cfg));
  localparam int unsigned EjDepth = eject_depth(Cfg);

  `WN_TYPEDEF_ALL(Cfg)

  // --------------------------------------------------------------------------
  // Clocks, resets and the design
  // --------------------------------------------------------------------------

  logic       [NumTiles-1:0] clk_tile;
  logic       [NumTiles-1:0] rst_tile_n;
  ini_req_t   [NumTiles-1:0] ini_req;
  ini_resp_t  [NumTiles-1:0] ini_resp;
  targ_req_t  [NumTiles-1:0] targ_req;
  targ_resp_t [NumTiles-1:0] targ_resp;
  apb_req_t   [NumTiles-1:0] apb_req;
  apb_resp_t  [NumTiles-1:0] apb_resp;
  logic       [NumTiles-1:0] irq;

  if (Cfg.tile_sync) begin : g_clk_sync
    assign clk_tile = {NumTiles{clk_noc_i}};
  end else begin : g_clk_async
    assign clk_tile = {NumTiles{clk_tile_i}};
  end
  assign rst_tile_n = {NumTiles{rst_tile_ni}} & rst_tiles_ni;

`ifdef TB_GATE_TILE
  tb_gate_noc #(
      .GateTile   (`TB_GATE_TILE),
`else
  wn_noc #(
`endif
      .Cfg        (Cfg),
      .ini_req_t  (ini_req_t),
      .ini_resp_t (ini_resp_t),
      .targ_req_t (targ_req_t),
      .targ_resp_t(targ_resp_t),
      .apb_req_t  (apb_req_t),
      .apb_resp_t (apb_resp_t)
  ) u_dut (
      .clk_noc_i  (clk_noc_i),
      .rst_noc_ni (rst_noc_ni),
      .clk_tile_i (clk_tile),
      .rst_tile_ni(rst_tile_n),
      .disabled_x_i(disabled_x_i),
      .disabled_y_i(disabled_y_i),
      .ini_req_i  (ini_req),
      .ini_resp_o (ini_resp),
      .targ_req_o (targ_req),
      .targ_resp_i(targ_resp),
      .apb_req_i  (apb_req),
      .apb_resp_o (apb_resp),
      .irq_o      (irq)
  );

  initial begin
    tb_init(Cfg.num_x, Cfg.num_y, Cfg.flit_width, Cfg.vc_adaptive, Cfg.vc_escape, Cfg.vc_mcast,
            Cfg.buf_packets, Cfg.link_stages, Cfg.axi_data_width, Cfg.axi_id_width,
            Cfg.axi_addr_width, Cfg.local_addr_width, Cfg.targ_outstanding, Cfg.net_base,
            32'(Cfg.tile_sync), Cfg.red_slots);
  end

  // A tile is disabled when its column or its row is
  logic [NumTiles-1:0] tile_on;

  for (genvar i = 0; i < NumTiles; i++) begin : g_tile_on
    assign tile_on[i] = !disabled_x_i[i%Cfg.num_x] && !disabled_y_i[i/Cfg.num_x];
  end

  // --------------------------------------------------------------------------
  // Tile models, called once per tile clock edge
  // --------------------------------------------------------------------------

  for (genvar i = 0; i < NumTiles; i++) begin : g_tile
    ini_req_t   ini_q;
    targ_resp_t targ_q;
    apb_req_t   apb_q;

    // Valid and select go low at once when reset is asserted
    always_comb begin
      ini_req[i]   = ini_q;
      targ_resp[i] = targ_q;
      apb_req[i]   = apb_q;
      if (!rst_tile_n[i]) begin
        ini_req[i].aw_valid  = 1'b0;
        ini_req[i].w_valid   = 1'b0;
        ini_req[i].ar_valid  = 1'b0;
        targ_resp[i].b_valid = 1'b0;
        targ_resp[i].r_valid = 1'b0;
        apb_req[i].psel      = 1'b0;
        apb_req[i].penable   = 1'b0;
      end
    end

    // One DPI call per edge serves all three ports, to save the simulator's
    // cost per call. The harness steps the initiator, target and register
    // models in that order, which keeps the random sequence of every test.
    always @(posedge clk_tile[i]) begin : p_step
      bit             aw_valid;
      int             aw_id;
      longint         aw_addr;
      int             aw_ctl;
      bit             w_valid;
      bit     [511:0] w_data;
      bit     [ 63:0] w_strb;
      bit             w_last;
      bit             b_ready;
      bit             ar_valid;
      int             ar_id;
      longint         ar_addr;
      int             ar_ctl;
      bit             r_ready;
      bit             t_aw_ready;
      bit             t_w_ready;
      bit             t_ar_ready;
      bit             t_b_valid;
      int             t_b_id;
      int             t_b_resp;
      bit             t_r_valid;
      int             t_r_id;
      int             t_r_resp;
      bit             t_r_last;
      bit     [511:0] t_r_data;
      bit             psel;
      bit             penable;
      bit             pwrite;
      int             paddr;
      int             pwdata;
      int             pstrb;
      int             pprot;

      tb_tile_step(i, rst_tile_n[i], ini_resp[i].aw_ready, ini_resp[i].w_ready,
                   ini_resp[i].ar_ready, ini_resp[i].b_valid, 32'(ini_resp[i].b.id),
                   32'(ini_resp[i].b.resp), ini_resp[i].r_valid, 32'(ini_resp[i].r.id),
                   32'(ini_resp[i].r.resp), ini_resp[i].r.last, 512'(ini_resp[i].r.data),
                   targ_req[i].aw_valid, 32'(targ_req[i].aw.id), 64'(targ_req[i].aw.addr), ax_ctl(
                   targ_req[i].aw.len,
                   targ_req[i].aw.size,
                   targ_req[i].aw.burst,
                   targ_req[i].aw.lock,
                   targ_req[i].aw.cache,
                   targ_req[i].aw.prot,
                   targ_req[i].aw.qos
                   ), targ_req[i].w_valid, 512'(targ_req[i].w.data), 64'(targ_req[i].w.strb),
                   targ_req[i].w.last, targ_req[i].b_ready, targ_req[i].ar_valid,
                   32'(targ_req[i].ar.id), 64'(targ_req[i].ar.addr), ax_ctl(
                   targ_req[i].ar.len,
                   targ_req[i].ar.size,
                   targ_req[i].ar.burst,
                   targ_req[i].ar.lock,
                   targ_req[i].ar.cache,
                   targ_req[i].ar.prot,
                   targ_req[i].ar.qos
                   ), targ_req[i].r_ready, apb_resp[i].pready, apb_resp[i].prdata,
                   apb_resp[i].pslverr, irq[i], aw_valid, aw_id, aw_addr, aw_ctl, w_valid, w_data,
                   w_strb, w_last, b_ready, ar_valid, ar_id, ar_addr, ar_ctl, r_ready, t_aw_ready,
                   t_w_ready, t_ar_ready, t_b_valid, t_b_id, t_b_resp, t_r_valid, t_r_id, t_r_resp,
                   t_r_last, t_r_data, psel, penable, pwrite, paddr, pwdata, pstrb, pprot);

      // Initiator port
      ini_q.aw_valid  <= aw_valid;
      ini_q.aw.id     <= aw_id[Cfg.axi_id_width-1:0];
      ini_q.aw.addr   <= aw_addr[Cfg.axi_addr_width-1:0];
      ini_q.aw.len    <= aw_ctl[7:0];
      ini_q.aw.size   <= aw_ctl[10:8];
      ini_q.aw.burst  <= aw_ctl[13:12];
      ini_q.aw.lock   <= aw_ctl[14];
      ini_q.aw.cache  <= aw_ctl[19:16];
      ini_q.aw.prot   <= aw_ctl[22:20];
      ini_q.aw.qos    <= aw_ctl[27:24];
      ini_q.w_valid   <= w_valid;
      ini_q.w.data    <= w_data[DataBits-1:0];
      ini_q.w.strb    <= w_strb[StrbBits-1:0];
      ini_q.w.last    <= w_last;
      ini_q.b_ready   <= b_ready;
      ini_q.ar_valid  <= ar_valid;
      ini_q.ar.id     <= ar_id[Cfg.axi_id_width-1:0];
      ini_q.ar.addr   <= ar_addr[Cfg.axi_addr_width-1:0];
      ini_q.ar.len    <= ar_ctl[7:0];
      ini_q.ar.size   <= ar_ctl[10:8];
      ini_q.ar.burst  <= ar_ctl[13:12];
      ini_q.ar.lock   <= ar_ctl[14];
      ini_q.ar.cache  <= ar_ctl[19:16];
      ini_q.ar.prot   <= ar_ctl[22:20];
      ini_q.ar.qos    <= ar_ctl[27:24];
      ini_q.r_ready   <= r_ready;

      // Target port
      targ_q.aw_ready <= t_aw_ready;
      targ_q.w_ready  <= t_w_ready;
      targ_q.ar_ready <= t_ar_ready;
      targ_q.b_valid  <= t_b_valid;
      targ_q.b.id     <= t_b_id[WnTargIdBits-1:0];
      targ_q.b.resp   <= t_b_resp[1:0];
      targ_q.r_valid  <= t_r_valid;
      targ_q.r.id     <= t_r_id[WnTargIdBits-1:0];
      targ_q.r.resp   <= t_r_resp[1:0];
      targ_q.r.last   <= t_r_last;
      targ_q.r.data   <= t_r_data[DataBits-1:0];

      // Register port
      apb_q.psel      <= psel;
      apb_q.penable   <= penable;
      apb_q.pwrite    <= pwrite;
      apb_q.paddr     <= paddr[WnApbAddrBits-1:0];
      apb_q.pwdata    <= pwdata;
      apb_q.pstrb     <= pstrb[3:0];
      apb_q.pprot     <= pprot[2:0];
    end

    // ------------------------------------------------------------------------
    // Handshake checkers on both ports
    // ------------------------------------------------------------------------

    // A port stays closed while its reset is asserted and at the first edge
    // after release, because the design releases its resets synchronously.
    // While the network is in reset the initiator port takes no AR, AW or W,
    // but may still return the responses it holds.
    logic tile_seen_q;
    logic noc_seen_q;
    logic tile_open_n;
    logic req_open_n;

    always_ff @(posedge clk_tile[i] or negedge rst_tile_n[i]) begin
      if (!rst_tile_n[i]) tile_seen_q <= 1'b0;
      else tile_seen_q <= 1'b1;
    end

    always_ff @(posedge clk_tile[i] or negedge rst_noc_ni) begin
      if (!rst_noc_ni) noc_seen_q <= 1'b0;
      else noc_seen_q <= 1'b1;
    end

    assign tile_open_n = rst_tile_n[i] && tile_seen_q;
    assign req_open_n  = tile_open_n && rst_noc_ni && noc_seen_q;

    tb_hs_check #(
        .Width($bits(ini_req[i].aw)),
        .Tile (i),
        .Where("initiator AW")
    ) u_ini_aw (
        .clk_i    (clk_tile[i]),
        .rst_ni   (req_open_n),
        .valid_i  (ini_req[i].aw_valid),
        .ready_i  (ini_resp[i].aw_ready),
        .payload_i(ini_req[i].aw),
        .strict_i (strict_reset_i),
        .closed_i (ini_resp[i].aw_ready)
    );

    tb_hs_check #(
        .Width($bits(ini_req[i].w)),
        .Tile (i),
        .Where("initiator W")
    ) u_ini_w (
        .clk_i    (clk_tile[i]),
        .rst_ni   (req_open_n),
        .valid_i  (ini_req[i].w_valid),
        .ready_i  (ini_resp[i].w_ready),
        .payload_i(ini_req[i].w),
        .strict_i (strict_reset_i),
        .closed_i (ini_resp[i].w_ready)
    );

    tb_hs_check #(
        .Width($bits(ini_req[i].ar)),
        .Tile (i),
        .Where("initiator AR")
    ) u_ini_ar (
        .clk_i    (clk_tile[i]),
        .rst_ni   (req_open_n),
        .valid_i  (ini_req[i].ar_valid),
        .ready_i  (ini_resp[i].ar_ready),
        .payload_i(ini_req[i].ar),
        .strict_i (strict_reset_i),
        .closed_i (ini_resp[i].ar_ready)
    );

    tb_hs_check #(
        .Width($bits(ini_resp[i].b)),
        .Tile (i),
        .Where("initiator B")
    ) u_ini_b (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (ini_resp[i].b_valid),
        .ready_i  (ini_req[i].b_ready),
        .payload_i(ini_resp[i].b),
        .strict_i (strict_reset_i),
        .closed_i (ini_resp[i].b_valid)
    );

    tb_hs_check #(
        .Width($bits(ini_resp[i].r)),
        .Tile (i),
        .Where("initiator R")
    ) u_ini_r (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (ini_resp[i].r_valid),
        .ready_i  (ini_req[i].r_ready),
        .payload_i(ini_resp[i].r),
        .strict_i (strict_reset_i),
        .closed_i (ini_resp[i].r_valid)
    );

    tb_hs_check #(
        .Width($bits(targ_req[i].aw)),
        .Tile (i),
        .Where("target AW")
    ) u_targ_aw (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (targ_req[i].aw_valid),
        .ready_i  (targ_resp[i].aw_ready),
        .payload_i(targ_req[i].aw),
        .strict_i (strict_reset_i),
        .closed_i (targ_req[i].aw_valid)
    );

    tb_hs_check #(
        .Width($bits(targ_req[i].w)),
        .Tile (i),
        .Where("target W")
    ) u_targ_w (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (targ_req[i].w_valid),
        .ready_i  (targ_resp[i].w_ready),
        .payload_i(targ_req[i].w),
        .strict_i (strict_reset_i),
        .closed_i (targ_req[i].w_valid)
    );

    tb_hs_check #(
        .Width($bits(targ_req[i].ar)),
        .Tile (i),
        .Where("target AR")
    ) u_targ_ar (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (targ_req[i].ar_valid),
        .ready_i  (targ_resp[i].ar_ready),
        .payload_i(targ_req[i].ar),
        .strict_i (strict_reset_i),
        .closed_i (targ_req[i].ar_valid)
    );

    tb_hs_check #(
        .Width($bits(targ_resp[i].b)),
        .Tile (i),
        .Where("target B")
    ) u_targ_b (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (targ_resp[i].b_valid),
        .ready_i  (targ_req[i].b_ready),
        .payload_i(targ_resp[i].b),
        .strict_i (strict_reset_i),
        .closed_i (targ_req[i].b_ready)
    );

    tb_hs_check #(
        .Width($bits(targ_resp[i].r)),
        .Tile (i),
        .Where("target R")
    ) u_targ_r (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (targ_resp[i].r_valid),
        .ready_i  (targ_req[i].r_ready),
        .payload_i(targ_resp[i].r),
        .strict_i (strict_reset_i),
        .closed_i (targ_req[i].r_ready)
    );

    tb_hs_check #(
        .Width(1),
        .Tile (i),
        .Where("register port")
    ) u_apb (
        .clk_i    (clk_tile[i]),
        .rst_ni   (tile_open_n),
        .valid_i  (1'b0),
        .ready_i  (1'b0),
        .payload_i(1'b0),
        .strict_i (strict_reset_i),
        .closed_i (apb_resp[i].pready && tile_on[i])
    );
  end

  // --------------------------------------------------------------------------
  // Disabled tiles
  // --------------------------------------------------------------------------

  logic harvest_forced;

  // The straps are set before the first reset is asserted, and the raw
  // outputs of a disabled tile are random from then on
  initial begin
    harvest_forced = 1'b0;
    wait (rst_noc_ni === 1'b0);
    harvest_forced = 1'b1;
  end

`ifndef TB_GATE_TILE
  localparam int unsigned FlitsBits = $bits(flit_t) * (WnNumPorts - 1);
  localparam int unsigned CreditsBits = $bits(wn_credit_t) * (WnNumPorts - 1);
  localparam int unsigned IniBits = $bits(ini_resp_t);
  localparam int unsigned TargBits = $bits(targ_req_t);
  localparam int unsigned ApbBits = $bits(apb_resp_t);
  localparam int unsigned LinkBits = 2 * (FlitsBits + CreditsBits);
  localparam int unsigned NoiseBits = IniBits + TargBits + ApbBits + 1 + LinkBits;
  localparam int unsigned NoiseWords = (NoiseBits + 31) / 32;

  // Slices of the random word of each tile
  localparam int unsigned AtTarg = IniBits;
  localparam int unsigned AtApb = AtTarg + TargBits;
  localparam int unsigned AtIrq = AtApb + ApbBits;
  localparam int unsigned AtReqFlit = AtIrq + 1;
  localparam int unsigned AtReqCredit = AtReqFlit + FlitsBits;
  localparam int unsigned AtRspFlit = AtReqCredit + CreditsBits;
  localparam int unsigned AtRspCredit = AtRspFlit + FlitsBits;

  for (genvar i = 0; i < NumTiles; i++) begin : g_harvest
    logic [NoiseWords*32-1:0] noise_q;

    always @(posedge clk_noc_i) begin
      if (!tile_on[i]) begin
        for (int word = 0; word < NoiseWords; word++) noise_q[word*32+:32] <= $urandom;
      end
    end

    // A test may change the straps while every reset is asserted, so the
    // noise follows the map and is released when the tile is enabled again
    always @(harvest_forced or tile_on[i]) begin
      if (harvest_forced && !tile_on[i]) begin
        force u_dut.g_tile[i].raw_ini_resp = noise_q[0+:IniBits];
        force u_dut.g_tile[i].raw_targ_req = noise_q[AtTarg+:TargBits];
        force u_dut.g_tile[i].raw_apb_resp = noise_q[AtApb+:ApbBits];
        force u_dut.g_tile[i].raw_irq = noise_q[AtIrq];
        force u_dut.req_out_flit[i] = noise_q[AtReqFlit+:FlitsBits];
        force u_dut.req_in_credit[i] = noise_q[AtReqCredit+:CreditsBits];
        force u_dut.rsp_out_flit[i] = noise_q[AtRspFlit+:FlitsBits];
        force u_dut.rsp_in_credit[i] = noise_q[AtRspCredit+:CreditsBits];
      end else begin
        release u_dut.g_tile[i].raw_ini_resp;
        release u_dut.g_tile[i].raw_targ_req;
        release u_dut.g_tile[i].raw_apb_resp;
        release u_dut.g_tile[i].raw_irq;
        release u_dut.req_out_flit[i];
        release u_dut.req_in_credit[i];
        release u_dut.rsp_out_flit[i];
        release u_dut.rsp_in_credit[i];
      end
    end

    // Ports of a disabled tile: AXI idle, irq low, APB answered at once with PSLVERR
    always @(posedge clk_noc_i) begin
      if (harvest_forced && !tile_on[i]) begin
        if (ini_resp[i] != '0 || targ_req[i] != '0 || irq[i])
          tb_check_fail($sformatf("tile %0d is disabled, but its AXI ports or irq_o are active",
                                  i));
        if (!apb_resp[i].pready || !apb_resp[i].pslverr || apb_resp[i].prdata != '0)
          tb_check_fail($sformatf(
                        "tile %0d is disabled, but its APB port gives pready %0d pslverr %0d %s%0h",
                        i, apb_resp[i].pready, apb_resp[i].pslverr, "prdata 0x",
                        apb_resp[i].prdata));
      end
    end
  end
`endif

  // Nothing of a disabled neighbour reaches a router input register or a
  // link's credit input
  for (genvar i = 0; i < NumTiles; i++) begin : g_isolation
    localparam int unsigned X = i % Cfg.num_x;
    localparam int unsigned Y = i / Cfg.num_x;
    localparam int unsigned East = Y * Cfg.num_x + (X + 1) % Cfg.num_x;
    localparam int unsigned West = Y * Cfg.num_x + (X + Cfg.num_x - 1) % Cfg.num_x;
    localparam int unsigned North = ((Y + 1) % Cfg.num_y) * Cfg.num_x + X;
    localparam int unsigned South = ((Y + Cfg.num_y - 1) % Cfg.num_y) * Cfg.num_x + X;

    for (genvar p = 1; p <= 4; p++) begin : g_port
      localparam int unsigned Peer = p == 1 ? East : p == 2 ? West : p == 3 ? North : South;

      if ((p <= 2) ? Cfg.num_x > 1 : Cfg.num_y > 1) begin : g_used
        always @(posedge clk_noc_i) begin
          if (harvest_forced && tile_on[i] && !tile_on[Peer]) begin
            if (u_dut.g_tile[i].u_tile.u_req_router.in_flit_i[p].valid)
              tb_check_fail($sformatf("tile %0d request router: flit on input %0d from tile %0d",
                                      i, p, Peer));
            if (u_dut.g_tile[i].u_tile.u_rsp_router.in_flit_i[p].valid)
              tb_check_fail($sformatf("tile %0d response router: flit on input %0d from tile %0d",
                                      i, p, Peer));
            if (u_dut.g_tile[i].u_tile.g_req_link[p].u_link.credit_i != '0)
              tb_check_fail($sformatf("tile %0d request link %0d: credit from disabled tile %0d",
                                      i, p, Peer));
            if (u_dut.g_tile[i].u_tile.g_rsp_link[p].u_link.credit_i != '0)
              tb_check_fail($sformatf("tile %0d response link %0d: credit from disabled tile %0d",
                                      i, p, Peer));
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit invariant on every link, injection and ejection port
  // --------------------------------------------------------------------------

  // Link d of tile i against input port opposite(d) of its neighbour
  `define TB_LINK_CHECK(NET, DIR, PEER, OPP, DEPTH) \
  tb_credit_check #( \
      .Expected(DEPTH), \
      .Tile    (i), \
      .Where   (`"NET link DIR`") \
  ) u_``NET``_link_``DIR ( \
      .clk_i   (clk_noc_i), \
      .rst_ni  (rst_noc_ni && tile_on[i] && tile_on[PEER]), \
      .term_a_i(u_dut.g_tile[i].u_tile.u_``NET``_router.out_credits_o[DIR]), \
      .term_b_i(u_dut.g_tile[i].u_tile.g_``NET``_link[DIR].u_link.flits_in_flight_o), \
      .term_c_i(u_dut.g_tile[i].u_tile.g_``NET``_link[DIR].u_link.credits_in_flight_o), \
      .term_d_i(u_dut.g_tile[PEER].u_tile.u_``NET``_router.in_occupancy_o[OPP]) \
  );

  `define TB_PORT_CHECK(NET, DEPTH) \
  tb_credit_check #( \
      .Expected(DEPTH), \
      .Tile    (i), \
      .Where   (`"NET injection`") \
  ) u_``NET``_inj ( \
      .clk_i   (clk_noc_i), \
      .rst_ni  (rst_noc_ni && tile_on[i]), \
      .term_a_i(u_dut.g_tile[i].u_tile.u_cdc.NET``_inj_credits_o), \
      .term_b_i(u_dut.g_tile[i].u_tile.u_``NET``_router.in_occupancy_o[0]), \
      .term_c_i(WnCntBits'(u_dut.g_tile[i].u_tile.u_``NET``_router.in_credit_o[0].valid)), \
      .term_d_i('0) \
  ); \
  tb_credit_check #( \
      .Expected(EjDepth), \
      .Tile    (i), \
      .Where   (`"NET ejection`") \
  ) u_``NET``_ej ( \
      .clk_i   (clk_noc_i), \
      .rst_ni  (rst_noc_ni && tile_on[i]), \
      .term_a_i(u_dut.g_tile[i].u_tile.u_``NET``_router.out_credits_o[0]), \
      .term_b_i(WnCntBits'(u_dut.g_tile[i].u_tile.u_``NET``_router.out_flit_o[0].valid && \
                           u_dut.g_tile[i].u_tile.u_``NET``_router.out_flit_o[0].vc == '0)), \
      .term_c_i(u_dut.g_tile[i].u_tile.u_cdc.NET``_ej_occupancy_o), \
      .term_d_i('0) \
  );

  for (genvar i = 0; i < NumTiles; i++) begin : g_credit
    localparam int unsigned X = i % Cfg.num_x;
    localparam int unsigned Y = i / Cfg.num_x;
    localparam int unsigned East = Y * Cfg.num_x + (X + 1) % Cfg.num_x;
    localparam int unsigned West = Y * Cfg.num_x + (X + Cfg.num_x - 1) % Cfg.num_x;
    localparam int unsigned North = ((Y + 1) % Cfg.num_y) * Cfg.num_x + X;
    localparam int unsigned South = ((Y + Cfg.num_y - 1) % Cfg.num_y) * Cfg.num_x + X;

    `TB_PORT_CHECK(req, ReqDepth)
    `TB_PORT_CHECK(rsp, RspDepth)

    // Injected flits, for the QoS checks
    tb_inj_count #(
        .Tile(i),
        .Net (0)
    ) u_req_count (
        .clk_i      (clk_noc_i),
        .rst_ni     (rst_noc_ni && tile_on[i]),
        .occupancy_i(u_dut.g_tile[i].u_tile.u_req_router.in_occupancy_o[0]),
        .credit_i   (u_dut.g_tile[i].u_tile.u_req_router.in_credit_o[0].valid)
    );

    tb_inj_count #(
        .Tile(i),
        .Net (1)
    ) u_rsp_count (
        .clk_i      (clk_noc_i),
        .rst_ni     (rst_noc_ni && tile_on[i]),
        .occupancy_i(u_dut.g_tile[i].u_tile.u_rsp_router.in_occupancy_o[0]),
        .credit_i   (u_dut.g_tile[i].u_tile.u_rsp_router.in_credit_o[0].valid)
    );

    if (Cfg.num_x > 1) begin : g_x
      `TB_LINK_CHECK(req, 1, East, 2, ReqDepth)
      `TB_LINK_CHECK(req, 2, West, 1, ReqDepth)
      `TB_LINK_CHECK(rsp, 1, East, 2, RspDepth)
      `TB_LINK_CHECK(rsp, 2, West, 1, RspDepth)
    end

    if (Cfg.num_y > 1) begin : g_y
      `TB_LINK_CHECK(req, 3, North, 4, ReqDepth)
      `TB_LINK_CHECK(req, 4, South, 3, ReqDepth)
      `TB_LINK_CHECK(rsp, 3, North, 4, RspDepth)
      `TB_LINK_CHECK(rsp, 4, South, 3, RspDepth)
    end
  end

  `undef TB_LINK_CHECK
  `undef TB_PORT_CHECK

  // --------------------------------------------------------------------------
  // Response epochs at every ejection port
  // --------------------------------------------------------------------------

  // A flit stays one cycle in the output register, so each head is seen once
  for (genvar i = 0; i < NumTiles; i++) begin : g_rsp_epoch
    flit_t   flit;
    wn_hdr_t hdr;

    assign flit = u_dut.g_tile[i].u_tile.u_rsp_router.out_flit_o[0];
    assign hdr  = hdr_of(flit.data[WnHdrBits-1:0]);

    always @(posedge clk_noc_i) begin
      if (rst_noc_ni && tile_on[i] && flit.valid && flit.head) tb_rsp_epoch(i, 32'(hdr.tag.epoch));
    end
  end

  // --------------------------------------------------------------------------
  // Multicast head flits on every request link
  // --------------------------------------------------------------------------

  for (genvar i = 0; i < NumTiles; i++) begin : g_link_monitor
    for (genvar d = 1; d <= 4; d++) begin : g_port
      if ((d <= 2) ? Cfg.num_x > 1 : Cfg.num_y > 1) begin : g_used
        tb_link_monitor #(
            .Tile  (i),
            .Port  (d),
            .flit_t(flit_t)
        ) u_monitor (
            .clk_i (clk_noc_i),
            .rst_ni(rst_noc_ni && tile_on[i]),
            .flit_i(u_dut.g_tile[i].u_tile.req_out_flit_o[d])
        );
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stall causes of the request network
  // --------------------------------------------------------------------------

  // Every probe of the stall monitor is listed here. Ports of the input
  // buffers, output ports and allocators are used where they carry the
  // signal, and registers only where no port does.
  `define TB_ROUTER u_dut.g_tile[i].u_tile.u_req_router
  `define TB_INJECT u_dut.g_tile[i].u_tile.u_cdc.u_req_inj
  `define TB_INIT u_dut.g_tile[i].u_tile.u_ini

  for (genvar i = 0; i < NumTiles; i++) begin : g_stall
    localparam int unsigned NumVcs = num_vcs(Cfg);

    logic         [WnNumPorts-1:0][NumVcs-1:0]                 vc_ready;
    logic         [WnNumPorts-1:0][NumVcs-1:0]                 vc_head;
    wn_hdr_info_t [WnNumPorts-1:0][NumVcs-1:0]                 vc_info;
    logic         [WnNumPorts-1:0][NumVcs-1:0][WnNumPorts-1:0] vc_branch;
    logic         [WnNumPorts-1:0][NumVcs-1:0][WnNumPorts-1:0] vc_pick;
    logic         [WnNumPorts-1:0][NumVcs-1:0][WnNumPorts-1:0] held;
    logic         [WnNumPorts-1:0][NumVcs-1:0]                 can_max;
    logic         [WnNumPorts-1:0][NumVcs-1:0]                 can_one;
    logic         [WnNumPorts-1:0][NumVcs-1:0]                 busy;

    for (genvar p = 0; p < WnNumPorts; p++) begin : g_in
      assign vc_ready[p]  = `TB_ROUTER.g_in[p].u_inbuf.vc_ready_o;
      assign vc_head[p]   = `TB_ROUTER.g_in[p].u_inbuf.vc_head_o;
      assign vc_info[p]   = `TB_ROUTER.g_in[p].u_inbuf.vc_info_o;
      assign vc_branch[p] = `TB_ROUTER.g_in[p].u_inbuf.vc_branch_o;
      assign vc_pick[p]   = `TB_ROUTER.g_in[p].u_inbuf.vc_pick_o;
      assign held[p]      = `TB_ROUTER.g_in[p].u_inbuf.vc_held_i;
    end

    for (genvar p = 1; p < WnNumPorts; p++) begin : g_out
      assign can_max[p] = `TB_ROUTER.g_out[p].u_outport.can_max_o;
      assign can_one[p] = `TB_ROUTER.g_out[p].u_outport.can_one_o;
      assign busy[p]    = `TB_ROUTER.g_out[p].u_outport.busy_q;
    end

    assign can_max[0] = NumVcs'(`TB_ROUTER.u_eject_port.can_max_o);
    assign can_one[0] = NumVcs'(`TB_ROUTER.u_eject_port.can_one_o);
    assign busy[0]    = NumVcs'(`TB_ROUTER.u_eject_port.busy_q);

    tb_stall_monitor #(
        .Cfg(Cfg)
    ) u_stall_monitor (
        .clk_noc_i       (clk_noc_i),
        .clk_tile_i      (clk_tile[i]),
        .rst_noc_ni      (rst_noc_ni),
        .rst_tile_ni     (rst_tile_n[i]),
        .window_i        (stall_window_i),
        .vc_ready_i      (vc_ready),
        .vc_head_i       (vc_head),
        .vc_info_i       (vc_info),
        .vc_branch_i     (vc_branch),
        .vc_pick_i       (vc_pick),
        .held_i          (held),
        .out_vc_i        (`TB_ROUTER.out_vc_q),
        .cand_i          (`TB_ROUTER.u_vcalloc.cand_o),
        .want_i          (`TB_ROUTER.u_vcalloc.spec_port_o),
        .admit_i         (`TB_ROUTER.u_vcalloc.admit_o),
        .xfer_i          (`TB_ROUTER.u_swalloc.xfer_o),
        .claim_i         (`TB_ROUTER.u_vcalloc.claim_q),
        .can_max_i       (can_max),
        .can_one_i       (can_one),
        .busy_i          (busy),
        .inj_sent_i      (`TB_INJECT.flit_o.valid),
        .inj_body_i      (`TB_INJECT.body_q),
        .inj_body_valid_i(`TB_INJECT.body_valid),
        .inj_stage_i     (`TB_INJECT.stage_valid_q),
        .inj_hdr_valid_i (2'(`TB_INJECT.q_hdr_valid)),
        .inj_fits_i      (2'(`TB_INJECT.q_fits)),
        .inj_busy_i      (`TB_INJECT.u_outport.busy_q),
        .src_valid_i     (`TB_INIT.wr_pkt_valid),
        .src_ready_i     (`TB_INIT.wr_pkt_ready),
        .src_pending_i   (`TB_INIT.u_wr.send_pending),
        .src_slot_ready_i(`TB_INIT.wr_alloc_ready),
        .src_hazard_i    (`TB_INIT.wr_hazard),
        .src_mcast_i     (`TB_INIT.u_wr.send_mcast),
        .src_later_copy_i(`TB_INIT.u_wr.send_mcast && !`TB_INIT.u_wr.first_copy),
        .src_mc_room_i   (`TB_INIT.mc_room_i)
    );

    // Write acks of the multicast streams arrive here
    always @(posedge clk_noc_i) begin
      if (rst_noc_ni && stall_window_i && u_dut.g_tile[i].u_tile.u_rsp_router.out_flit_o[0].valid)
        tb_stall_ejected(i);
    end
  end

  `undef TB_ROUTER
  `undef TB_INJECT
  `undef TB_INIT

endmodule
