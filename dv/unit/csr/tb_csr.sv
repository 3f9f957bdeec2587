// ============================================================================
// tb_csr.sv : register block test against a register map model
// ============================================================================

`include "wn_typedef.svh"

module tb_csr;
  import wn_pkg::*;

  `WN_TYPEDEF_APB(apb)

  // The build with coverage counters takes the first configuration alone.
  // The top-level build reaches every other point of the register block.
`ifdef TB_CSR_FIRST
  localparam int NumCfgs = 1;
`else
  localparam int NumCfgs = 3;
`endif
  localparam int unsigned Seed = 32'd4099;

  import "DPI-C" function int unsigned wn_regs_value(input string name);
  import "DPI-C" function int unsigned wn_regs_mc(
    input string name,
    input int    entry,
    input int    word
  );

  int   passed = 0;
  int   failed = 0;
  int   finished = 0;

  logic clk = 1'b0;
  logic clk_noc = 1'b0;

  always #5 clk = !clk;
  always #3.5 clk_noc = !clk_noc;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // Register map, from the interface specification
  // --------------------------------------------------------------------------

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCoord = 12'h004;
  localparam logic [11:0] RegSize = 12'h008;
  localparam logic [11:0] RegDateline = 12'h00C;
  localparam logic [11:0] RegConfig = 12'h010;
  localparam logic [11:0] RegHarvest = 12'h014;
  localparam logic [11:0] RegLogical = 12'h018;
  localparam logic [11:0] RegErrStatus = 12'h020;
  localparam logic [11:0] RegErrAddrLo = 12'h024;
  localparam logic [11:0] RegErrAddrHi = 12'h028;
  localparam logic [11:0] RegErrInfo = 12'h02C;
  localparam logic [11:0] RegIrqEn = 12'h030;
  localparam logic [11:0] RegQosCtrl = 12'h040;
  localparam logic [11:0] RegQosReq = 12'h044;
  localparam logic [11:0] RegQosRsp = 12'h048;
  localparam logic [11:0] RegMcTable = 12'h400;
  localparam int McStride = 'h40;

  localparam int NumGlobal = 15;
  localparam logic [11:0] GlobalRegs[NumGlobal] = '{
      RegId,
      RegCoord,
      RegSize,
      RegDateline,
      RegConfig,
      RegHarvest,
      RegLogical,
      RegErrStatus,
      RegErrAddrLo,
      RegErrAddrHi,
      RegErrInfo,
      RegIrqEn,
      RegQosCtrl,
      RegQosReq,
      RegQosRsp
  };

  // Header values against the same map
  initial begin
    static
    string
    names[NumGlobal] = '{
        "ID",
        "COORD",
        "SIZE",
        "DATELINE",
        "CONFIG",
        "HARVEST",
        "LOGICAL",
        "ERR_STATUS",
        "ERR_ADDR_LO",
        "ERR_ADDR_HI",
        "ERR_INFO",
        "IRQ_EN",
        "QOS_CTRL",
        "QOS_REQ",
        "QOS_RSP"
    };
    static
    string
    mc_names[6] = '{"MC_BASE_LO", "MC_BASE_HI", "MC_MASK_LO", "MC_MASK_HI", "MC_CTRL", "MC_RECT"};
    for (int i = 0; i < NumGlobal; i++) begin
      check(wn_regs_value(names[i]) == 32'(GlobalRegs[i]), $sformatf("header offset of %s", names[i]
            ));
    end
    for (int n = 0; n < 16; n++) begin
      for (int w = 0; w < 6; w++) begin
        check(wn_regs_mc(mc_names[w], n, 0) == 32'('h400 + 'h40 * n + 4 * w), $sformatf(
              "header offset of %s(%0d)", mc_names[w], n));
      end
      for (int w = 0; w < 8; w++) begin
        check(wn_regs_mc("MC_MAP", n, w) == 32'('h420 + 'h40 * n + 4 * w), $sformatf(
              "header offset of MC_MAP(%0d, %0d)", n, w));
      end
    end
    check(wn_regs_value("ID_VALUE") == 32'h574E_0100, "header ID value");
    check(wn_regs_value("COORD_X") == 32'h0000_000F, "header COORD X");
    check(wn_regs_value("COORD_Y") == 32'h0000_0F00, "header COORD Y");
    check(wn_regs_value("SIZE_NUM_X") == 32'h0000_001F, "header SIZE X");
    check(wn_regs_value("SIZE_NUM_Y") == 32'h0000_1F00, "header SIZE Y");
    check(wn_regs_value("DATELINE_X_PLUS") == 32'h0000_000F, "header DATELINE X plus");
    check(wn_regs_value("DATELINE_X_MINUS") == 32'h0000_00F0, "header DATELINE X minus");
    check(wn_regs_value("DATELINE_Y_PLUS") == 32'h0000_0F00, "header DATELINE Y plus");
    check(wn_regs_value("DATELINE_Y_MINUS") == 32'h0000_F000, "header DATELINE Y minus");
    check(wn_regs_value("CONFIG_FLIT") == 32'h0000_0003, "header CONFIG flit");
    check(wn_regs_value("CONFIG_VC_ADAPTIVE") == 32'h0000_000C, "header CONFIG vc_adaptive");
    check(wn_regs_value("CONFIG_VC_ESCAPE") == 32'h0000_0030, "header CONFIG vc_escape");
    check(wn_regs_value("CONFIG_VC_MCAST") == 32'h0000_00C0, "header CONFIG vc_mcast");
    check(wn_regs_value("CONFIG_BUF_PACKETS") == 32'h0000_0F00, "header CONFIG buf_packets");
    check(wn_regs_value("CONFIG_LINK_STAGES") == 32'h0000_3000, "header CONFIG link_stages");
    check(wn_regs_value("CONFIG_TILE_SYNC") == 32'h0000_4000, "header CONFIG tile_sync");
    check(wn_regs_value("ERR_DECODE") == 32'h1, "header ERR DECODE");
    check(wn_regs_value("ERR_MCAST_READ") == 32'h2, "header ERR MCAST_READ");
    check(wn_regs_value("ERR_RESP") == 32'h4, "header ERR RESP");
    check(wn_regs_value("ERR_NET_RESET") == 32'h8, "header ERR NET_RESET");
    check(wn_regs_value("ERR_MAP_INVALID") == 32'h10, "header ERR MAP_INVALID");
    check(wn_regs_value("IRQ_EN_ALL") == 32'h1F, "header IRQ_EN bits");
    check(wn_regs_value("IRQ_EN_RESET") == 32'h10, "header IRQ_EN reset");
    check(wn_regs_value("HARVEST_COLUMNS") == 32'h0000_FFFF, "header HARVEST columns");
    check(wn_regs_value("HARVEST_ROWS") == 32'hFFFF_0000, "header HARVEST rows");
    check(wn_regs_value("LOGICAL_X") == 32'h0000_000F, "header LOGICAL X");
    check(wn_regs_value("LOGICAL_Y") == 32'h0000_0F00, "header LOGICAL Y");
    check(wn_regs_value("LOGICAL_NUM_X") == 32'h001F_0000, "header LOGICAL columns");
    check(wn_regs_value("LOGICAL_NUM_Y") == 32'h1F00_0000, "header LOGICAL rows");
    check(wn_regs_value("ERR_INFO_ID") == 32'h0000_FFFF, "header ERR_INFO ID");
    check(wn_regs_value("ERR_INFO_WRITE") == 32'h0001_0000, "header ERR_INFO write");
    check(wn_regs_value("ERR_INFO_RESP") == 32'h000C_0000, "header ERR_INFO resp");
    check(wn_regs_value("QOS_CTRL_REQ_EN") == 32'h1, "header QOS_CTRL request enable");
    check(wn_regs_value("QOS_CTRL_RSP_EN") == 32'h2, "header QOS_CTRL response enable");
    check(wn_regs_value("QOS_CTRL_THRESH") == 32'h0000_0F00, "header QOS_CTRL threshold");
    check(wn_regs_value("QOS_RATE") == 32'h0000_01FF, "header QOS rate");
    check(wn_regs_value("QOS_DEPTH") == 32'h00FF_0000, "header QOS depth");
    check(wn_regs_value("MC_CTRL_ENABLE") == 32'h1, "header MC_CTRL enable");
    check(wn_regs_value("MC_CTRL_RECT") == 32'h2, "header MC_CTRL mode");
    check(wn_regs_value("MC_RECT_X0") == 32'h0000_000F, "header MC_RECT X0");
    check(wn_regs_value("MC_RECT_Y0") == 32'h0000_00F0, "header MC_RECT Y0");
    check(wn_regs_value("MC_RECT_X1") == 32'h0000_0F00, "header MC_RECT X1");
    check(wn_regs_value("MC_RECT_Y1") == 32'h0000_F000, "header MC_RECT Y1");
    check(wn_regs_value("MC_ENTRIES") == 16, "header entry count");
    check(wn_regs_value("MC_MAP_WORDS") == 8, "header map words");
    check(wn_regs_value("NO_SUCH_NAME") == 32'hFFFF_FFFF, "header lookup miss");
  end

  // --------------------------------------------------------------------------
  // Configurations under test
  // --------------------------------------------------------------------------

  function automatic wn_cfg_t make_cfg(input int index);
    wn_cfg_t cfg;
    cfg = WnCfgDefault;
    case (index)
      1: begin
        cfg.num_x          = 3;
        cfg.num_y          = 5;
        cfg.flit_width     = 128;
        cfg.vc_adaptive    = 2;
        cfg.vc_escape      = 2;
        cfg.vc_mcast       = 2;
        cfg.buf_packets    = 8;
        cfg.link_stages    = 2;
        cfg.axi_addr_width = 48;
        cfg.tile_sync      = 1'b1;
      end
      2: begin
        cfg.num_x            = 16;
        cfg.num_y            = 16;
        cfg.flit_width       = 512;
        cfg.vc_mcast         = 0;
        cfg.buf_packets      = 5;
        cfg.link_stages      = 1;
        cfg.local_addr_width = 32;
        cfg.axi_addr_width   = 64;
      end
      default: ;
    endcase
    return cfg;
  endfunction

  localparam int unsigned StrapX[3] = '{5, 2, 15};
  localparam int unsigned StrapY[3] = '{3, 4, 0};

  // Disabled columns and rows: a full torus, lines in both dimensions of the
  // 3x5 array, and lines around the tile of the 16x16 array. The second set
  // of each is an invalid map, two runs or no column left.
  localparam logic [15:0] DisabledX[3] = '{16'h0000, 16'h0002, 16'h0038};
  localparam logic [15:0] DisabledY[3] = '{16'h0000, 16'h0006, 16'h0006};
  localparam logic [15:0] BadX[3] = '{16'h0000, 16'h0000, 16'hFFFF};
  localparam logic [15:0] BadY[3] = '{16'h0005, 16'h0005, 16'h0000};

  // ------------------------------------------------------------------------
  // Harvest map model
  // ------------------------------------------------------------------------

  function automatic bit off_at(input logic [15:0] disabled, input int index, input int size);
    return disabled[(index+size)%size];
  endfunction

  function automatic int enabled_count(input logic [15:0] disabled, input int size);
    int count = 0;
    for (int i = 0; i < size; i++) if (!disabled[i]) count++;
    return count;
  endfunction

  // First enabled index after the disabled run, 0 without one
  function automatic int line_start(input logic [15:0] disabled, input int size);
    for (int i = 0; i < size; i++) begin
      if (!off_at(disabled, i, size) && off_at(disabled, i - 1, size)) return i;
    end
    return 0;
  endfunction

  function automatic bit map_ok(input logic [15:0] disabled, input int size);
    int runs = 0;
    for (int i = 0; i < size; i++) begin
      if (off_at(disabled, i, size) && !off_at(disabled, i - 1, size)) runs++;
    end
    return runs <= 1 && enabled_count(disabled, size) > 0;
  endfunction

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam wn_cfg_t Cfg = make_cfg(c);
    localparam int AddrBits = Cfg.axi_addr_width;
    localparam int NumTiles = Cfg.num_x * Cfg.num_y;

    logic                            rst_n;
    logic                            rst_noc_n;
    apb_req_t                        req;
    apb_resp_t                       resp;
    wn_err_event_t [            1:0] err_event;
    wn_mc_entry_t  [WnMcEntries-1:0] mc_table;
    logic          [            3:0] qos_thresh;
    wn_qos_cfg_t                     qos_req_noc;
    wn_qos_cfg_t                     qos_rsp_noc;
    logic                            irq;
    logic          [           15:0] disabled_x;
    logic          [           15:0] disabled_y;
    wn_harvest_t                     harvest;

    assign harvest = harvest_map(Cfg, disabled_x, disabled_y);

    wn_csr #(
        .Cfg       (Cfg),
        .apb_req_t (apb_req_t),
        .apb_resp_t(apb_resp_t)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .clk_noc_i    (clk_noc),
        .rst_noc_ni   (rst_noc_n),
        .tile_x_i     (WnCoordBits'(StrapX[c])),
        .tile_y_i     (WnCoordBits'(StrapY[c])),
        .harvest_i    (harvest),
        .apb_req_i    (req),
        .apb_resp_o   (resp),
        .err_event_i  (err_event),
        .mc_table_o   (mc_table),
        .qos_thresh_o (qos_thresh),
        .qos_req_noc_o(qos_req_noc),
        .qos_rsp_noc_o(qos_rsp_noc),
        .irq_o        (irq)
    );

    // ------------------------------------------------------------------------
    // Register model
    // ------------------------------------------------------------------------

    logic [31:0] rw_regs     [int];
    logic [ 3:0] m_status;
    logic        m_irq;
    logic [63:0] m_err_addr;
    logic [15:0] m_err_id;
    logic        m_err_write;
    logic [ 1:0] m_err_resp;

    // The address and rectangle functions stay out of line, because the
    // unrolled checks call them thousands of times, and inlined they made
    // the C++ of the build with coverage counters over twice as large
    function automatic bit is_mc_word(input logic [11:0] addr);
      /*verilator no_inline_task*/
      int offset = (int'(addr) - 'h400) % McStride;
      return addr >= 12'h400 && addr < 12'h800 &&
             (offset <= 'h14 || offset >= 'h20) && addr[1:0] == 2'b00;
    endfunction

    function automatic bit is_mapped(input logic [11:0] addr);
      /*verilator no_inline_task*/
      foreach (GlobalRegs[i]) if (addr == GlobalRegs[i]) return 1;
      return is_mc_word(addr);
    endfunction

    function automatic bit is_rw(input logic [11:0] addr);
      /*verilator no_inline_task*/
      return addr inside {RegIrqEn, RegQosCtrl, RegQosReq, RegQosRsp} || is_mc_word(addr);
    endfunction

    // Map of the current straps, and the logical grid of ex by ey tiles
    function automatic bit map_valid();
      return map_ok(disabled_x, Cfg.num_x) && map_ok(disabled_y, Cfg.num_y);
    endfunction

    function automatic int grid_x();
      return enabled_count(disabled_x, Cfg.num_x);
    endfunction

    function automatic int grid_y();
      return enabled_count(disabled_y, Cfg.num_y);
    endfunction

    function automatic logic [31:0] harvest_value();
      logic [15:0] columns = disabled_x & 16'((17'd1 << Cfg.num_x) - 1);
      logic [15:0] rows = disabled_y & 16'((17'd1 << Cfg.num_y) - 1);
      return {rows, columns};
    endfunction

    function automatic logic [31:0] logical_value();
      int x = (int'(StrapX[c]) - line_start(disabled_x, Cfg.num_x) + Cfg.num_x) % Cfg.num_x;
      int y = (int'(StrapY[c]) - line_start(disabled_y, Cfg.num_y) + Cfg.num_y) % Cfg.num_y;
      if (!map_valid()) return '0;
      return (32'(grid_y()) << 24) | (32'(grid_x()) << 16) | (32'(y) << 8) | 32'(x);
    endfunction

    // Bits that hold state; the rest of a mapped word reads as zero
    function automatic logic [31:0] rw_mask(input logic [11:0] addr);
      int           offset = (int'(addr) - 'h400) % McStride;
      logic [ 63:0] addr_mask = (AddrBits == 64) ? '1 : ((64'd1 << AddrBits) - 1);
      logic [255:0] tile_mask = (NumTiles == 256) ? '1 : ((256'd1 << NumTiles) - 1);
      case (addr)
        RegIrqEn: return 32'h0000_001F;
        RegQosCtrl: return 32'h0000_0F03;
        RegQosReq, RegQosRsp: return 32'h00FF_01FF;
        default: ;
      endcase
      case (offset)
        'h00, 'h08: return addr_mask[31:0];
        'h04, 'h0C: return addr_mask[63:32];
        'h10: return 32'h0000_0003;
        'h14: return 32'h0000_FFFF;
        default: return 32'(tile_mask >> (8 * (offset - 'h20)));
      endcase
    endfunction

    function automatic logic [31:0] reset_value(input logic [11:0] addr);
      case (addr)
        RegIrqEn: return 32'h0000_0010;
        RegQosCtrl: return 32'h0000_0800;
        RegQosReq, RegQosRsp: return 32'h0020_0100;
        default: return '0;
      endcase
    endfunction

    function automatic logic [31:0] model_read(input logic [11:0] addr);
      case (addr)
        RegId: return 32'h574E_0100;
        RegCoord: return (32'(StrapY[c]) << 8) | 32'(StrapX[c]);
        RegSize: return (32'(Cfg.num_y) << 8) | 32'(Cfg.num_x);
        RegDateline: return (32'(Cfg.num_y - 1) << 8) | 32'(Cfg.num_x - 1);
        RegConfig: begin
          logic [31:0] value;
          value = (Cfg.flit_width == 128) ? 0 : (Cfg.flit_width == 256) ? 1 : 2;
          value |= 32'(Cfg.vc_adaptive) << 2;
          value |= 32'(Cfg.vc_escape) << 4;
          value |= 32'(Cfg.vc_mcast) << 6;
          value |= 32'(Cfg.buf_packets) << 8;
          value |= 32'(Cfg.link_stages) << 12;
          value |= 32'(Cfg.tile_sync) << 14;
          return value;
        end
        RegHarvest: return harvest_value();
        RegLogical: return logical_value();
        RegErrStatus: return {27'b0, !map_valid(), m_status};
        RegErrAddrLo: return m_err_addr[31:0];
        RegErrAddrHi: return m_err_addr[63:32];
        RegErrInfo: return (32'(m_err_resp) << 18) | (32'(m_err_write) << 16) | 32'(m_err_id);
        default: return is_rw(addr) ? rw_regs[int'(addr)] : 32'h0;
      endcase
    endfunction

    task automatic model_reset();
      rw_regs.delete();
      for (int a = 0; a < 'h1000; a += 4) begin
        if (is_rw(12'(a))) rw_regs[a] = reset_value(12'(a));
      end
      m_status    = '0;
      m_err_addr  = '0;
      m_err_id    = '0;
      m_err_write = 1'b0;
      m_err_resp  = '0;
      m_irq       = 1'b0;
    endtask

    // Cycle model: APB writes and error events at the clock edge
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_reset();
      end else begin
        logic [3:0] clear;
        logic [3:0] kinds;
        clear = '0;
        kinds = '0;
        if (req.psel && req.penable && resp.pready && req.pwrite && is_mapped(req.paddr)) begin
          logic [31:0] bytes;
          for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{req.pstrb[b]}};
          if (is_rw(req.paddr)) begin
            rw_regs[int'(req.paddr)] = ((rw_regs[int'(req.paddr)] & ~bytes) |
                                        (req.pwdata & bytes)) & rw_mask(req.paddr);
          end
          if (req.paddr == RegErrStatus && req.pstrb[0]) clear = req.pwdata[3:0];
        end
        for (int e = 0; e < 2; e++) if (err_event[e].valid) kinds |= err_event[e].kind;
        if ((m_status & ~clear) == '0 && kinds != '0) begin
          int e;
          e           = err_event[0].valid ? 0 : 1;
          m_err_addr  = err_event[e].addr;
          m_err_id    = err_event[e].id;
          m_err_write = err_event[e].write;
          m_err_resp  = err_event[e].resp;
        end
        m_status = (m_status & ~clear) | kinds;
        m_irq    = |({!map_valid(), m_status} & rw_regs[int'(RegIrqEn)][4:0]);
      end
    end

    // A rectangle covers columns X0 to X1 and rows Y0 to Y1 of the logical
    // grid, wrapping past its edge where the first bound is above the second
    function automatic bit in_span(input int value, input int low, input int high);
      /*verilator no_inline_task*/
      return (low <= high) ? (value >= low && value <= high) : (value >= low || value <= high);
    endfunction

    function automatic logic [WnMaxTiles-1:0] model_rect(input logic [31:0] rect);
      /*verilator no_inline_task*/
      logic [WnMaxTiles-1:0] tiles;
      tiles = '0;
      for (int y = 0; y < grid_y(); y++) begin
        for (int x = 0; x < grid_x(); x++) begin
          if (in_span(
                  x, int'(rect[3:0]), int'(rect[11:8])
              ) && in_span(
                  y, int'(rect[7:4]), int'(rect[15:12])
              )) begin
            tiles[8'(y*Cfg.num_x+x)] = 1'b1;
          end
        end
      end
      return tiles;
    endfunction

    // The table hands each entry to the initiator port as its set of tiles
    function automatic wn_mc_entry_t model_entry(input int n);
      wn_mc_entry_t entry;
      int           base = 'h400 + McStride * n;
      entry.enable = rw_regs[base+'h10][0];
      entry.rect   = rw_regs[base+'h10][1];
      entry.base   = {rw_regs[base+'h04], rw_regs[base+'h00]};
      entry.mask   = {rw_regs[base+'h0C], rw_regs[base+'h08]};
      entry.x0     = rw_regs[base+'h14][3:0];
      entry.y0     = rw_regs[base+'h14][7:4];
      entry.x1     = rw_regs[base+'h14][11:8];
      entry.y1     = rw_regs[base+'h14][15:12];
      for (int w = 0; w < 8; w++) entry.map[32*w+:32] = rw_regs[base+'h20+4*w];
      for (int y = 0; y < Cfg.num_y; y++) begin
        for (int x = 0; x < Cfg.num_x; x++) begin
          if (x >= grid_x() || y >= grid_y()) entry.map[8'(y*Cfg.num_x+x)] = 1'b0;
        end
      end
      if (entry.rect) entry.map = model_rect(rw_regs[base+'h14]);
      return entry;
    endfunction

    function automatic wn_qos_cfg_t model_qos(input int enable_bit, input logic [11:0] addr);
      wn_qos_cfg_t qos;
      qos.en    = rw_regs[int'(RegQosCtrl)][enable_bit];
      qos.rate  = rw_regs[int'(addr)][8:0];
      qos.depth = rw_regs[int'(addr)][23:16];
      return qos;
    endfunction

    // ------------------------------------------------------------------------
    // Output checks
    // ------------------------------------------------------------------------

    bit checking = 0;
    int mc_checks = 0;

    always @(negedge clk) begin
      if (checking && rst_n) begin
        automatic bit table_ok = 1;
        for (int n = 0; n < WnMcEntries; n++) if (mc_table[n] !== model_entry(n)) table_ok = 0;
        if (!table_ok || (mc_checks % 64) == 0) begin
          check(table_ok, $sformatf("cfg %0d: mc_table_o differs from the model", c));
        end
        mc_checks++;
        check(irq === m_irq, $sformatf("cfg %0d: irq_o %b, status %h", c, irq, m_status));
        check(qos_thresh === rw_regs[int'(RegQosCtrl)][11:8], $sformatf(
              "cfg %0d: qos_thresh_o %h", c, qos_thresh));
      end
    end

    // Network-domain copies are compared once they have been still for a while
    wn_qos_cfg_t last_req;
    wn_qos_cfg_t last_rsp;
    int          still_cycles = 0;
    bit          noc_reset_seen = 0;

    always @(negedge clk_noc) begin
      if (checking) begin
        wn_qos_cfg_t want_req;
        wn_qos_cfg_t want_rsp;
        if (!rst_noc_n || !rst_n) begin
          want_req = '{en: 1'b0, rate: 9'd256, depth: 8'd32};
          want_rsp = want_req;
        end else begin
          want_req = model_qos(0, RegQosReq);
          want_rsp = model_qos(1, RegQosRsp);
        end
        if (want_req != last_req || want_rsp != last_rsp) still_cycles = 0;
        else if (rst_noc_n) still_cycles++;
        last_req = want_req;
        last_rsp = want_rsp;
        // A reset that falls on this very edge may not have reached the
        // flops yet, so a reset is checked from the next edge on
        if ((!rst_noc_n && noc_reset_seen) || still_cycles >= 3) begin
          check(qos_req_noc === want_req && qos_rsp_noc === want_rsp, $sformatf(
                "cfg %0d: network QoS %h/%h, expected %h/%h",
                c,
                qos_req_noc,
                qos_rsp_noc,
                want_req,
                want_rsp
                ));
        end
        noc_reset_seen = !rst_noc_n;
      end
    end

    // ------------------------------------------------------------------------
    // APB access, starting and ending at a falling edge
    // ------------------------------------------------------------------------

    task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe);
      logic [31:0] expected;
      int          waits = 0;
      expected    = model_read(addr);
      req.psel    = 1'b1;
      req.penable = 1'b0;
      req.pwrite  = write;
      req.paddr   = addr;
      req.pwdata  = data;
      req.pstrb   = write ? strobe : 4'b0;
      req.pprot   = 3'($urandom());
      @(negedge clk);
      req.penable = 1'b1;
      while (!resp.pready) begin
        waits++;
        @(negedge clk);
      end
      check(waits == 0, $sformatf("cfg %0d: %0d wait states at %h", c, waits, addr));
      check(resp.pslverr === !is_mapped(addr), $sformatf(
            "cfg %0d: pslverr %b at %h", c, resp.pslverr, addr));
      if (!write && is_mapped(addr)) begin
        check(resp.prdata === expected, $sformatf(
              "cfg %0d: read %h = %h, expected %h", c, addr, resp.prdata, expected));
      end
      @(negedge clk);
      req.psel    = 1'b0;
      req.penable = 1'b0;
    endtask

    task automatic apb_read(input logic [11:0] addr);
      apb_access(1'b0, addr, 32'h0, 4'h0);
    endtask

    task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe = 4'hF);
      apb_access(1'b1, addr, data, strobe);
    endtask

    task automatic read_all();
      for (int a = 0; a < 'h1000; a += 4) if (is_mapped(12'(a))) apb_read(12'(a));
    endtask

    function automatic logic [11:0] random_addr();
      int pick = $urandom_range(99);
      if (pick < 10) return GlobalRegs[4'($urandom_range(NumGlobal-1))];
      if (pick < 15) return 12'($urandom());
      if (pick < 40)
        return 12'h400 + 12'(McStride * $urandom_range(15)) + 12'(4 * $urandom_range(5));
      return 12'h420 + 12'(McStride * $urandom_range(15)) + 12'(4 * $urandom_range(7));
    endfunction

    function automatic logic [31:0] random_data();
      case ($urandom_range(
          3
      ))
        0: return '0;
        1: return '1;
        default: return $urandom();
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Error events
    // ------------------------------------------------------------------------

    function automatic wn_err_event_t random_event(input logic [3:0] kind);
      wn_err_event_t event_value;
      event_value.valid = 1'b1;
      event_value.kind  = kind;
      event_value.addr  = {$urandom(), $urandom()};
      event_value.id    = 16'($urandom());
      event_value.write = 1'($urandom());
      event_value.resp  = wn_resp_e'($urandom());
      return event_value;
    endfunction

    function automatic logic [3:0] random_kind();
      logic [3:0] kind;
      kind = 4'($urandom());
      return (kind == '0) ? 4'b0001 : kind;
    endfunction

    // One event per port for one cycle, from a falling edge
    task automatic pulse(input bit use0, input logic [3:0] kind0, input bit use1,
                         input logic [3:0] kind1);
      err_event = '0;
      if (use0) err_event[0] = random_event(kind0);
      if (use1) err_event[1] = random_event(kind1);
      @(negedge clk);
      err_event = '0;
    endtask

    bit random_events = 0;

    always @(negedge clk) begin
      if (random_events) begin
        err_event = '0;
        if ($urandom_range(99) < 6) err_event[0] = random_event(random_kind());
        if ($urandom_range(99) < 6) err_event[1] = random_event(random_kind());
      end
    end

    task automatic error_sequence();
      apb_write(RegIrqEn, 32'h5);
      check(!irq, $sformatf("cfg %0d: irq without an error", c));

      // First error captured, later ones only set bits
      pulse(1, 4'b0001, 0, 0);
      apb_read(RegErrStatus);
      apb_read(RegErrAddrLo);
      apb_read(RegErrAddrHi);
      apb_read(RegErrInfo);
      pulse(0, 0, 1, 4'b0100);
      apb_read(RegErrStatus);
      apb_read(RegErrInfo);

      // Partial clear keeps the capture, full clear frees it
      apb_write(RegErrStatus, 32'h1);
      apb_read(RegErrStatus);
      apb_read(RegErrAddrLo);
      apb_write(RegErrStatus, 32'h4, 4'h0);
      apb_read(RegErrStatus);
      apb_write(RegErrStatus, 32'hFFFF_FFF4);
      apb_read(RegErrStatus);

      // Clearing leaves the last capture readable
      apb_read(RegErrAddrLo);
      apb_read(RegErrAddrHi);
      apb_read(RegErrInfo);

      // Both ports in one cycle: the initiator port is captured
      pulse(1, 4'b0010, 1, 4'b1100);
      apb_read(RegErrStatus);
      apb_read(RegErrAddrLo);
      apb_read(RegErrAddrHi);
      apb_read(RegErrInfo);
      apb_write(RegErrStatus, 32'hF);

      // Reorder buffer alone, several kinds in one event
      pulse(0, 0, 1, 4'b1010);
      apb_read(RegErrInfo);
      apb_read(RegErrAddrLo);

      // An event on the edge that clears the last bit is captured
      fork
        apb_write(RegErrStatus, 32'hF);
        begin
          @(negedge clk);
          pulse(1, 4'b1000, 0, 0);
        end
      join
      apb_read(RegErrStatus);
      apb_read(RegErrAddrLo);
      apb_read(RegErrInfo);
      apb_write(RegErrStatus, 32'hF);
      apb_read(RegErrStatus);
    endtask

    // ------------------------------------------------------------------------
    // Multicast sets
    // ------------------------------------------------------------------------

    function automatic logic [WnMaxTiles-1:0] tiles_of(input int columns[$], input int rows[$]);
      logic [WnMaxTiles-1:0] tiles;
      tiles = '0;
      foreach (rows[r]) foreach (columns[k]) tiles[8'(rows[r]*Cfg.num_x+columns[k])] = 1'b1;
      return tiles;
    endfunction

    task automatic check_set(input int n, input logic [WnMaxTiles-1:0] want, input string what);
      @(negedge clk);
      check(mc_table[n].map === want, $sformatf(
            "cfg %0d: %s set %h, expected %h", c, what, mc_table[n].map, want));
    endtask

    // Expected sets are listed tile by tile, apart from the register model
    task automatic set_sequence();
      logic [WnMaxTiles-1:0] map;
      logic [WnMaxTiles-1:0] grid_mask;
      int                    last_x;
      int                    last_y;
      int                    all_rows  [$];
      last_x    = grid_x() - 1;
      last_y    = grid_y() - 1;
      grid_mask = '0;
      for (int y = 0; y < grid_y(); y++) begin
        all_rows.push_back(y);
        for (int x = 0; x < grid_x(); x++) grid_mask[8'(y*Cfg.num_x+x)] = 1'b1;
      end

      // Bitmap: tiles off the logical grid never appear, and the map reads
      // back as written
      map = {8{32'hA5C3_0F69}};
      for (int w = 0; w < 8; w++) apb_write(12'h420 + 12'(4 * w), map[32*w+:32]);
      apb_write(12'h410, 32'h1);
      check_set(0, map & grid_mask, "bitmap");
      for (int w = 0; w < 8; w++) apb_read(12'h420 + 12'(4 * w));

      // Rectangle wrapping in both dimensions: the last column and column 0,
      // the last row and rows 0 and 1
      apb_write(12'h414, {16'h0, 4'd1, 4'd0, 4'(last_y), 4'(last_x)});
      apb_write(12'h410, 32'h3);
      if (grid_y() > 2) check_set(0, tiles_of('{last_x, 0}, '{last_y, 0, 1}), "wrapped rectangle");
      apb_read(12'h420);

      // Rectangle without wrap, clipped at the grid edge
      apb_write(12'h414, {16'h0, 4'd15, 4'd15, 4'(last_y), 4'(last_x)});
      check_set(0, tiles_of('{last_x}, '{last_y}), "clipped rectangle");

      // A first bound past the grid but inside the torus names no column,
      // so the wrapped range holds column 0 alone
      if (grid_x() < Cfg.num_x) begin
        apb_write(12'h414, {16'h0, 4'd15, 4'd0, 4'd0, 4'(grid_x())});
        check_set(0, tiles_of('{0}, all_rows), "rectangle from a bound past the grid");
      end

      // Empty sets: a zero bitmap, and a rectangle beyond the grid
      for (int w = 0; w < 8; w++) apb_write(12'h460 + 12'(4 * w), 32'h0);
      apb_write(12'h450, 32'h1);
      check_set(1, '0, "zero bitmap");
      if (grid_x() < 16) begin
        apb_write(12'h454, {16'h0, 4'd0, 4'd15, 4'd0, 4'(grid_x())});
        apb_write(12'h450, 32'h3);
        check_set(1, '0, "rectangle beyond the grid");
      end
      apb_write(12'h410, 32'h0);
      apb_write(12'h450, 32'h0);
    endtask

    // ------------------------------------------------------------------------
    // Invalid harvest map
    // ------------------------------------------------------------------------

    // The straps change only in reset. The interrupt rises after the reset
    // with its reset enable, and MAP_INVALID ignores clears.
    task automatic invalid_sequence();
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      disabled_x = BadX[c];
      disabled_y = BadY[c];
      repeat (2) @(negedge clk);
      check(!map_valid(), $sformatf("cfg %0d: straps of the invalid map", c));
      rst_n = 1'b1;
      @(negedge clk);
      check(irq === 1'b1, $sformatf("cfg %0d: no interrupt on an invalid map", c));
      read_all();
      apb_write(RegErrStatus, 32'h1F);
      apb_read(RegErrStatus);
      pulse(1, 4'b0001, 0, 0);
      apb_read(RegErrStatus);
      apb_read(RegErrAddrLo);
      apb_write(RegErrStatus, 32'hFFFF_FFFF);
      apb_read(RegErrStatus);
      apb_write(RegIrqEn, 32'h0F);
      @(negedge clk);
      check(irq === 1'b0, $sformatf("cfg %0d: interrupt with MAP_INVALID disabled", c));
      apb_write(RegIrqEn, 32'h10);
      if (grid_x() > 0) set_sequence();
      read_all();

      // Back to the first map for the next run
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      disabled_x = DisabledX[c];
      disabled_y = DisabledY[c];
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      read_all();
    endtask

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------

    initial begin
      req        = '0;
      err_event  = '0;
      rst_n      = 1'b0;
      rst_noc_n  = 1'b0;
      disabled_x = DisabledX[c];
      disabled_y = DisabledY[c];
      model_reset();
      checking = 1;
      repeat (3) @(negedge clk);
      check(!resp.pready, $sformatf("cfg %0d: pready in reset", c));
      rst_noc_n = 1'b1;
      rst_n     = 1'b1;

      // Access in the first cycle after reset, then the reset values
      apb_read(RegId);
      read_all();

      // Every word address, then misaligned ones
      for (int a = 0; a < 'h1000; a += 4) apb_read(12'(a));
      for (int i = 0; i < 64; i++) begin
        automatic logic [11:0] addr = 12'($urandom());
        if (addr[1:0] == 2'b00) addr[0] = 1'b1;
        if ($urandom_range(1)) apb_read(addr);
        else apb_write(addr, $urandom());
      end
      for (int i = 0; i < 200; i++) apb_write(12'($urandom()) & 12'hFFC, $urandom());
      read_all();

      // Random accesses with random strobes, errors arriving meanwhile
      random_events = 1;
      for (int i = 0; i < 3000; i++) begin
        if ($urandom_range(1)) apb_read(random_addr());
        else apb_write(random_addr(), random_data(), 4'($urandom()));
      end
      random_events = 0;
      err_event     = '0;
      @(negedge clk);
      read_all();
      apb_write(RegErrStatus, 32'hF);
      apb_write(RegIrqEn, 32'h0);

      error_sequence();
      set_sequence();

      // Network reset alone, then tile reset alone in mid-access
      apb_write(RegQosCtrl, 32'h0000_0503);
      apb_write(RegQosReq, 32'h0011_0033);
      apb_write(RegQosRsp, 32'h00FE_01FF);
      pulse(0, 0, 1, 4'b0100);
      repeat (10) @(negedge clk);
      rst_noc_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_noc_n = 1'b1;
      repeat (10) @(negedge clk);

      // The capture outlives a network reset
      apb_read(RegErrStatus);
      apb_read(RegErrAddrLo);
      apb_read(RegErrAddrHi);
      apb_read(RegErrInfo);
      apb_write(RegErrStatus, 32'hF);
      pulse(1, 4'b0101, 0, 0);
      fork
        apb_write(RegQosReq, 32'h0000_0000);
        begin
          @(negedge clk);
          #2 rst_n = 1'b0;
          #1;
          check(!resp.pready, $sformatf("cfg %0d: pready in reset", c));
        end
      join
      repeat (3) @(negedge clk);
      check(!resp.pready, $sformatf("cfg %0d: pready in reset", c));
      rst_n = 1'b1;
      read_all();
      repeat (10) @(negedge clk);

      invalid_sequence();

      checking = 0;
      finished++;
    end
  end

  initial begin
    void'($urandom(Seed));
    wait (finished == NumCfgs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
