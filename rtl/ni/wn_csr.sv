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
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clk_noc_i,
    input  logic                            rst_noc_ni,
    input  logic          [WnCoordBits-1:0] tile_x_i,
    input  logic          [WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                     harvest_i,
    input  apb_req_t                        apb_req_i,
    output apb_resp_t                       apb_resp_o,
    input  wn_err_event_t [            1:0] err_event_i,
    output wn_mc_entry_t  [WnMcEntries-1:0] mc_table_o,
    output logic          [            3:0] qos_thresh_o,
    output wn_qos_cfg_t                     qos_req_noc_o,
    output wn_qos_cfg_t                     qos_rsp_noc_o,
    output wn_red_group_t  [WnRedGroups-1:0] red_group_noc_o,
    output wn_red_window_t [WnRedGroups-1:0] red_window_o,
    input  logic [WnRedGroups-1:0][WnRedGenBits:0] red_state_i,
    input  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq_i,
    input  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_done_i,
    input  wn_red_event_t                   red_event_i,
    input  logic          [           15:0] red_drops_i,
    input  wn_red_event_t                   red_port_event_i,
    output logic                            irq_o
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

  // Reduction group g at 0x080 + 0x20 g, word index within the group
  localparam int unsigned RedWordBits = 3;
  localparam logic [RedWordBits-1:0] RedCtrl = 3'd0;
  localparam logic [RedWordBits-1:0] RedRoot = 3'd1;
  localparam logic [RedWordBits-1:0] RedBaseLo = 3'd2;
  localparam logic [RedWordBits-1:0] RedBaseHi = 3'd3;
  localparam logic [RedWordBits-1:0] RedMaskLo = 3'd4;
  localparam logic [RedWordBits-1:0] RedMaskHi = 3'd5;
  localparam logic [RedWordBits-1:0] RedRole = 3'd6;
  localparam logic [RedWordBits-1:0] RedCount = 3'd7;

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

  logic [WnMaxTiles-1:0] entry_sets[WnMcEntries];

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

  // The group registers, the generation, the taken set and the role are reset
  // by the network reset alone, brought into the tile clock, so that a tile
  // reset leaves the tree running
  logic rst_red_n;

  wn_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_red_rst (
      .clk_i (clk_i),
      .rst_ni(rst_noc_ni),
      .d_i   (1'b1),
      .q_o   (rst_red_n)
  );

  localparam int unsigned GroupBits = WnRedGroupBits;
  localparam int unsigned GenBits = WnRedGenBits;

  logic                                  red_access;
  logic [GroupBits-1:0]                  red_index;
  logic [RedWordBits-1:0]                red_word;
  logic                                  setup_write;

  assign red_access  = (paddr[WnApbAddrBits-1:7] == 5'b00001);
  assign red_index   = paddr[5+:GroupBits];
  assign red_word    = paddr[2+:RedWordBits];
  assign setup_write = apb_req_i.psel && !apb_req_i.penable && apb_req_i.pwrite && ready_q && hit;

  logic [WnRedGroups-1:0]                red_enable_q;
  logic [WnRedGroups-1:0]                red_op_q;
  logic [WnRedGroups-1:0]                red_prio_q;
  logic [WnRedGroups-1:0][McIndexBits-1:0] red_mc_q;
  logic [WnRedGroups-1:0][GenBits-1:0]   red_gen_q;
  logic [WnRedGroups-1:0][2*WnCoordBits-1:0] red_root_q;
  logic [AddrBits-1:0]                   red_base_q[WnRedGroups];
  logic [AddrBits-1:0]                   red_mask_q[WnRedGroups];
  logic [WnRedGroups-1:0]                red_ctrl_write;
  logic [WnRedGroups-1:0]                red_take;
  logic [WnRedGroups-1:0]                red_rise;
  logic [WnRedGroups-1:0]                red_fall;
  logic [WnRedGroups-1:0]                red_enable_d;

  // ENABLE written from 0 to 1. The group's set is taken in the setup phase
  // of that write, when the table already holds what the write will see, so
  // the role is loaded with ENABLE itself and never reads stale.
  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      red_ctrl_write[g] = red_access && red_index == GroupBits'(g) && red_word == RedCtrl;
      red_take[g] = setup_write && red_ctrl_write[g] && write_word[0] && !red_enable_q[g];
      red_rise[g] = write_en && red_ctrl_write[g] && write_word[0] && !red_enable_q[g];
      red_fall[g] = write_en && red_ctrl_write[g] && !write_word[0] && red_enable_q[g];
      red_enable_d[g] = (red_enable_q[g] || red_rise[g]) && !red_fall[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_red_n) begin
    if (!rst_red_n) begin
      red_enable_q <= '0;
      red_op_q     <= '0;
      red_prio_q   <= '0;
      red_mc_q     <= '0;
      red_gen_q    <= '0;
      red_root_q   <= '0;
      for (int g = 0; g < WnRedGroups; g++) begin
        red_base_q[g] <= '0;
        red_mask_q[g] <= '0;
      end
    end else begin
      red_enable_q <= red_enable_d;
      for (int g = 0; g < WnRedGroups; g++) begin
        // Writing ENABLE from 1 to 0 aborts the group and advances GEN
        if (red_fall[g]) red_gen_q[g] <= red_gen_q[g] + GenBits'(1);
        if (write_en && red_access && red_index == GroupBits'(g)) begin
          case (red_word)
            RedCtrl: begin
              red_op_q[g]   <= write_word[1];
              red_prio_q[g] <= write_word[2];
              red_mc_q[g]   <= write_word[4+:McIndexBits];
            end
            RedRoot: red_root_q[g] <= {write_word[8+:WnCoordBits], write_word[0+:WnCoordBits]};
            RedBaseLo, RedBaseHi: begin
              red_base_q[g] <= AddrBits'(write_dword(64'(red_base_q[g]), red_word[0], write_word));
            end
            RedMaskLo, RedMaskHi: begin
              red_mask_q[g] <= AddrBits'(write_dword(64'(red_mask_q[g]), red_word[0], write_word));
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Role and physical set of each group, loaded with the enable. The enable
  // reaches the network domain two cycles after them, and each field then
  // crosses through a synchronizer of its own, as the QoS settings do.
  localparam int unsigned RoleBits = 8 + WnRedInputBits;
  localparam int unsigned SettingBits = $bits(wn_red_group_t) - WnMaxTiles;

  wn_red_group_t [WnRedGroups-1:0]          red_role;
  wn_red_group_t [WnRedGroups-1:0]          red_group_tile;
  logic [WnRedGroups-1:0][RoleBits-1:0]     role_word;
  logic [WnRedGroups-1:0][1:0]              arm_q;
  logic [WnRedGroups-1:0]                   noc_enable_q;

  for (genvar g = 0; g < WnRedGroups; g++) begin : g_red
    wn_red_role #(
        .Cfg(Cfg)
    ) u_role (
        .clk_i    (clk_i),
        .rst_ni   (rst_red_n),
        .take_i   (red_take[g]),
        .set_i    (entry_sets[write_word[4+:McIndexBits]]),
        .root_x_i (red_root_q[g][0+:WnCoordBits]),
        .root_y_i (red_root_q[g][WnCoordBits+:WnCoordBits]),
        .load_i   (red_rise[g]),
        .harvest_i(harvest_i),
        .self_x_i (logical_x),
        .self_y_i (logical_y),
        .role_o   (red_role[g])
    );

    assign role_word[g] = {red_role[g].inputs, 1'b0, red_role[g].parent, 1'b0,
                           red_role[g].is_root, red_role[g].member, red_role[g].on_tree};

    always_comb begin
      red_group_tile[g]          = red_role[g];
      red_group_tile[g].enable   = noc_enable_q[g];
      red_group_tile[g].gen      = red_gen_q[g];
      red_group_tile[g].op       = wn_red_op_e'(red_op_q[g]);
      red_group_tile[g].qos_high = red_prio_q[g];
    end

    wn_sync #(
        .Width     (SettingBits),
        .Stages    (2),
        .ResetValue('0)
    ) u_sync_group (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (red_group_tile[g][WnMaxTiles+:SettingBits]),
        .q_o   (red_group_noc_o[g][WnMaxTiles+:SettingBits])
    );

    wn_sync #(
        .Width     (NumTiles),
        .Stages    (2),
        .ResetValue('0)
    ) u_sync_set (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (red_role[g].set[NumTiles-1:0]),
        .q_o   (red_group_noc_o[g].set[NumTiles-1:0])
    );

    if (NumTiles < WnMaxTiles) begin : g_absent
      assign red_group_noc_o[g].set[WnMaxTiles-1:NumTiles] = '0;
    end
  end

  // The role registers load with ENABLE, and the enable for the network
  // domain follows two cycles later
  always_ff @(posedge clk_i or negedge rst_red_n) begin
    if (!rst_red_n) begin
      arm_q        <= '0;
      noc_enable_q <= '0;
    end else begin
      for (int g = 0; g < WnRedGroups; g++) begin
        arm_q[g]        <= red_enable_d[g] ? {arm_q[g][0], red_rise[g]} : 2'b00;
        noc_enable_q[g] <= red_enable_d[g] && (noc_enable_q[g] || arm_q[g][1]);
      end
    end
  end

  // ACTIVE once the network half has reported the enable and generation for
  // two cycles in a row
  logic [WnRedGroups-1:0] state_match;
  logic [WnRedGroups-1:0] state_match_q;
  logic [WnRedGroups-1:0] red_active_q;

  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      state_match[g] = red_enable_q[g] && (red_state_i[g] == {red_enable_q[g], red_gen_q[g]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_red_n) begin
    if (!rst_red_n) begin
      state_match_q <= '0;
      red_active_q  <= '0;
    end else begin
      state_match_q <= state_match & red_enable_d;
      red_active_q  <= state_match & state_match_q & red_enable_d;
    end
  end

  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      red_window_o[g].enable = red_enable_q[g];
      red_window_o[g].active = red_active_q[g];
      red_window_o[g].gen    = red_gen_q[g];
      red_window_o[g].base   = 64'(red_base_q[g]);
      red_window_o[g].mask   = 64'(red_mask_q[g]);
    end
  end

  // Faults, their capture and the refused bursts, reset by the tile reset.
  // The initiator port's fault is captured ahead of the network domain's.
  logic [WnRedErrBits-1:0]    red_status_q;
  logic [WnRedErrBits-1:0]    red_status_d;
  logic [WnRedErrBits-1:0]    red_clear;
  logic [WnRedErrBits-1:0]    red_new;
  logic                       red_capture;
  wn_red_event_t              red_first;
  logic [2:0]                 red_bit;
  word_t                      red_capture_q;
  logic [WnRedGroups-1:0][15:0] red_refused_q;
  logic                       unused_red_valid;

  // The captured fault is one whose valid is set
  assign unused_red_valid = red_first.valid;

  assign red_clear = (write_en && paddr == AddrRedStatus && apb_req_i.pstrb[0]) ?
      wdata[WnRedErrBits-1:0] : '0;
  assign red_new = (red_event_i.valid ? red_event_i.kind : '0) |
      (red_port_event_i.valid ? red_port_event_i.kind : '0);
  assign red_first = (red_port_event_i.valid && red_port_event_i.kind != '0) ?
      red_port_event_i : red_event_i;
  assign red_status_d = (red_status_q & ~red_clear) | red_new;
  assign red_capture = ((red_status_q & ~red_clear) == '0) && (red_new != '0);
  assign red_fault_d = |red_status_d;
  assign red_fault_q = |red_status_q;

  always_comb begin
    red_bit = '0;
    for (int b = WnRedErrBits - 1; b >= 0; b--) if (red_first.kind[b]) red_bit = 3'(b);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_status_q  <= '0;
      red_capture_q <= '0;
      red_refused_q <= '0;
    end else begin
      red_status_q <= red_status_d;
      if (red_capture) begin
        red_capture_q <= {
          1'b1,
          7'b0,
          line_pos(harvest_i.y, red_first.src_y, Cfg.num_y),
          line_pos(harvest_i.x, red_first.src_x, Cfg.num_x),
          red_first.seq,
          3'b0,
          red_bit,
          red_first.group
        };
      end
      if (red_port_event_i.valid && red_port_event_i.kind[WnRedErrRefused]) begin
        red_refused_q[red_port_event_i.group] <= red_refused_q[red_port_event_i.group] + 16'd1;
      end
    end
  end

  // Group registers as read
  word_t red_read;

  always_comb begin
    red_read = '0;
    case (red_word)
      RedCtrl: begin
        red_read = {15'b0, red_active_q[red_index], 6'b0, red_gen_q[red_index],
                    red_mc_q[red_index], 1'b0, red_prio_q[red_index], red_op_q[red_index],
                    red_enable_q[red_index]};
      end
      RedRoot: red_read = {20'b0, red_root_q[red_index][4+:4], 4'b0, red_root_q[red_index][0+:4]};
      RedBaseLo: red_read = red_window_o[red_index].base[31:0];
      RedBaseHi: red_read = red_window_o[red_index].base[63:32];
      RedMaskLo: red_read = red_window_o[red_index].mask[31:0];
      RedMaskHi: red_read = red_window_o[red_index].mask[63:32];
      RedRole: red_read = red_enable_q[red_index] ? 32'(role_word[red_index]) : '0;
      RedCount: begin
        red_read = {red_refused_q[red_index], red_done_i[red_index], red_seq_i[red_index]};
      end
      default: ;
    endcase
  end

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
        AddrId:        read_value = IdValue;
        AddrCoord:     read_value = {20'b0, tile_y_i, 4'b0, tile_x_i};
        AddrSize:      read_value = SizeValue;
        AddrDateline:  read_value = DatelineValue;
        AddrConfig:    read_value = ConfigValue;
        AddrHarvest:   read_value = harvest_word;
        AddrLogical:   read_value = logical_word;
        AddrErrStatus:
          read_value = {{(32 - StatusBits) {1'b0}}, red_fault_q, map_invalid, err_status_q};
        AddrErrAddrLo: read_value = err_addr_q[31:0];
        AddrErrAddrHi: read_value = err_addr_q[63:32];
        AddrErrInfo:   read_value = {12'b0, err_resp_q, 1'b0, err_write_q, err_id_q};
        AddrIrqEn:     read_value = irq_en_word;
        AddrQosCtrl:   read_value = qos_ctrl_word;
        AddrQosReq:    read_value = qos_req_word;
        AddrQosRsp:    read_value = qos_rsp_word;
        AddrRedStatus: read_value = 32'(red_status_q);
        AddrRedCapture: read_value = red_capture_q;
        AddrRedDrops:  read_value = {16'b0, red_drops_i};
        default:       hit = 1'b0;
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
                   (!red_event_i.valid || red_event_i.kind != '0) &&
                   (!red_port_event_i.valid || red_port_event_i.kind != '0) &&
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
