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
    check(wn_regs_value("IRQ_EN_ALL") == 32'h3F, "header IRQ_EN bits");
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
    check(wn_regs_value("RED_STATUS") == 32'h050, "header offset of RED_STATUS");
    check(wn_regs_value("RED_CAPTURE") == 32'h054, "header offset of RED_CAPTURE");
    check(wn_regs_value("RED_DROPS") == 32'h058, "header offset of RED_DROPS");
    check(wn_regs_value("RED_GROUPS") == 4, "header group count");
    check(wn_regs_value("ERR_RED") == 32'h20, "header ERR RED");
    check(wn_regs_value("RED_ERR_ALL") == 32'h3F, "header RED_STATUS bits");
    check(wn_regs_value("RED_ERR_REFUSED") == 32'h10, "header RED_STATUS REFUSED");
    check(wn_regs_value("RED_CAPTURE_GROUP") == 32'h0000_0003, "header RED_CAPTURE group");
    check(wn_regs_value("RED_CAPTURE_FAULT") == 32'h0000_001C, "header RED_CAPTURE fault");
    check(wn_regs_value("RED_CAPTURE_SEQ") == 32'h0000_FF00, "header RED_CAPTURE seq");
    check(wn_regs_value("RED_CAPTURE_X") == 32'h000F_0000, "header RED_CAPTURE X");
    check(wn_regs_value("RED_CAPTURE_Y") == 32'h00F0_0000, "header RED_CAPTURE Y");
    check(wn_regs_value("RED_CAPTURE_VALID") == 32'h8000_0000, "header RED_CAPTURE valid");
    check(wn_regs_value("RED_CTRL_ENABLE") == 32'h1, "header RED_CTRL enable");
    check(wn_regs_value("RED_CTRL_OP") == 32'h2, "header RED_CTRL op");
    check(wn_regs_value("RED_CTRL_PRIO") == 32'h4, "header RED_CTRL prio");
    check(wn_regs_value("RED_CTRL_MC_INDEX") == 32'hF0, "header RED_CTRL index");
    check(wn_regs_value("RED_CTRL_GEN") == 32'h300, "header RED_CTRL gen");
    check(wn_regs_value("RED_CTRL_ACTIVE") == 32'h1_0000, "header RED_CTRL active");
    check(wn_regs_value("RED_ROOT_X") == 32'h0000_000F, "header RED_ROOT X");
    check(wn_regs_value("RED_ROOT_Y") == 32'h0000_0F00, "header RED_ROOT Y");
    check(wn_regs_value("RED_ROLE_NODE") == 32'h1, "header RED_ROLE node");
    check(wn_regs_value("RED_ROLE_MEMBER") == 32'h2, "header RED_ROLE member");
    check(wn_regs_value("RED_ROLE_ROOT") == 32'h4, "header RED_ROLE root");
    check(wn_regs_value("RED_ROLE_PARENT") == 32'h70, "header RED_ROLE parent");
    check(wn_regs_value("RED_ROLE_INPUTS") == 32'h700, "header RED_ROLE inputs");
    check(wn_regs_value("RED_COUNT_SEQ") == 32'h0000_00FF, "header RED_COUNT seq");
    check(wn_regs_value("RED_COUNT_DONE") == 32'h0000_FF00, "header RED_COUNT done");
    check(wn_regs_value("RED_COUNT_REFUSED") == 32'hFFFF_0000, "header RED_COUNT refused");
    begin
      static string red_names[8] = '{"RED_CTRL", "RED_ROOT", "RED_BASE_LO", "RED_BASE_HI",
                                     "RED_MASK_LO", "RED_MASK_HI", "RED_ROLE", "RED_COUNT"};
      for (int g = 0; g < 4; g++) begin
        for (int w = 0; w < 8; w++) begin
          check(wn_regs_mc(red_names[w], g, 0) == 32'('h080 + 'h20 * g + 4 * w), $sformatf(
                "header offset of %s(%0d)", red_names[w], g));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference of the reduction tree (interface specification, section 14.4)
  // --------------------------------------------------------------------------

  // Written apart from the RTL: every tile gets its parent by the half and
  // branch rules, the nodes are the tiles on the path from some member to the
  // root, and a node's inputs are its own contribution and its node children.
  typedef struct packed {
    logic [2:0] inputs;
    logic       pad1;
    logic [2:0] parent;
    logic       pad0;
    logic       is_root;
    logic       member;
    logic       node;
  } ref_role_t;

  function automatic ref_role_t ref_role(input logic [WnMaxTiles-1:0] set, input int num_x,
                                         input int ex, input int ey, input bit line_x,
                                         input bit line_y, input int rx, input int ry,
                                         input int tx, input int ty);
    /*verilator no_inline_task*/
    bit        half_b   [16];
    int        side     [16];  // 0 trunk, 1 east, 2 west
    int        par_x    [16] [16];
    int        par_y    [16] [16];
    int        par_port [16] [16];
    bit        node     [16] [16];
    ref_role_t role;
    for (int i = 0; i < 16; i++) begin
      half_b[i] = 0;
      side[i]   = 2;
    end
    // Half B: the rows before the root in a line, the floor(ey/2) rows south
    // of it in a ring. East: the columns after the root in a line, the
    // floor(ex/2) columns east of it in a ring.
    if (line_y) for (int r = 0; r < ry; r++) half_b[r] = 1;
    else for (int k = 1; k <= ey / 2; k++) half_b[(ry-k+ey)%ey] = 1;
    if (line_x) for (int c = 0; c < ex; c++) side[c] = (c > rx) ? 1 : 2;
    else for (int k = 1; k <= ex / 2; k++) side[(rx+k)%ex] = 1;
    side[rx] = 0;
    for (int y = 0; y < ey; y++) begin
      for (int x = 0; x < ex; x++) begin
        node[x][y] = 0;
        par_x[x][y] = x;
        par_y[x][y] = y;
        par_port[x][y] = 0;
        if (x == rx && y == ry) continue;
        if (x == rx) begin
          if (!half_b[y]) begin
            par_y[x][y] = (y - 1 + ey) % ey;
            par_port[x][y] = 4;  // south
          end else begin
            par_y[x][y] = (y + 1) % ey;
            par_port[x][y] = 3;  // north
          end
        end else if (side[x] == 1) begin
          par_x[x][y] = (x - 1 + ex) % ex;
          par_port[x][y] = 2;  // west
        end else begin
          par_x[x][y] = (x + 1) % ex;
          par_port[x][y] = 1;  // east
        end
      end
    end
    node[rx][ry] = 1;
    for (int y = 0; y < ey; y++) begin
      for (int x = 0; x < ex; x++) begin
        if (set[y*num_x+x]) begin
          int cx = x;
          int cy = y;
          for (int step = 0; step < 40; step++) begin
            int nx;
            node[cx][cy] = 1;
            if (cx == rx && cy == ry) break;
            nx = par_x[cx][cy];
            cy = par_y[cx][cy];
            cx = nx;
          end
        end
      end
    end
    role = '0;
    role.member = set[ty*num_x+tx];
    role.node = node[tx][ty];
    role.is_root = (tx == rx && ty == ry);
    if (role.node) begin
      role.parent = 3'(par_port[tx][ty]);
      role.inputs = 3'(role.member);
      for (int y = 0; y < ey; y++) begin
        for (int x = 0; x < ex; x++) begin
          if (node[x][y] && !(x == rx && y == ry) && par_x[x][y] == tx && par_y[x][y] == ty)
            role.inputs = role.inputs + 3'd1;
        end
      end
    end
    return role;
  endfunction

  // Logical set to physical, logical index l at physical (start + l) mod size
  function automatic logic [WnMaxTiles-1:0] ref_phys(input logic [WnMaxTiles-1:0] set,
                                                     input int num_x, input int num_y,
                                                     input logic [15:0] dx, input logic [15:0] dy);
    /*verilator no_inline_task*/
    logic [WnMaxTiles-1:0] phys;
    int sx = line_start(dx, num_x);
    int sy = line_start(dy, num_y);
    phys = '0;
    for (int y = 0; y < enabled_count(dy, num_y); y++) begin
      for (int x = 0; x < enabled_count(dx, num_x); x++) begin
        if (set[y*num_x+x]) phys[((sy+y)%num_y)*num_x+(sx+x)%num_x] = 1'b1;
      end
    end
    return phys;
  endfunction

  // --------------------------------------------------------------------------
  // Role unit against the reference, every tile of several groups
  // --------------------------------------------------------------------------

  function automatic wn_cfg_t role_cfg(input int index);
    wn_cfg_t cfg;
    cfg = WnCfgDefault;
    if (index == 1) begin
      cfg.num_x = 1;
      cfg.num_y = 7;
    end
    if (index == 2) begin
      cfg.num_x = 3;
      cfg.num_y = 5;
    end
    return cfg;
  endfunction

  int role_finished = 0;

  for (genvar r = 0; r < 3; r++) begin : g_role
    localparam wn_cfg_t RCfg = role_cfg(r);
    localparam int RNumX = RCfg.num_x;
    localparam int RNumY = RCfg.num_y;

    logic                             rst_n;
    logic                             take;
    logic                             load;
    logic        [  WnMaxTiles-1:0]   set;
    logic        [ WnCoordBits-1:0]   root_x;
    logic        [ WnCoordBits-1:0]   root_y;
    logic        [ WnCoordBits-1:0]   self_x;
    logic        [ WnCoordBits-1:0]   self_y;
    logic        [            15:0]   dx;
    logic        [            15:0]   dy;
    wn_harvest_t                      harvest;
    logic                             on_tree;
    logic                             member;
    logic                             is_root;
    wn_port_e                         parent;
    logic        [WnRedInputBits-1:0] inputs;
    logic        [ WnCoordBits-1:0]   taken_x;
    logic        [ WnCoordBits-1:0]   taken_y;
    logic        [  WnMaxTiles-1:0]   phys;
    wn_red_group_t                    role;

    assign harvest = harvest_map(RCfg, dx, dy);

    wn_red_role #(
        .Cfg(RCfg)
    ) u_role (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .take_i   (take),
        .set_i    (set),
        .root_x_i (root_x),
        .root_y_i (root_y),
        .load_i   (load),
        .harvest_i(harvest),
        .self_x_i (self_x),
        .self_y_i (self_y),
        .role_o   (role)
    );

    assign on_tree = role.on_tree;
    assign member  = role.member;
    assign is_root = role.is_root;
    assign parent  = role.parent;
    assign inputs  = role.inputs;
    assign taken_x = role.root_x;
    assign taken_y = role.root_y;
    assign phys    = role.set;

    function automatic logic [WnMaxTiles-1:0] tiles(input int xs[$], input int ys[$]);
      logic [WnMaxTiles-1:0] t = '0;
      foreach (xs[i]) t[ys[i]*RNumX+xs[i]] = 1'b1;
      return t;
    endfunction

    // Every logical tile of the grid; the set is cut to the grid first.
    // Counts of nodes, members and inputs are returned for spot checks.
    task automatic run_group(input logic [WnMaxTiles-1:0] group_set, input int rx, input int ry,
                             input string name, output int nodes, output int total_inputs);
      int ex = enabled_count(dx, RNumX);
      int ey = enabled_count(dy, RNumY);
      logic [WnMaxTiles-1:0] cut = '0;
      for (int y = 0; y < ey; y++) for (int x = 0; x < ex; x++) cut[y*RNumX+x] = group_set[y*RNumX+x];
      nodes = 0;
      total_inputs = 0;
      @(negedge clk);
      set    = cut;
      root_x = 4'(rx);
      root_y = 4'(ry);
      take   = 1'b1;
      @(negedge clk);
      take = 1'b0;
      set  = '1;
      for (int y = 0; y < ey; y++) begin
        for (int x = 0; x < ex; x++) begin
          ref_role_t want;
          ref_role_t seen;
          want   = ref_role(cut, RNumX, ex, ey, dx != 0, dy != 0, rx, ry, x, y);
          self_x = 4'(x);
          self_y = 4'(y);
          load   = 1'b1;
          @(negedge clk);
          load = 1'b0;
          seen = '0;
          seen.node = on_tree;
          seen.member = member;
          seen.is_root = is_root;
          seen.parent = parent;
          seen.inputs = inputs;
          check(seen == want, $sformatf("role %0dx%0d %s tile (%0d, %0d): %h, expected %h",
                                        RNumX, RNumY, name, x, y, seen, want));
          if (want.node) nodes++;
          total_inputs += int'(want.inputs);
        end
      end
      check(phys == ref_phys(cut, RNumX, RNumY, dx, dy) && taken_x == 4'(rx) && taken_y == 4'(ry) &&
            !role.enable && role.gen == '0 && role.op == WnRedOpInt && !role.qos_high,
            $sformatf("role %0dx%0d %s physical set %h", RNumX, RNumY, name, phys));
    endtask

    // Role of one tile of the last group, against values worked by hand
    task automatic spot(input int x, input int y, input bit node, input bit is_member,
                        input bit root, input int port, input int count);
      self_x = 4'(x);
      self_y = 4'(y);
      load   = 1'b1;
      @(negedge clk);
      load = 1'b0;
      check(on_tree == node && member == is_member && is_root == root && parent == wn_port_e'(port)
            && inputs == 3'(count), $sformatf(
            "role %0dx%0d tile (%0d, %0d) by hand: %b%b%b %0d %0d", RNumX, RNumY, x, y, on_tree,
            member, is_root, parent, inputs));
    endtask

    initial begin
      int nodes;
      int total;
      automatic logic [WnMaxTiles-1:0] all = '1;
      rst_n = 1'b0;
      take  = 1'b0;
      load  = 1'b0;
      set   = '0;
      root_x = '0;
      root_y = '0;
      self_x = '0;
      self_y = '0;
      dx    = '0;
      dy    = '0;
      repeat (2) @(negedge clk);
      check(on_tree === 1'b0 && phys === '0, $sformatf("role %0d: reset values", r));
      rst_n = 1'b1;
      if (r == 0) begin
        // Broadcast from (0, 0): every tile is a node, and the inputs add
        // up to the tiles plus the links of the tree
        run_group(all, 0, 0, "broadcast root (0,0)", nodes, total);
        check(nodes == 64 && total == 64 + 63, $sformatf("broadcast counts %0d %0d", nodes, total));
        spot(0, 0, 1, 1, 1, 0, 5);  // root: own, both trunk halves, both half-rows
        spot(0, 1, 1, 1, 0, 4, 4);  // half A trunk: parent south
        spot(0, 4, 1, 1, 0, 3, 3);  // last row of half B: parent north, no trunk beyond
        spot(4, 0, 1, 1, 0, 2, 1);  // far end of the east half-row
        spot(5, 0, 1, 1, 0, 1, 1);  // far end of the west half-row: parent east
        spot(6, 0, 1, 1, 0, 1, 2);  // west half-row: own and (5, 0)
        run_group(all, 3, 5, "broadcast root (3,5)", nodes, total);
        check(nodes == 64 && total == 127, "broadcast (3,5) counts");
        run_group(tiles('{6, 7, 0, 1, 6, 7, 0, 1, 6, 7, 0, 1}, '{2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4}),
                  7, 3, "wrapped rectangle", nodes, total);
        // Sparse: pass-through tiles carry one input and hold no member
        run_group(tiles('{1, 6, 3, 7, 4}, '{1, 2, 6, 7, 0}), 3, 6, "sparse bitmap", nodes, total);
        check(nodes > 5, "sparse bitmap has pass-through tiles");
        spot(3, 7, 1, 0, 0, 4, 2);  // pass-through trunk tile: (7,7) east, (3,0) beyond
        spot(5, 2, 1, 0, 0, 2, 1);  // pass-through on the east half-row towards (6,2)
        spot(0, 0, 0, 0, 0, 0, 0);  // off the tree
        run_group(tiles('{2}, '{2}), 2, 2, "root alone", nodes, total);
        check(nodes == 1 && total == 1, "a root alone has one input");
        // Harvested die, column 2 and row 5 disabled: lines of 7
        dx = 16'h0004;
        dy = 16'h0020;
        run_group(all, 0, 0, "harvested broadcast root (0,0)", nodes, total);
        check(nodes == 49 && total == 49 + 48, "harvested broadcast counts");
        spot(0, 0, 1, 1, 1, 0, 3);  // a line root at the start: own, half A, east
        spot(6, 0, 1, 1, 0, 2, 1);  // end of the line row
        spot(0, 6, 1, 1, 0, 4, 2);  // end of the trunk: own and its east half-row
        run_group(all, 3, 3, "harvested broadcast root (3,3)", nodes, total);
        run_group(tiles('{0, 6, 2, 5, 1}, '{0, 6, 5, 1, 3}), 2, 5, "harvested sparse", nodes, total);
        run_group(tiles('{6, 0, 6, 0}, '{0, 0, 6, 6}), 6, 6, "harvested corners", nodes, total);
      end else if (r == 1) begin
        run_group(all, 0, 3, "ring broadcast root (0,3)", nodes, total);
        check(nodes == 7 && total == 13, "1x7 broadcast counts");
        run_group(tiles('{0, 0}, '{0, 5}), 0, 5, "ring sparse", nodes, total);
        run_group(tiles('{0, 0}, '{1, 2}), 0, 6, "ring pass-through", nodes, total);
        dy = 16'h0001;
        run_group(all, 0, 2, "line broadcast root (0,2)", nodes, total);
        check(nodes == 6 && total == 11, "1x7 line broadcast counts");
      end else begin
        run_group(all, 1, 2, "broadcast root (1,2)", nodes, total);
        check(nodes == 15 && total == 29, "3x5 broadcast counts");
        run_group(all, 0, 0, "broadcast root (0,0)", nodes, total);
        run_group(tiles('{0, 2, 1}, '{0, 4, 1}), 2, 4, "sparse bitmap", nodes, total);
        dx = 16'h0002;
        dy = 16'h0010;
        run_group(all, 1, 1, "harvested broadcast", nodes, total);
        run_group(tiles('{0, 1}, '{3, 0}), 0, 3, "harvested sparse", nodes, total);
      end
      role_finished++;
    end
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
    wn_red_group_t  [WnRedGroups-1:0] red_group_noc;
    wn_red_window_t [WnRedGroups-1:0] red_window;
    logic [WnRedGroups-1:0][WnRedGenBits:0] red_state;
    logic [WnRedGroups-1:0][WnRedGenBits:0] red_state_q1;
    logic [WnRedGroups-1:0][WnRedGenBits:0] red_state_q2;
    logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq;
    logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_done;
    wn_red_event_t                   red_event;
    wn_red_event_t                   red_port_event;
    logic          [           15:0] red_drops;
    bit                              state_force = 0;
    logic [WnRedGroups-1:0][WnRedGenBits:0] state_forced;

    assign harvest = harvest_map(Cfg, disabled_x, disabled_y);

    // The network half's view of the enable and generation, brought back to
    // the tile clock through two flops, unless a test drives it
    always @(posedge clk) begin
      for (int g = 0; g < WnRedGroups; g++) begin
        red_state_q1[g] <= {red_group_noc[g].enable, red_group_noc[g].gen};
      end
      red_state_q2 <= red_state_q1;
    end
    assign red_state = state_force ? state_forced : red_state_q2;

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
        .red_group_noc_o(red_group_noc),
        .red_window_o (red_window),
        .red_state_i  (red_state),
        .red_seq_i    (red_seq),
        .red_done_i   (red_done),
        .red_event_i  (red_event),
        .red_drops_i  (red_drops),
        .red_port_event_i(red_port_event),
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

    // Reduction registers: the three at 0x050 and the groups at 0x080
    function automatic bit is_red(input logic [11:0] addr);
      /*verilator no_inline_task*/
      return addr[1:0] == 2'b00 && (addr inside {12'h050, 12'h054, 12'h058} ||
                                    (addr >= 12'h080 && addr < 12'h100));
    endfunction

    function automatic bit is_mapped(input logic [11:0] addr);
      /*verilator no_inline_task*/
      foreach (GlobalRegs[i]) if (addr == GlobalRegs[i]) return 1;
      return is_mc_word(addr) || is_red(addr);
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
        RegIrqEn: return 32'h0000_003F;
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

    // ------------------------------------------------------------------------
    // Reduction model
    // ------------------------------------------------------------------------

    // Group registers, generation, taken set and role: network reset alone
    bit          m_red_en      [WnRedGroups];
    logic [ 2:0] m_red_ctrl    [WnRedGroups];  // prio, op, enable
    logic [ 3:0] m_red_mc      [WnRedGroups];
    logic [ 1:0] m_red_gen     [WnRedGroups];
    logic [31:0] m_red_root    [WnRedGroups];
    logic [63:0] m_red_base    [WnRedGroups];
    logic [63:0] m_red_mask    [WnRedGroups];
    logic [ 3:0] m_taken_x     [WnRedGroups];
    logic [ 3:0] m_taken_y     [WnRedGroups];
    ref_role_t   m_role        [WnRedGroups];
    bit          m_role_known  [WnRedGroups];
    logic [WnMaxTiles-1:0] m_phys[WnRedGroups];
    bit          m_match_q     [WnRedGroups];
    bit          m_active      [WnRedGroups];
    time         m_enable_time [WnRedGroups];
    logic [ 1:0] m_red_sync;
    int          m_takes = 0;
    // Faults and refused counts: tile reset
    logic [ 5:0] m_red_status;
    logic [31:0] m_red_capture;
    logic [15:0] m_refused     [WnRedGroups];

    function automatic logic [63:0] addr_bits();
      return (AddrBits == 64) ? '1 : ((64'd1 << AddrBits) - 1);
    endfunction

    function automatic int own_x();
      return (int'(StrapX[c]) - line_start(disabled_x, Cfg.num_x) + Cfg.num_x) % Cfg.num_x;
    endfunction

    function automatic int own_y();
      return (int'(StrapY[c]) - line_start(disabled_y, Cfg.num_y) + Cfg.num_y) % Cfg.num_y;
    endfunction

    // Logical position as the capture reports it, of a physical index
    function automatic logic [3:0] pos_of(input logic [3:0] index, input logic [15:0] disabled,
                                          input int size);
      int p = int'(index) - line_start(disabled, size);
      if (p < 0) p += size;
      return 4'(p);
    endfunction

    function automatic bit role_unknown(input logic [11:0] addr);
      int g = (int'(addr) - 'h80) / 'h20;
      return addr >= 12'h080 && addr < 12'h100 && addr[4:2] == 3'd6 && m_red_en[g] &&
          !m_role_known[g];
    endfunction

    task automatic red_group_reset();
      for (int g = 0; g < WnRedGroups; g++) begin
        m_red_en[g]   = 0;
        m_red_ctrl[g] = '0;
        m_red_mc[g]   = '0;
        m_red_gen[g]  = '0;
        m_red_root[g] = '0;
        m_red_base[g] = '0;
        m_red_mask[g] = '0;
        m_taken_x[g]  = '0;
        m_taken_y[g]  = '0;
        m_role[g]     = '0;
        m_role_known[g] = 1;
        m_phys[g]     = '0;
        m_match_q[g]  = 0;
        m_active[g]   = 0;
      end
    endtask

    function automatic logic [31:0] red_read(input logic [11:0] addr);
      int g = (int'(addr) - 'h80) / 'h20;
      if (addr == 12'h050) return 32'(m_red_status);
      if (addr == 12'h054) return m_red_capture;
      if (addr == 12'h058) return 32'(red_drops);
      case (addr[4:2])
        3'd0: return (32'(m_active[g]) << 16) | (32'(m_red_gen[g]) << 8) |
                     (32'(m_red_mc[g]) << 4) | 32'(m_red_ctrl[g]);
        3'd1: return m_red_root[g];
        3'd2: return m_red_base[g][31:0];
        3'd3: return m_red_base[g][63:32];
        3'd4: return m_red_mask[g][31:0];
        3'd5: return m_red_mask[g][63:32];
        3'd6: return m_red_en[g] ? 32'(m_role[g]) : '0;
        default: return {m_refused[g], red_done[g], red_seq[g]};
      endcase
    endfunction

    // Group registers at the clock edge, held while the network reset,
    // brought to the tile clock, is low
    always @(posedge clk or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        m_red_sync = '0;
        red_group_reset();
      end else begin
        bit live;
        live       = m_red_sync[1];
        m_red_sync = {m_red_sync[0], 1'b1};
        if (live) begin
          bit match[WnRedGroups];
          bit en_next[WnRedGroups];
          for (int g = 0; g < WnRedGroups; g++) begin
            match[g]   = m_red_en[g] && red_state[g] == {1'b1, m_red_gen[g]};
            en_next[g] = m_red_en[g];
          end
          if (req.psel && req.penable && resp.pready && req.pwrite && req.paddr >= 12'h080 &&
              req.paddr < 12'h100 && req.paddr[1:0] == 2'b00) begin
            automatic int g = (int'(req.paddr) - 'h80) / 'h20;
            logic [31:0] bytes;
            logic [31:0] old;
            logic [31:0] word;
            for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{req.pstrb[b]}};
            old  = red_read(req.paddr);
            word = (old & ~bytes) | (req.pwdata & bytes);
            case (req.paddr[4:2])
              3'd0: begin
                if (word[0] && !m_red_en[g]) begin
                  automatic int ex = grid_x();
                  automatic int ey = grid_y();
                  logic [WnMaxTiles-1:0] lset;
                  lset           = model_entry(int'(word[7:4])).map;
                  m_taken_x[g]   = m_red_root[g][3:0];
                  m_taken_y[g]   = m_red_root[g][11:8];
                  m_role[g]      = ref_role(lset, Cfg.num_x, ex, ey, ex != Cfg.num_x,
                                            ey != Cfg.num_y, int'(m_taken_x[g]),
                                            int'(m_taken_y[g]), own_x(), own_y());
                  m_phys[g]      = ref_phys(lset, Cfg.num_x, Cfg.num_y, disabled_x, disabled_y);
                  m_enable_time[g] = $time;
                  // A root off the grid is not a group the rules define
                  m_role_known[g] = int'(m_taken_x[g]) < ex && int'(m_taken_y[g]) < ey;
                  m_takes++;
                end
                if (!word[0] && m_red_en[g]) m_red_gen[g] = m_red_gen[g] + 2'd1;
                m_red_en[g]   = word[0];
                en_next[g]    = word[0];
                m_red_ctrl[g] = word[2:0];
                m_red_mc[g]   = word[7:4];
              end
              3'd1: m_red_root[g] = word & 32'h0000_0F0F;
              3'd2: m_red_base[g][31:0] = word & addr_bits()[31:0];
              3'd3: m_red_base[g][63:32] = word & addr_bits()[63:32];
              3'd4: m_red_mask[g][31:0] = word & addr_bits()[31:0];
              3'd5: m_red_mask[g][63:32] = word & addr_bits()[63:32];
              default: ;
            endcase
          end
          for (int g = 0; g < WnRedGroups; g++) begin
            m_active[g]  = match[g] && m_match_q[g] && en_next[g];
            m_match_q[g] = match[g] && en_next[g];
          end
        end
      end
    end

    // Faults of one edge, from the tile reset's model block
    task automatic red_model_step();
      logic [5:0] clear;
      logic [5:0] kinds;
      wn_red_event_t first;
      clear = '0;
      kinds = '0;
      if (req.psel && req.penable && resp.pready && req.pwrite && req.paddr == 12'h050 &&
          req.pstrb[0])
        clear = req.pwdata[5:0];
      if (red_event.valid) kinds |= red_event.kind;
      if (red_port_event.valid) kinds |= red_port_event.kind;
      first = (red_port_event.valid && red_port_event.kind != '0) ? red_port_event : red_event;
      if ((m_red_status & ~clear) == '0 && kinds != '0) begin
        int fault = 0;
        while (!first.kind[fault]) fault++;
        m_red_capture = {1'b1, 7'b0, pos_of(first.src_y, disabled_y, Cfg.num_y),
                         pos_of(first.src_x, disabled_x, Cfg.num_x), first.seq, 3'b0,
                         3'(fault), first.group};
      end
      m_red_status = (m_red_status & ~clear) | kinds;
      if (red_port_event.valid && red_port_event.kind[4])
        m_refused[red_port_event.group] = m_refused[red_port_event.group] + 16'd1;
    endtask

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
        RegErrStatus: return {26'b0, m_red_status != '0, !map_valid(), m_status};
        RegErrAddrLo: return m_err_addr[31:0];
        RegErrAddrHi: return m_err_addr[63:32];
        RegErrInfo: return (32'(m_err_resp) << 18) | (32'(m_err_write) << 16) | 32'(m_err_id);
        default: begin
          if (is_red(addr)) return red_read(addr);
          return is_rw(addr) ? rw_regs[int'(addr)] : 32'h0;
        end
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
      m_red_status  = '0;
      m_red_capture = '0;
      for (int g = 0; g < WnRedGroups; g++) m_refused[g] = '0;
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
        red_model_step();
        if ((m_status & ~clear) == '0 && kinds != '0) begin
          int e;
          e           = err_event[0].valid ? 0 : 1;
          m_err_addr  = err_event[e].addr;
          m_err_id    = err_event[e].id;
          m_err_write = err_event[e].write;
          m_err_resp  = err_event[e].resp;
        end
        m_status = (m_status & ~clear) | kinds;
        m_irq    = |({m_red_status != '0, !map_valid(), m_status} & rw_regs[int'(RegIrqEn)][5:0]);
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

    // Group settings in the network domain, compared once the model has been
    // still for a while, and the role checked on every rising enable
    function automatic wn_red_group_t model_group(input int g);
      wn_red_group_t want;
      want          = '0;
      want.enable   = m_red_en[g];
      want.gen      = m_red_gen[g];
      want.op       = wn_red_op_e'(m_red_ctrl[g][1]);
      want.qos_high = m_red_ctrl[g][2];
      want.root_x   = m_taken_x[g];
      want.root_y   = m_taken_y[g];
      want.on_tree  = m_role[g].node;
      want.member   = m_role[g].member;
      want.is_root  = m_role[g].is_root;
      want.parent   = wn_port_e'(m_role[g].parent);
      want.inputs   = m_role[g].inputs;
      want.set      = m_phys[g];
      return want;
    endfunction

    function automatic wn_red_group_t role_masked(input wn_red_group_t value, input int g);
      wn_red_group_t result = value;
      if (!m_role_known[g]) begin
        result.on_tree = 0;
        result.member  = 0;
        result.is_root = 0;
        result.parent  = WnPortLocal;
        result.inputs  = '0;
      end
      return result;
    endfunction

    wn_red_group_t last_group [WnRedGroups];
    int            group_still[WnRedGroups];
    bit            noc_enable_seen[WnRedGroups];
    int            group_checks = 0;
    int            rise_checks = 0;
    bit            group_reset_seen = 0;

    // The flag is this block's own, so that the order of the two checkers on
    // one edge does not matter
    always @(negedge clk_noc) begin
      if (checking) begin
        for (int g = 0; g < WnRedGroups; g++) begin
          wn_red_group_t want;
          want = rst_noc_n ? model_group(g) : '0;
          if (want != last_group[g]) group_still[g] = 0;
          else if (rst_noc_n) group_still[g]++;
          last_group[g] = want;
          if (group_still[g] >= 7 || (!rst_noc_n && group_reset_seen)) begin
            check(role_masked(red_group_noc[g], g) === role_masked(want, g), $sformatf(
                  "cfg %0d: network group %0d %h, expected %h", c, g, red_group_noc[g], want));
            group_checks++;
          end
          if (red_group_noc[g].enable && !noc_enable_seen[g] && rst_noc_n) begin
            check(role_masked(red_group_noc[g], g) === role_masked(model_group(g), g), $sformatf(
                  "cfg %0d: group %0d enabled in the network domain with role %h, expected %h",
                  c, g, red_group_noc[g], model_group(g)));
            check($time - m_enable_time[g] >= 27, $sformatf(
                  "cfg %0d: group %0d enable reached the network domain %0t after the write",
                  c, g, $time - m_enable_time[g]));
            rise_checks++;
          end
          noc_enable_seen[g] = red_group_noc[g].enable;
        end
        group_reset_seen = !rst_noc_n;
      end
    end

    // The window that the initiator port sees follows the registers at once
    always @(negedge clk) begin
      if (checking && rst_noc_n) begin
        for (int g = 0; g < WnRedGroups; g++) begin
          check(red_window[g].enable === m_red_en[g] && red_window[g].active === m_active[g] &&
                red_window[g].gen === m_red_gen[g] && red_window[g].base === m_red_base[g] &&
                red_window[g].mask === m_red_mask[g], $sformatf(
                "cfg %0d: window %0d %h", c, g, red_window[g]));
        end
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
      if (!write && is_mapped(addr) && !role_unknown(addr)) begin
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
      if (pick < 22) return 12'h080 + 12'(4 * $urandom_range(31));
      if (pick < 25) return 12'h050 + 12'(4 * $urandom_range(2));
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

    function automatic wn_red_event_t random_red_event(input logic [5:0] kind);
      wn_red_event_t event_value;
      event_value.valid = 1'b1;
      event_value.kind  = kind;
      event_value.group = 2'($urandom());
      event_value.seq   = 8'($urandom());
      event_value.src_x = 4'($urandom_range(Cfg.num_x - 1));
      event_value.src_y = 4'($urandom_range(Cfg.num_y - 1));
      return event_value;
    endfunction

    function automatic logic [5:0] random_red_kind();
      logic [5:0] kind;
      kind = 6'($urandom());
      return (kind == '0) ? 6'b010000 : kind;
    endfunction

    // One reduction fault from the network domain, the initiator port or both
    task automatic red_pulse(input bit use_net, input logic [5:0] net_kind, input bit use_port,
                             input logic [5:0] port_kind);
      red_event      = '0;
      red_port_event = '0;
      if (use_net) red_event = random_red_event(net_kind);
      if (use_port) red_port_event = random_red_event(port_kind);
      @(negedge clk);
      red_event      = '0;
      red_port_event = '0;
    endtask

    bit random_events = 0;

    always @(negedge clk) begin
      if (random_events) begin
        err_event = '0;
        if ($urandom_range(99) < 6) err_event[0] = random_event(random_kind());
        if ($urandom_range(99) < 6) err_event[1] = random_event(random_kind());
        red_event      = '0;
        red_port_event = '0;
        if ($urandom_range(99) < 4) red_event = random_red_event(random_red_kind());
        if ($urandom_range(99) < 4) red_port_event = random_red_event(random_red_kind());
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
    // Reduction groups
    // ------------------------------------------------------------------------

    function automatic logic [11:0] red_reg(input int g, input int w);
      return 12'h080 + 12'('h20 * g + 4 * w);
    endfunction

    task automatic read_group(input int g);
      for (int w = 0; w < 8; w++) apb_read(red_reg(g, w));
    endtask

    task automatic wait_active(input int g, input bit want);
      int cycles = 0;
      while (m_active[g] != want && cycles < 40) begin
        @(negedge clk);
        cycles++;
      end
      check(m_active[g] == want && red_window[g].active === want, $sformatf(
            "cfg %0d: group %0d ACTIVE %b after %0d cycles", c, g, m_active[g], cycles));
      // Within 8 network cycles and 8 tile cycles of the write
      if (want) check(cycles <= 14, $sformatf("cfg %0d: ACTIVE took %0d cycles", c, cycles));
    endtask

    task automatic red_sequence();
      int ox = own_x();
      int oy = own_y();
      int last_x = grid_x() - 1;
      int last_y = grid_y() - 1;
      int takes;
      logic [1:0] gen;
      // Entry 2 broadcast, entry 3 a rectangle, entry 4 a sparse bitmap
      // that leaves this tile out, entry 5 empty
      for (int w = 0; w < 8; w++) apb_write(12'h4A0 + 12'(4 * w), 32'hFFFF_FFFF);
      apb_write(12'h490, 32'h1);
      apb_write(12'h4D4, {16'h0, 4'(last_y), 4'(last_x), 4'(oy), 4'(ox)});
      apb_write(12'h4D0, 32'h3);
      for (int w = 0; w < 8; w++) apb_write(12'h520 + 12'(4 * w), 32'h0);
      apb_write(12'h520, 32'h0000_0001);
      apb_write(12'h520 + 12'(4 * ((last_y * Cfg.num_x + last_x) / 32)),
                32'h1 << ((last_y * Cfg.num_x + last_x) % 32));
      apb_write(12'h510, 32'h1);
      for (int w = 0; w < 8; w++) apb_write(12'h560 + 12'(4 * w), 32'h0);

      // Group 0: this tile is the root of a broadcast
      apb_write(red_reg(0, 1), {20'h0, 4'(oy), 4'h0, 4'(ox)});
      apb_write(red_reg(0, 2), 32'h1234_5000);
      apb_write(red_reg(0, 3), 32'hFFFF_FFFF);
      apb_write(red_reg(0, 4), 32'hFFFF_F000);
      apb_write(red_reg(0, 5), 32'hFFFF_FFFF);
      takes = m_takes;
      apb_write(red_reg(0, 0), 32'h0000_0027);
      check(m_takes == takes + 1, $sformatf("cfg %0d: group 0 enable not taken", c));
      // The role reads at once, never stale, and ACTIVE follows
      apb_read(red_reg(0, 6));
      check(m_role[0].node && m_role[0].is_root && m_role[0].member,
            $sformatf("cfg %0d: the root's role %h", c, m_role[0]));
      apb_read(red_reg(0, 0));
      wait_active(0, 1);
      read_group(0);

      // Group 1: a rectangle rooted at the far corner, group 2 a sparse set
      // through which this tile may pass, group 3 an empty set
      apb_write(red_reg(1, 1), {20'h0, 4'(last_y), 4'h0, 4'(last_x)});
      apb_write(red_reg(1, 0), 32'h0000_0031);
      apb_write(red_reg(2, 1), 32'h0);
      apb_write(red_reg(2, 0), 32'h0000_0041);
      apb_write(red_reg(3, 1), 32'h0);
      apb_write(red_reg(3, 0), 32'h0000_0051);
      for (int g = 1; g < 4; g++) begin
        apb_read(red_reg(g, 6));
        wait_active(g, 1);
      end

      // Enabling again while enabled takes nothing, and a later change to
      // the entry leaves the taken set alone
      takes = m_takes;
      apb_write(red_reg(0, 0), 32'h0000_0021);
      apb_write(12'h4A0, 32'h0);
      check(m_takes == takes, $sformatf("cfg %0d: enable taken twice", c));
      repeat (12) @(negedge clk);
      apb_read(red_reg(0, 6));
      apb_write(12'h4A0, 32'hFFFF_FFFF);

      // ACTIVE needs the network half's view for two cycles in a row
      apb_write(red_reg(1, 0), 32'h0);
      state_forced = red_state_q2;
      state_force  = 1;
      apb_write(red_reg(1, 0), 32'h0000_0031);
      state_forced[1] = {1'b1, m_red_gen[1]};
      @(negedge clk);
      state_forced[1] = '0;
      repeat (3) @(negedge clk);
      check(!m_active[1] && red_window[1].active === 1'b0,
            $sformatf("cfg %0d: ACTIVE after one cycle of the state", c));
      state_forced[1] = {1'b1, m_red_gen[1] + 2'd1};
      repeat (3) @(negedge clk);
      check(!m_active[1], $sformatf("cfg %0d: ACTIVE on another generation", c));
      state_forced[1] = {1'b1, m_red_gen[1]};
      repeat (3) @(negedge clk);
      check(m_active[1] && red_window[1].active === 1'b1,
            $sformatf("cfg %0d: no ACTIVE after two cycles", c));
      apb_read(red_reg(1, 0));
      state_force = 0;

      // Abort: GEN advances by one at each disable and wraps
      gen = m_red_gen[0];
      for (int i = 0; i < 5; i++) begin
        apb_write(red_reg(0, 0), 32'h0000_0020, 4'h1);
        apb_read(red_reg(0, 0));
        apb_read(red_reg(0, 6));
        check(red_window[0].enable === 1'b0 && red_window[0].active === 1'b0,
              $sformatf("cfg %0d: window after the abort", c));
        wait_active(0, 0);
        apb_write(red_reg(0, 0), 32'h0000_0021, 4'h1);
        apb_read(red_reg(0, 6));
        wait_active(0, 1);
      end
      check(m_red_gen[0] == gen + 2'd1, $sformatf("cfg %0d: GEN %0d after 5 aborts from %0d", c,
                                                   m_red_gen[0], gen));
      apb_read(red_reg(0, 0));

      // Faults: the first is captured, later ones set their bits
      apb_write(RegIrqEn, 32'h20);
      red_pulse(1, 6'b000100, 0, 0);
      check(irq === 1'b1, $sformatf("cfg %0d: no reduction interrupt", c));
      apb_read(12'h050);
      apb_read(12'h054);
      apb_read(RegErrStatus);
      red_pulse(0, 0, 1, 6'b010000);
      red_pulse(0, 0, 1, 6'b110000);
      apb_read(12'h050);
      apb_read(12'h054);
      for (int g = 0; g < 4; g++) apb_read(red_reg(g, 7));
      // ERR_STATUS does not clear the reduction bit
      apb_write(RegErrStatus, 32'hFFFF_FFFF);
      apb_read(RegErrStatus);
      // A partial clear keeps the capture, a full one frees it
      apb_write(12'h050, 32'h04);
      apb_read(12'h054);
      apb_write(12'h050, 32'h3F, 4'h0);
      apb_read(12'h050);
      apb_write(12'h050, 32'hFFFF_FFFF);
      apb_read(12'h050);
      apb_read(RegErrStatus);
      // Both in one cycle: the initiator port's fault is captured, and the
      // lowest kind bit gives the fault number
      red_pulse(1, 6'b001010, 1, 6'b110000);
      apb_read(12'h054);
      apb_write(12'h050, 32'h3F);
      red_pulse(1, 6'b001011, 0, 0);
      apb_read(12'h054);
      // A fault on the edge of the clear that empties RED_STATUS is captured
      fork
        apb_write(12'h050, 32'h3F);
        begin
          @(negedge clk);
          red_pulse(0, 0, 1, 6'b100000);
        end
      join
      apb_read(12'h050);
      apb_read(12'h054);
      for (int g = 0; g < 4; g++) apb_read(red_reg(g, 7));

      // A tile reset alone keeps the groups and clears the faults
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      for (int g = 0; g < 4; g++) read_group(g);
      apb_read(12'h050);
      apb_read(12'h054);
      check(m_red_en[0] && m_active[0], $sformatf("cfg %0d: group lost in a tile reset", c));
      red_pulse(1, 6'b000001, 0, 0);
      apb_read(12'h054);

      // A network reset alone clears the groups and keeps the faults
      rst_noc_n = 1'b0;
      repeat (3) @(negedge clk);
      for (int g = 0; g < 4; g++) apb_read(red_reg(g, 0));
      rst_noc_n = 1'b1;
      repeat (3) @(negedge clk);
      for (int g = 0; g < 4; g++) read_group(g);
      apb_read(12'h050);
      apb_read(12'h054);
      check(!m_red_en[0] && m_red_status != '0, $sformatf("cfg %0d: network reset", c));

      // ENABLE of group 3 written so that its setup edge is the edge where
      // the network reset ends and its access edge is the next. The group is
      // then loaded from the reset values of RED_ROOT and the taken root.
      // Every multicast entry is empty since the tile reset above. Keep it so,
      // because the set is taken at the setup edge, still in reset, and a
      // programmed entry would be lost there against Interface Specification
      // section 14.1.
      rst_noc_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_noc_n = 1'b1;
      @(negedge clk);
      for (int g = 0; g < 4; g++) begin
        check(red_group_noc[g] === '0, $sformatf(
              "cfg %0d: network group %0d %h before any enable", c, g, red_group_noc[g]));
      end
      takes = m_takes;
      apb_write(red_reg(3, 0), 32'h0000_0051);
      check(m_takes == takes + 1, $sformatf("cfg %0d: enable at the reset end not taken", c));
      wait_active(3, 1);
      repeat (12) @(negedge clk);
      check(red_group_noc[3].root_x === '0 && red_group_noc[3].root_y === '0, $sformatf(
            "cfg %0d: group 3 enabled at the reset end with root (%0d,%0d)", c,
            red_group_noc[3].root_x, red_group_noc[3].root_y));
      apb_write(red_reg(3, 0), 32'h0);
      wait_active(3, 0);
      apb_write(12'h050, 32'h3F);
      apb_write(RegIrqEn, 32'h0);
      for (int n = 2; n < 6; n++) apb_write(12'h410 + 12'(McStride * n), 32'h0);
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
      red_event      = '0;
      red_port_event = '0;
      red_drops      = 16'($urandom());
      for (int g = 0; g < WnRedGroups; g++) begin
        red_seq[g]  = 8'($urandom());
        red_done[g] = 8'($urandom());
      end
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
      red_event      = '0;
      red_port_event = '0;
      @(negedge clk);
      read_all();
      apb_write(RegErrStatus, 32'hF);
      apb_write(RegIrqEn, 32'h0);

      error_sequence();
      set_sequence();
      apb_write(12'h050, 32'h3F);
      for (int g = 0; g < 4; g++) apb_write(red_reg(g, 0), 32'h0);
      red_sequence();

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

      check(group_checks > 0 && rise_checks > 0, $sformatf(
            "cfg %0d: %0d network group checks, %0d rising enables", c, group_checks, rise_checks));
      checking = 0;
      finished++;
    end
  end

  initial begin
    void'($urandom(Seed));
    wait (finished == NumCfgs && role_finished == 3);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
