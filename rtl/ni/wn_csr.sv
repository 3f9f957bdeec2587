// ============================================================================
// wn_csr.sv : APB4 register block of one tile
// ============================================================================

module wn_csr
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault,
    parameter type apb_req_t = struct packed {
      logic [WnApbAddrBits-1:0] paddr;
      logic                     psel;
      logic                     penable;
      logic                     pwrite;
      logic [31:0]              pwdata;
      logic [3:0]               pstrb;
      logic [2:0]               pprot;
    },
    parameter type apb_resp_t = struct packed {
      logic        pready;
      logic [31:0] prdata;
      logic        pslverr;
    }
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               clk_noc_i,
    input  logic                                               rst_noc_ni,
    input  logic           [WnCoordBits-1:0]                   tile_x_i,
    input  logic           [WnCoordBits-1:0]                   tile_y_i,
    input  wn_harvest_t                                        harvest_i,
    input  apb_req_t                                           apb_req_i,
    output apb_resp_t                                          apb_resp_o,
    input  wn_err_event_t  [            1:0]                   err_event_i,
    output wn_mc_entry_t   [WnMcEntries-1:0]                   mc_table_o,
    output logic           [            3:0]                   qos_thresh_o,
    output wn_qos_cfg_t                                        qos_req_noc_o,
    output wn_qos_cfg_t                                        qos_rsp_noc_o,
    output wn_red_group_t  [WnRedGroups-1:0]                   red_group_noc_o,
    output wn_red_window_t [WnRedGroups-1:0]                   red_window_o,
    input  logic           [WnRedGroups-1:0][  WnRedGenBits:0] red_state_i,
    input  logic           [WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq_i,
    input  logic           [WnRedGroups-1:0][WnRedSeqBits-1:0] red_done_i,
    input  wn_red_event_t                                      red_event_i,
    input  logic           [           15:0]                   red_drops_i,
    input  wn_red_event_t                                      red_port_event_i,
    output logic                                               irq_o
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  typedef logic [WnApbAddrBits-1:0] apb_addr_t;
  typedef logic [31:0] word_t;

  localparam apb_addr_t AddrId = 12'h000;
  localparam apb_addr_t AddrCoord = 12'h004;
  localparam apb_addr_t AddrSize = 12'h008;
  localparam apb_addr_t AddrDateline = 12'h00C;
  localparam apb_addr_t AddrConfig = 12'h010;
  localparam apb_addr_t AddrHarvest = 12'h014;
  localparam apb_addr_t AddrLogical = 12'h018;
  localparam apb_addr_t AddrErrStatus = 12'h020;
  localparam apb_addr_t AddrErrAddrLo = 12'h024;
  localparam apb_addr_t AddrErrAddrHi = 12'h028;
  localparam apb_addr_t AddrErrInfo = 12'h02C;
  localparam apb_addr_t AddrIrqEn = 12'h030;
  localparam apb_addr_t AddrQosCtrl = 12'h040;
  localparam apb_addr_t AddrQosReq = 12'h044;
  localparam apb_addr_t AddrQosRsp = 12'h048;
  localparam apb_addr_t AddrRedStatus = 12'h050;
  localparam apb_addr_t AddrRedCapture = 12'h054;
  localparam apb_addr_t AddrRedDrops = 12'h058;

  // Multicast entry n at 0x400 + 0x40 n, word index within the entry
  localparam logic [1:0] McRegion = 2'b01;
  localparam int unsigned McIndexBits = $clog2(WnMcEntries);
  localparam int unsigned McWordBits = 4;
  localparam logic [McWordBits-1:0] McBaseLo = 4'd0;
  localparam logic [McWordBits-1:0] McBaseHi = 4'd1;
  localparam logic [McWordBits-1:0] McMaskLo = 4'd2;
  localparam logic [McWordBits-1:0] McMaskHi = 4'd3;
  localparam logic [McWordBits-1:0] McCtrl = 4'd4;
  localparam logic [McWordBits-1:0] McRect = 4'd5;

  localparam word_t IdValue = 32'h574E_0100;

  // Window bits above the AXI address and map bits of absent tiles are
  // reserved and get no flops
  localparam int unsigned AddrBits = Cfg.axi_addr_width;
  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned RectBits = 4 * WnCoordBits;
  localparam int unsigned TileBits = $clog2(WnMaxTiles);

  // ERR_STATUS and IRQ_EN carry the error kinds and, above them, the
  // read-only flags of an invalid harvest map and of a reduction fault
  localparam int unsigned StatusBits = WnErrBits + 2;
  localparam int unsigned MapInvalid = WnErrBits;

  // --------------------------------------------------------------------------
  // Read-only values
  // --------------------------------------------------------------------------

  function automatic logic [1:0] flit_code(input int unsigned width);
    case (width)
      128:     return 2'd0;
      256:     return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  localparam word_t SizeValue = {19'b0, 5'(Cfg.num_y), 3'b0, 5'(Cfg.num_x)};
  localparam word_t DatelineValue = {
    16'b0, 4'd0, WnCoordBits'(Cfg.num_y - 1), 4'd0, WnCoordBits'(Cfg.num_x - 1)
  };
  localparam word_t ConfigValue = {
    17'b0,
    Cfg.tile_sync,
    2'(Cfg.link_stages),
    4'(Cfg.buf_packets),
    2'(Cfg.vc_mcast),
    2'(Cfg.vc_escape),
    2'(Cfg.vc_adaptive),
    flit_code(Cfg.flit_width)
  };

  // Harvest map as software sees it
  localparam logic [WnMaxDim-1:0] ColumnMask = {WnMaxDim{1'b1}} >> (WnMaxDim - Cfg.num_x);
  localparam logic [WnMaxDim-1:0] RowMask = {WnMaxDim{1'b1}} >> (WnMaxDim - Cfg.num_y);

  logic                    map_invalid;
  word_t                   harvest_word;
  word_t                   logical_word;
  logic  [WnCoordBits-1:0] logical_x;
  logic  [WnCoordBits-1:0] logical_y;

  assign map_invalid = !harvest_i.valid;
  assign harvest_word = {~harvest_i.y.enabled & RowMask, ~harvest_i.x.enabled & ColumnMask};
  assign logical_x = line_pos(harvest_i.x, tile_x_i, Cfg.num_x);
  assign logical_y = line_pos(harvest_i.y, tile_y_i, Cfg.num_y);
  assign logical_word = !harvest_i.valid ? '0 :
      {3'b0, harvest_i.y.count, 3'b0, harvest_i.x.count, 4'b0, logical_y, 4'b0, logical_x};

  // --------------------------------------------------------------------------
  // APB access
  // --------------------------------------------------------------------------

  apb_addr_t                   paddr;
  logic                        ready_q;
  logic                        write_en;
  logic                        hit;
  word_t                       read_value;
  word_t                       rdata_q;
  logic                        slverr_q;
  logic      [McIndexBits-1:0] mc_index;
  logic      [ McWordBits-1:0] mc_word;
  logic                        mc_access;

  assign paddr     = apb_req_i.paddr;
  assign mc_access = (paddr[WnApbAddrBits-1-:2] == McRegion);
  assign mc_index  = paddr[McWordBits+2+:McIndexBits];
  assign mc_word   = paddr[2+:McWordBits];

  assign write_en  = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite && ready_q && hit;

  // pready stays low until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // Read data and error are sampled in the setup phase, so the access phase
  // drives them from flops
  always_ff @(posedge clk_i) begin
    if (apb_req_i.psel) begin
      rdata_q  <= read_value;
      slverr_q <= !hit;
    end
  end

  always_comb begin
    apb_resp_o         = '0;
    apb_resp_o.pready  = ready_q;
    apb_resp_o.prdata  = rdata_q;
    apb_resp_o.pslverr = slverr_q;
  end

  function automatic word_t merge(input word_t old_value, input word_t new_value,
                                  input logic [3:0] strobe);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  word_t wdata;
  word_t write_word;

  // A write keeps the unstrobed bytes of the word as it reads now
  assign wdata      = apb_req_i.pwdata;
  assign write_word = merge(read_value, wdata, apb_req_i.pstrb);

  // Protection bits grant no different access to any register
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] unused_pprot;
  assign unused_pprot = apb_req_i.pprot;
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Error status and capture
  // --------------------------------------------------------------------------

  logic     [ WnErrBits-1:0] err_status_q;
  logic     [ WnErrBits-1:0] err_status_d;
  logic     [ WnErrBits-1:0] err_clear;
  logic     [ WnErrBits-1:0] err_new;
  logic     [StatusBits-1:0] irq_en_q;
  logic     [StatusBits-1:0] irq_en_d;
  logic                      err_capture;
  logic                      err_source;
  logic     [          63:0] err_addr_q;
  logic     [          15:0] err_id_q;
  logic                      err_write_q;
  wn_resp_e                  err_resp_q;
  logic                      irq_q;
  logic                      red_fault_q;
  logic                      red_fault_d;

  assign err_clear = (write_en && paddr == AddrErrStatus && apb_req_i.pstrb[0]) ?
      wdata[WnErrBits-1:0] : '0;

  always_comb begin
    err_new = '0;
    for (int e = 0; e < 2; e++) begin
      if (err_event_i[e].valid) err_new = err_new | err_event_i[e].kind;
    end
  end

  // An error arriving with the write that clears the last bit is captured
  assign err_status_d = (err_status_q & ~err_clear) | err_new;
  assign err_capture  = ((err_status_q & ~err_clear) == '0) && (err_new != '0);
  assign err_source   = !err_event_i[0].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      err_addr_q   <= '0;
      err_id_q     <= '0;
      err_write_q  <= 1'b0;
      err_resp_q   <= WnRespOkay;
      irq_q        <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      irq_q        <= |({red_fault_d, map_invalid, err_status_d} & irq_en_d);
      if (err_capture) begin
        err_addr_q  <= err_event_i[err_source].addr;
        err_id_q    <= err_event_i[err_source].id;
        err_write_q <= err_event_i[err_source].write;
        err_resp_q  <= err_event_i[err_source].resp;
      end
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Interrupt enable and QoS settings
  // --------------------------------------------------------------------------

  localparam logic [3:0] ThreshReset = 4'd8;
  localparam logic [8:0] RateReset = 9'd256;
  localparam logic [7:0] DepthReset = 8'd32;
  localparam wn_qos_cfg_t QosReset = '{en: 1'b0, rate: RateReset, depth: DepthReset};

  // The interrupt of an invalid map is on out of reset, so that a tile on a
  // die with a bad map reports it before software has run
  localparam logic [StatusBits-1:0] IrqEnReset = StatusBits'(1) << MapInvalid;

  logic        [3:0] qos_thresh_q;
  wn_qos_cfg_t       qos_req_q;
  wn_qos_cfg_t       qos_rsp_q;
  word_t             irq_en_word;
  word_t             qos_ctrl_word;
  word_t             qos_req_word;
  word_t             qos_rsp_word;

  function automatic word_t qos_word(input logic [8:0] rate, input logic [7:0] depth);
    return {8'b0, depth, 7'b0, rate};
  endfunction

  assign irq_en_word   = {{(32 - StatusBits) {1'b0}}, irq_en_q};
  assign qos_ctrl_word = {20'b0, qos_thresh_q, 6'b0, qos_rsp_q.en, qos_req_q.en};
  assign qos_req_word  = qos_word(qos_req_q.rate, qos_req_q.depth);
  assign qos_rsp_word  = qos_word(qos_rsp_q.rate, qos_rsp_q.depth);

  always_comb begin
    irq_en_d = irq_en_q;
    if (write_en && paddr == AddrIrqEn) begin
      irq_en_d = write_word[StatusBits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_en_q     <= IrqEnReset;
      qos_thresh_q <= ThreshReset;
      qos_req_q    <= QosReset;
      qos_rsp_q    <= QosReset;
    end else begin
      irq_en_q <= irq_en_d;
      if (write_en && paddr == AddrQosCtrl) begin
        qos_thresh_q <= write_word[11:8];
        qos_rsp_q.en <= write_word[1];
        qos_req_q.en <= write_word[0];
      end
      if (write_en && paddr == AddrQosReq) begin
        qos_req_q.depth <= write_word[23:16];
        qos_req_q.rate  <= write_word[8:0];
      end
      if (write_en && paddr == AddrQosRsp) begin
        qos_rsp_q.depth <= write_word[23:16];
        qos_rsp_q.rate  <= write_word[8:0];
      end
    end
  end

  assign qos_thresh_o = qos_thresh_q;

  // The settings are quasi-static, so each bit is synchronized on its own
  wn_sync #(
      .Width     ($bits(wn_qos_cfg_t)),
      .Stages    (2),
      .ResetValue(QosReset)
  ) u_sync_qos_req (
      .clk_i (clk_noc_i),
      .rst_ni(rst_noc_ni),
      .d_i   (qos_req_q),
      .q_o   (qos_req_noc_o)
  );

  wn_sync #(
      .Width     ($bits(wn_qos_cfg_t)),
      .Stages    (2),
      .ResetValue(QosReset)
  ) u_sync_qos_rsp (
      .clk_i (clk_noc_i),
      .rst_ni(rst_noc_ni),
      .d_i   (qos_rsp_q),
      .q_o   (qos_rsp_noc_o)
  );

  // --------------------------------------------------------------------------
  // Multicast table
  // --------------------------------------------------------------------------

  logic [AddrBits-1:0] mc_base_q  [WnMcEntries];
  logic [AddrBits-1:0] mc_mask_q  [WnMcEntries];
  logic                mc_enable_q[WnMcEntries];
  logic                mc_rect_q  [WnMcEntries];
  logic [RectBits-1:0] mc_coords_q[WnMcEntries];
  logic [NumTiles-1:0] mc_map_q   [WnMcEntries];

  // Replace one 32-bit word of a wider register
  function automatic logic [63:0] write_dword(input logic [63:0] old_value, input logic upper,
                                              input word_t new_value);
    return upper ? {new_value, old_value[31:0]} : {old_value[63:32], new_value};
  endfunction

  function automatic logic [WnMaxTiles-1:0] write_map(
      input logic [WnMaxTiles-1:0] old_value, input logic [2:0] word, input word_t new_value);
    logic [WnMaxTiles-1:0] result;
    result              = old_value;
    result[32*word+:32] = new_value;
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < WnMcEntries; n++) begin
        mc_base_q[n]   <= '0;
        mc_mask_q[n]   <= '0;
        mc_enable_q[n] <= 1'b0;
        mc_rect_q[n]   <= 1'b0;
        mc_coords_q[n] <= '0;
        mc_map_q[n]    <= '0;
      end
    end else if (write_en && mc_access) begin
      for (int n = 0; n < WnMcEntries; n++) begin
        if (mc_index == McIndexBits'(n)) begin
          case (mc_word)
            McBaseLo, McBaseHi: begin
              mc_base_q[n] <= AddrBits'(write_dword(64'(mc_base_q[n]), mc_word[0], write_word));
            end
            McMaskLo, McMaskHi: begin
              mc_mask_q[n] <= AddrBits'(write_dword(64'(mc_mask_q[n]), mc_word[0], write_word));
            end
            McCtrl: begin
              mc_enable_q[n] <= write_word[0];
              mc_rect_q[n]   <= write_word[1];
            end
            McRect: begin
              mc_coords_q[n] <= write_word[RectBits-1:0];
            end
            default: begin
              mc_map_q[n] <=
                  NumTiles'(write_map(WnMaxTiles'(mc_map_q[n]), mc_word[2:0], write_word));
            end
          endcase
        end
      end
    end
  end

  // A rectangle is expanded to its tiles here, so the port sees every entry
  // as a set on the logical grid of ex by ey tiles. Its ranges wrap at the
  // grid edge, and columns and rows past the grid are never part of it.
  function automatic logic [WnMaxTiles-1:0] rect_set(input logic [RectBits-1:0] coords,
                                                     input logic [WnMaxDim-1:0] grid_columns,
                                                     input logic [WnMaxDim-1:0] grid_rows);
    logic [WnCoordBits-1:0] x0;
    logic [WnCoordBits-1:0] y0;
    logic [WnCoordBits-1:0] x1;
    logic [WnCoordBits-1:0] y1;
    logic [   WnMaxDim-1:0] columns;
    logic [   WnMaxDim-1:0] rows;
    logic [ WnMaxTiles-1:0] result;

    {y1, x1, y0, x0} = coords;
    for (int i = 0; i < WnMaxDim; i++) begin
      columns[i] = grid_columns[i] &&
          ((x0 <= x1) ? (4'(i) >= x0 && 4'(i) <= x1) : (4'(i) >= x0 || 4'(i) <= x1));
      rows[i] = grid_rows[i] &&
          ((y0 <= y1) ? (4'(i) >= y0 && 4'(i) <= y1) : (4'(i) >= y0 || 4'(i) <= y1));
    end

    result = '0;
    for (int y = 0; y < int'(Cfg.num_y); y++) begin
      for (int x = 0; x < int'(Cfg.num_x); x++) begin
        result[TileBits'(y*Cfg.num_x+x)] = columns[x] && rows[y];
      end
    end
    return result;
  endfunction

  // Logical columns and rows below ex and ey, and the bitmap bits they hold
  logic [  WnMaxDim-1:0] grid_columns;
  logic [  WnMaxDim-1:0] grid_rows;
  logic [WnMaxTiles-1:0] grid_tiles;

  always_comb begin
    for (int i = 0; i < WnMaxDim; i++) begin
      grid_columns[i] = ((WnCoordBits + 1)'(i) < harvest_i.x.count);
      grid_rows[i]    = ((WnCoordBits + 1)'(i) < harvest_i.y.count);
    end
    grid_tiles = '0;
    for (int y = 0; y < int'(Cfg.num_y); y++) begin
      for (int x = 0; x < int'(Cfg.num_x); x++) begin
        grid_tiles[TileBits'(y*Cfg.num_x+x)] = grid_columns[x] && grid_rows[y];
      end
    end
  end

  logic [WnMcEntries-1:0][WnMaxTiles-1:0] entry_sets;

  always_comb begin
    for (int n = 0; n < WnMcEntries; n++) begin
      if (mc_rect_q[n]) entry_sets[n] = rect_set(mc_coords_q[n], grid_columns, grid_rows);
      else entry_sets[n] = WnMaxTiles'(mc_map_q[n]) & grid_tiles;
    end
  end

  always_comb begin
    for (int n = 0; n < WnMcEntries; n++) begin
      mc_table_o[n].enable = mc_enable_q[n];
      mc_table_o[n].rect   = mc_rect_q[n];
      mc_table_o[n].base   = 64'(mc_base_q[n]);
      mc_table_o[n].mask   = 64'(mc_mask_q[n]);
      mc_table_o[n].x0     = mc_coords_q[n][0*WnCoordBits+:WnCoordBits];
      mc_table_o[n].y0     = mc_coords_q[n][1*WnCoordBits+:WnCoordBits];
      mc_table_o[n].x1     = mc_coords_q[n][2*WnCoordBits+:WnCoordBits];
      mc_table_o[n].y1     = mc_coords_q[n][3*WnCoordBits+:WnCoordBits];
      mc_table_o[n].map    = entry_sets[n];
    end
  end

  // --------------------------------------------------------------------------
  // Reduction groups
  // --------------------------------------------------------------------------

  logic  red_access;
  logic  setup_write;
  logic  red_setup;
  logic  red_write;
  logic  red_clear;
  word_t red_read;
  word_t red_status_word;
  word_t red_capture_word;
  word_t red_drops_word;

  // Group g at 0x080 + 0x20 g
  assign red_access  = (paddr[WnApbAddrBits-1:7] == 5'b00001);
  assign setup_write = apb_req_i.psel && !apb_req_i.penable && apb_req_i.pwrite && ready_q && hit;
  assign red_setup   = setup_write && red_access;
  assign red_write   = write_en && red_access;
  assign red_clear   = write_en && paddr == AddrRedStatus && apb_req_i.pstrb[0];

  wn_csr_red #(
      .Cfg(Cfg)
  ) u_red (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_noc_i       (clk_noc_i),
      .rst_noc_ni      (rst_noc_ni),
      .harvest_i       (harvest_i),
      .self_x_i        (logical_x),
      .self_y_i        (logical_y),
      .mc_sets_i       (entry_sets),
      .setup_i         (red_setup),
      .write_i         (red_write),
      .group_i         (paddr[5+:WnRedGroupBits]),
      .word_i          (paddr[4:2]),
      .status_clear_i  (red_clear),
      .wdata_i         (write_word),
      .group_rdata_o   (red_read),
      .status_rdata_o  (red_status_word),
      .capture_rdata_o (red_capture_word),
      .drops_rdata_o   (red_drops_word),
      .fault_o         (red_fault_q),
      .fault_next_o    (red_fault_d),
      .red_group_noc_o (red_group_noc_o),
      .red_window_o    (red_window_o),
      .red_state_i     (red_state_i),
      .red_seq_i       (red_seq_i),
      .red_done_i      (red_done_i),
      .red_event_i     (red_event_i),
      .red_drops_i     (red_drops_i),
      .red_port_event_i(red_port_event_i)
  );

  // --------------------------------------------------------------------------
  // Address decode and read mux
  // --------------------------------------------------------------------------

  logic  [          63:0] mc_base_sel;
  logic  [          63:0] mc_mask_sel;
  logic  [WnMaxTiles-1:0] mc_map_sel;
  word_t                  mc_read;
  logic                   mc_hit;

  assign mc_base_sel = mc_table_o[mc_index].base;
  assign mc_mask_sel = mc_table_o[mc_index].mask;
  assign mc_map_sel  = WnMaxTiles'(mc_map_q[mc_index]);

  always_comb begin
    mc_read = '0;
    mc_hit  = 1'b1;
    case (mc_word)
      McBaseLo: mc_read = mc_base_sel[31:0];
      McBaseHi: mc_read = mc_base_sel[63:32];
      McMaskLo: mc_read = mc_mask_sel[31:0];
      McMaskHi: mc_read = mc_mask_sel[63:32];
      McCtrl: mc_read = {30'b0, mc_rect_q[mc_index], mc_enable_q[mc_index]};
      McRect: mc_read = 32'(mc_coords_q[mc_index]);
      4'd6, 4'd7: mc_hit = 1'b0;
      default: mc_read = mc_map_sel[32*mc_word[2:0]+:32];
    endcase
  end

  always_comb begin
    read_value = '0;
    hit        = 1'b1;
    if (paddr[1:0] != 2'b00) begin
      hit = 1'b0;
    end else if (mc_access) begin
      read_value = mc_read;
      hit        = mc_hit;
    end else if (red_access) begin
      read_value = red_read;
    end else begin
      case (paddr)
        AddrId: read_value = IdValue;
        AddrCoord: read_value = {20'b0, tile_y_i, 4'b0, tile_x_i};
        AddrSize: read_value = SizeValue;
        AddrDateline: read_value = DatelineValue;
        AddrConfig: read_value = ConfigValue;
        AddrHarvest: read_value = harvest_word;
        AddrLogical: read_value = logical_word;
        AddrErrStatus:
        read_value = {{(32 - StatusBits) {1'b0}}, red_fault_q, map_invalid, err_status_q};
        AddrErrAddrLo: read_value = err_addr_q[31:0];
        AddrErrAddrHi: read_value = err_addr_q[63:32];
        AddrErrInfo: read_value = {12'b0, err_resp_q, 1'b0, err_write_q, err_id_q};
        AddrIrqEn: read_value = irq_en_word;
        AddrQosCtrl: read_value = qos_ctrl_word;
        AddrQosReq: read_value = qos_req_word;
        AddrQosRsp: read_value = qos_rsp_word;
        AddrRedStatus: read_value = red_status_word;
        AddrRedCapture: read_value = red_capture_word;
        AddrRedDrops: read_value = red_drops_word;
        default: hit = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic apb_wait;
  logic apb_setup_q;

  assign apb_wait = apb_req_i.psel && apb_req_i.penable && !apb_resp_o.pready;

  // Setup phase of the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) apb_setup_q <= 1'b0;
    else apb_setup_q <= apb_req_i.psel && !apb_req_i.penable;
  end

  a_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!apb_setup_q || (apb_req_i.psel && apb_req_i.penable)) &&
                   (!err_event_i[0].valid || err_event_i[0].kind != '0) &&
                   (!err_event_i[1].valid || err_event_i[1].kind != '0) &&
                   (!ready_q || irq_o == |({red_fault_q, map_invalid, err_status_q} & irq_en_q)) &&
                   (!map_invalid || logical_word == '0));

  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_wait |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));
`endif

endmodule
