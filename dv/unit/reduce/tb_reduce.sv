// ============================================================================
// tb_reduce.sv : reduction engine against a reference model
// ============================================================================

`include "wn_typedef.svh"

module tb_reduce_cfg #(
    parameter int unsigned FW    = 256,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned NX    = 8,
    parameter int unsigned NY    = 8,
    parameter int unsigned TX    = 3,
    parameter int unsigned TY    = 5,
    parameter int unsigned Seed  = 1
) (
    output int passed_o,
    output int failed_o,
    output bit done_o
);
  import wn_pkg::*;

  import "DPI-C" function int unsigned red_ref_lane(
    input int op, input int unsigned old_v, input int old_p, input int unsigned in_v,
    input int in_p
  );
  import "DPI-C" function int unsigned red_ref_itof(input int k);

  function automatic wn_cfg_t make_cfg();
    wn_cfg_t cfg;
    cfg            = WnCfgDefault;
    cfg.num_x      = NX;
    cfg.num_y      = NY;
    cfg.flit_width = FW;
    cfg.red_slots  = SLOTS;
    return cfg;
  endfunction

  localparam wn_cfg_t Cfg = make_cfg();
  localparam int Lanes = FW / WnLaneBits;
  localparam int FlitBytes = FW / 8;
  localparam int DataFlits = data_flits_max(Cfg);
  localparam int MaxPkt = max_pkt(Cfg);
  localparam int HdrW = FW + FW / 8;
  localparam int RowsFit = mc_rows_fit(Cfg);
  localparam int MapSpace = (mc_bits(Cfg) < WnMcMapBits) ? mc_bits(Cfg) : WnMcMapBits;
  localparam int Tiles = NX * NY;
  localparam int HalfA = (NY + 1) / 2;
  localparam int PhaseTimeout = 40000;

  `WN_TYPEDEF_FLIT(flit_t, FW)

  string name;
  initial name = $sformatf("w%0d/s%0d/%0dx%0d@(%0d,%0d)", FW, SLOTS, NX, NY, TX, TY);

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int unsigned seed = Seed;  // +tb_red_seed=N adds N
  string phase = "reset";
  assign passed_o = passed;
  assign failed_o = failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40)
        $display("FAIL: %s seed %0d cycle %0d phase %s: %s", name, seed, cycle, phase, what);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  wn_harvest_t                           harvest;
  wn_red_group_t [WnRedGroups-1:0]       group;
  flit_t                                 part_flit;
  logic                                  part_credit;
  logic                                  loc_valid = 1'b0;
  logic                                  loc_ready;
  logic                                  loc_head = 1'b0;
  logic                                  loc_tail = 1'b0;
  logic          [        FW/8-1:0]      loc_be = '0;
  logic          [          FW-1:0]      loc_data = '0;
  logic                                  out_hdr_valid;
  logic                                  out_hdr_ready = 1'b0;
  logic          [        HdrW-1:0]      out_hdr;
  logic                                  out_data_valid;
  logic                                  out_data_ready = 1'b0;
  logic          [        FW/8-1:0]      out_data_be;
  logic          [          FW-1:0]      out_data;
  wn_red_event_t                         event_s;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    harvest   = harvest_map(Cfg, '0, '0);
    part_flit = '0;
  end

  wn_reduce #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tile_x_i        (WnCoordBits'(TX)),
      .tile_y_i        (WnCoordBits'(TY)),
      .harvest_i       (harvest),
      .group_i         (group),
      .part_flit_i     (part_flit),
      .part_credit_o   (part_credit),
      .loc_valid_i     (loc_valid),
      .loc_ready_o     (loc_ready),
      .loc_head_i      (loc_head),
      .loc_tail_i      (loc_tail),
      .loc_be_i        (loc_be),
      .loc_data_i      (loc_data),
      .out_hdr_valid_o (out_hdr_valid),
      .out_hdr_ready_i (out_hdr_ready),
      .out_hdr_o       (out_hdr),
      .out_data_valid_o(out_data_valid),
      .out_data_ready_i(out_data_ready),
      .out_data_be_o   (out_data_be),
      .out_data_o      (out_data),
      .event_o         (event_s)
  );

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  class inpkt;
    int               g;
    int               seq;
    bit               part;
    int               src_x;
    int               src_y;
    int               gen;
    int               root_x;
    int               root_y;
    int               addr;
    int               bytes;
    int               len;
    wn_resp_e         resp;
    logic [FW-1:0]    data[$];
    logic [FW/8-1:0]  be[$];
    int               kind;  // -1 counted, else the WnRedErr bit of its event
  endclass

  class seqexp;
    int                    g;
    int                    seq;
    bit                    has_first;
    int                    addr;
    int                    bytes;
    int                    len;
    bit                    err;
    logic [FW-1:0]         sum[$];
    logic [Lanes-1:0]      pres[$];
    logic [WnMaxTiles-1:0] seen;
    logic [FW-1:0]         copy_data[$];
    logic [FW/8-1:0]       copy_be[$];
    int                    copies;
    bit                    half_a_seen;
    inpkt                  ins[$];
  endclass

  typedef struct {
    int kind;
    int g;
    int seq;
    int sx;
    int sy;
  } ev_t;

  seqexp pend[WnRedGroups][$];  // expected packets, sequence order
  int    cons_base[WnRedGroups];  // sequences whose packets were all taken
  int    gen_next[WnRedGroups];  // next sequence the model makes inputs for
  inpkt  loc_q[$];
  inpkt  part_q[$];
  inpkt  stage_loc[$];
  inpkt  stage_part[$];
  ev_t   exp_ev[$];
  ev_t   seen_ev[$];

  int    part_sent = 0;
  int    part_ret = 0;
  bit    loc_busy = 0;
  bit    part_busy = 0;
  int    part_gap_max = 2;
  int    loc_gap_max = 3;
  int    out_mode = 0;  // 0 always ready, 1 half, 2 rare, 3 stalled
  bit    noise = 0;  // streams carry inputs that must be dropped
  int    reset_edges = 0;
  int    stale_gen[WnRedGroups] = '{default: -1};  // aborted generation still allowed out
  int    stale_left[WnRedGroups];
  bit    stale_copy[WnRedGroups];
  int    stale_seq[WnRedGroups];
  int    stale_seen = 0;
  int    max_seq = 0;  // highest sequence count reached, past 255 when it wraps
  int    packets_seen = 0;
  int    early_data = 0;  // cycles with out_data_valid_o and no data due
  bit    trace = $test$plusargs("tb_red_trace");

  function automatic int wrap(input int v, input int n);
    return ((v % n) + n) % n;
  endfunction

  function automatic logic [WnMaxTiles-1:0] tile_bit(input int x, input int y);
    logic [WnMaxTiles-1:0] b;
    b = '0;
    b[wrap(y, NY)*NX+wrap(x, NX)] = 1'b1;
    return b;
  endfunction

  // Sources of the partials of a node: the trunk beyond, east, west, other
  function automatic void child_of(input int k, output int x, output int y);
    case (k % 4)
      0: begin x = TX; y = wrap(TY + 1, NY); end
      1: begin x = wrap(TX + 1, NX); y = TY; end
      2: begin x = wrap(TX - 1, NX); y = TY; end
      default: begin x = TX; y = wrap(TY - 1, NY); end
    endcase
  endfunction

  function automatic void parent_xy(input wn_port_e p, output int x, output int y);
    x = TX;
    y = TY;
    case (p)
      WnPortEast: x = wrap(TX + 1, NX);
      WnPortWest: x = wrap(TX - 1, NX);
      WnPortNorth: y = wrap(TY + 1, NY);
      WnPortSouth: y = wrap(TY - 1, NY);
      default: ;
    endcase
  endfunction

  function automatic logic [31:0] rand_lane(input int g);
    int k;
    if (group[g].op == WnRedOpInt) return $urandom();
    k = int'($urandom_range(100)) - 50;
    if (k == 0 && $urandom_range(1) == 1) return 32'h8000_0000;
    return red_ref_itof(k);
  endfunction

  // Header flit of an input in the reduction view
  function automatic logic [FW-1:0] hdr_data(input inpkt p);
    wn_red_hdr_t h;
    h          = '0;
    h.ptype    = p.part ? WnPktRedPartial : WnPktRedContrib;
    h.dst_x    = WnCoordBits'(TX);
    h.dst_y    = WnCoordBits'(TY);
    h.src_x    = WnCoordBits'(p.src_x);
    h.src_y    = WnCoordBits'(p.src_y);
    h.seq      = WnRedSeqBits'(p.seq);
    h.qos_high = group[p.g].qos_high;
    h.len      = WnLenBits'(p.len);
    h.group    = WnRedGroupBits'(p.g);
    h.gen      = WnRedGenBits'(p.gen);
    h.last     = 1'b1;
    h.addr     = WnLocalAddrMax'(p.addr);
    h.root_x   = WnCoordBits'(p.root_x);
    h.root_y   = WnCoordBits'(p.root_y);
    h.bytes    = 9'(p.bytes);
    h.resp     = p.resp;
    return FW'(h);
  endfunction

  // One input of group g, sequence seq, with data_flits data flits
  function automatic inpkt make_input(input int g, input int seq, input bit part, input int k,
                                      input int blk, input int f0, input int nflits,
                                      input int sparse);
    inpkt p;
    p        = new();
    p.g      = g;
    p.seq    = seq;
    p.part   = part;
    if (part) child_of(k, p.src_x, p.src_y);
    else begin
      p.src_x = TX;
      p.src_y = TY;
    end
    p.gen    = int'(group[g].gen);
    p.root_x = int'(group[g].root_x);
    p.root_y = int'(group[g].root_y);
    p.addr   = blk + f0 * FlitBytes;
    p.bytes  = nflits * FlitBytes;
    p.len    = 1 + nflits;
    p.resp   = WnRespOkay;
    p.kind   = -1;
    for (int j = 0; j < nflits; j++) begin
      logic [FW-1:0] d;
      logic [FW/8-1:0] b;
      for (int l = 0; l < Lanes; l++) begin
        bit present;
        present = (sparse != 0) ? ($urandom_range(1) == 1) : ($urandom_range(7) != 0);
        d[l*32+:32] = present ? rand_lane(g) : $urandom();
        b[l*4+:4] = present ? 4'hF : 4'h0;
      end
      p.data.push_back(d);
      p.be.push_back(b);
    end
    return p;
  endfunction

  // Inputs of one sequence into stage_loc and stage_part, all agreeing
  function automatic void gen_inputs(input int g, input int seq, input int nflits_force,
                                     output inpkt list[$]);
    int blk;
    int nflits;
    int f0;
    int sparse;
    int n;
    list.delete();
    blk    = int'($urandom_range(32'h3FFF)) * 256;
    nflits = (nflits_force > 0) ? nflits_force : int'($urandom_range(1, DataFlits));
    f0     = int'($urandom_range(DataFlits - nflits));
    sparse = ($urandom_range(5) == 0) ? 1 : 0;
    n      = int'(group[g].inputs);
    for (int i = 0; i < n; i++) begin
      bit part;
      part = !(group[g].member && i == 0);
      list.push_back(make_input(g, seq, part, i, blk, f0, nflits, sparse));
    end
    // FP32 specials in some lanes that every input presents, where the sum
    // does not depend on the order of additions: NaNs of every kind,
    // infinities of one sign or both, subnormals of both signs (taken as
    // zeros), zeros of both signs
    if (group[g].op == WnRedOpFp32 && n >= 2 && $urandom_range(2) == 0) begin
      for (int j = 0; j < nflits; j++) begin
        for (int l = 0; l < Lanes; l++) begin
          int mode;
          mode = int'($urandom_range(7));
          if (mode >= 5) continue;
          foreach (list[i]) begin
            logic [31:0] v;
            // An absent lane carries noise: a small integer in its place
            v = (list[i].be[j][l*4+:4] == 4'hF) ? list[i].data[j][l*32+:32] : rand_lane(g);
            case (mode)
              0: if (i == 0) v = ($urandom_range(1) == 1) ? 32'h7F80_0001 : 32'hFFC0_1234;
              1: if (i == n - 1) v = {1'($urandom()), 8'hFF, 23'h0};
              2: if (i < 2) v = {i[0], 8'hFF, 23'h0};
              3: v = {1'($urandom()), 8'h00, 23'($urandom_range(1, 32'h7F_FFFF))};
              default: v = {1'($urandom()), 31'h0};
            endcase
            list[i].data[j][l*32+:32] = v;
            list[i].be[j][l*4+:4] = 4'hF;
          end
        end
      end
    end
  endfunction

  // Expected packet of one sequence from its inputs, in the order the engine
  // takes them; the first counted input gives address, bytes and length
  function automatic seqexp build_exp(input int g, input int seq, input inpkt list[$]);
    seqexp e;
    e             = new();
    e.g           = g;
    e.seq         = seq;
    e.seen        = '0;
    e.copies      = 0;
    e.half_a_seen = 0;
    e.ins         = list;
    foreach (list[i]) begin
      inpkt p;
      p = list[i];
      if (p.kind >= 0) begin
        ev_t ev;
        ev.kind = p.kind;
        ev.g    = g;
        ev.seq  = seq;
        ev.sx   = p.src_x;
        ev.sy   = p.src_y;
        exp_ev.push_back(ev);
        if (p.kind != WnRedErrMismatch) continue;
      end
      if (!e.has_first) begin
        e.has_first = 1;
        e.addr      = p.addr;
        e.bytes     = p.bytes;
        e.len       = p.len;
        for (int j = 0; j < p.len - 1; j++) begin
          e.sum.push_back('0);
          e.pres.push_back('0);
        end
      end
      if (p.addr != e.addr || p.bytes != e.bytes || p.len != e.len) begin
        e.err = 1;
        continue;
      end
      if (p.resp != WnRespOkay) begin
        e.err = 1;
        continue;
      end
      for (int j = 0; j < e.len - 1; j++) begin
        for (int l = 0; l < Lanes; l++) begin
          logic in_p;
          in_p = (p.be[j][l*4+:4] == 4'hF);
          e.sum[j][l*32+:32] = red_ref_lane(int'(group[g].op), e.sum[j][l*32+:32],
                                            int'(e.pres[j][l]), p.data[j][l*32+:32],
                                            int'(in_p));
          e.pres[j][l] = e.pres[j][l] | in_p;
        end
      end
    end
    return e;
  endfunction

  function automatic void expect_event(input int kind, input inpkt p);
    ev_t ev;
    ev.kind = kind;
    ev.g    = p.g;
    ev.seq  = p.seq;
    ev.sx   = p.src_x;
    ev.sy   = p.src_y;
    exp_ev.push_back(ev);
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  initial begin : loc_driver
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (loc_q.size() != 0) begin
        inpkt p;
        p        = loc_q.pop_front();
        loc_busy = 1;
        for (int f = 0; f < p.len; f++) begin
          loc_valid = 1'b1;
          loc_head  = (f == 0);
          loc_tail  = (f == p.len - 1);
          loc_be    = (f == 0) ? '0 : p.be[f-1];
          loc_data  = (f == 0) ? hdr_data(p) : p.data[f-1];
          #1;
          while (!loc_ready) begin
            @(negedge clk);
            #1;
          end
          @(negedge clk);
        end
        loc_valid = 1'b0;
        loc_head  = 1'b0;
        loc_tail  = 1'b0;
        loc_data  = {Lanes{$urandom()}};
        repeat ($urandom_range(loc_gap_max)) @(negedge clk);
        loc_busy = 0;
      end
    end
  end

  initial begin : part_driver
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (part_q.size() != 0) begin
        inpkt p;
        p         = part_q.pop_front();
        part_busy = 1;
        for (int f = 0; f < p.len; f++) begin
          while (part_sent - part_ret >= MaxPkt) @(negedge clk);
          part_flit.valid = 1'b1;
          part_flit.head  = (f == 0);
          part_flit.tail  = (f == p.len - 1);
          part_flit.vc    = WnVcBits'(1);
          part_flit.be    = (f == 0) ? '0 : p.be[f-1];
          part_flit.data  = (f == 0) ? hdr_data(p) : p.data[f-1];
          part_sent++;
          @(negedge clk);
          part_flit.valid = 1'b0;
          part_flit.data  = {Lanes{$urandom()}};
          repeat ($urandom_range(part_gap_max)) @(negedge clk);
        end
        part_busy = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && part_credit) part_ret = part_ret + 1;
    // From the second edge in reset on, whether the reset is synchronous
    // or not
    if (!rst_n && reset_edges >= 2 && (part_credit || out_hdr_valid || out_data_valid ||
                                       event_s.valid))
      check(1'b0, "part_credit_o, out_*_valid_o or event_o.valid high in reset");
    reset_edges = rst_n ? 0 : reset_edges + 1;
  end

  // --------------------------------------------------------------------------
  // Port assertions
  // --------------------------------------------------------------------------

  a_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_hdr_valid && !out_hdr_ready |=> out_hdr_valid && $stable(out_hdr))
  else check(1'b0, "out_hdr_valid_o fell or out_hdr_o changed before the header was taken");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_data_valid && !out_data_ready |=>
                   out_data_valid && $stable(out_data) && $stable(out_data_be))
  else check(1'b0, "out_data_valid_o fell or out_data changed before the flit was taken");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   part_ret <= part_sent && part_sent - part_ret <= MaxPkt)
  else check(1'b0, $sformatf("partial credits: %0d flits sent, %0d credits back (max_pkt %0d)",
                             part_sent, part_ret, MaxPkt));

  a_loc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   loc_valid && !loc_ready |=> loc_valid && $stable(loc_data) &&
                   $stable(loc_head))
  else check(1'b0, "harness: loc valid not held");

  a_event_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) event_s.valid |-> $onehot(event_s.kind))
  else check(1'b0, $sformatf("event_o kind %b is not one fault", event_s.kind));

  always @(posedge clk) begin
    if (rst_n && event_s.valid) begin
      ev_t ev;
      ev.kind = -1;
      for (int k = 0; k < int'(WnRedErrBits); k++) if (event_s.kind[k]) ev.kind = k;
      ev.g   = int'(event_s.group);
      ev.seq = int'(event_s.seq);
      ev.sx  = int'(event_s.src_x);
      ev.sy  = int'(event_s.src_y);
      seen_ev.push_back(ev);
      if (trace)
        $display("TRACE %s cycle %0d event %s group %0d seq %0d src (%0d,%0d)", name, cycle,
                 kind_name(ev.kind), ev.g, ev.seq, ev.sx, ev.sy);
    end
  end

  // --------------------------------------------------------------------------
  // Consumer and packet checks
  // --------------------------------------------------------------------------

  function automatic string kind_name(input int k);
    case (k)
      WnRedErrGen: return "GEN";
      WnRedErrRoot: return "ROOT";
      WnRedErrSlot: return "SLOT";
      WnRedErrMismatch: return "MISMATCH";
      WnRedErrRefused: return "REFUSED";
      WnRedErrLane: return "LANE";
      default: return $sformatf("kind%0d", k);
    endcase
  endfunction

  function automatic void check_lines(input seqexp e, input logic [FW-1:0] data[$],
                                      input logic [FW/8-1:0] be[$], input string what);
    for (int j = 0; j < data.size() && j < e.sum.size(); j++) begin
      for (int l = 0; l < Lanes; l++) begin
        logic [3:0] eb;
        string ins;
        eb  = e.pres[j][l] ? 4'hF : 4'h0;
        ins = "";
        if (!(be[j][l*4+:4] == eb && (!e.pres[j][l] || data[j][l*32+:32] == e.sum[j][l*32+:32])))
          foreach (e.ins[i])
            ins = {ins, $sformatf(" %s(%0d,%0d)=%08h/%h", e.ins[i].part ? "part" : "loc",
                                  e.ins[i].src_x, e.ins[i].src_y, e.ins[i].data[j][l*32+:32],
                                  e.ins[i].be[j][l*4+:4])};
        check(be[j][l*4+:4] == eb && (!e.pres[j][l] || data[j][l*32+:32] == e.sum[j][l*32+:32]),
              $sformatf("%s flit %0d lane %0d: expected %08h be %h, seen %08h be %h; inputs%s",
                        what, j, l, e.sum[j][l*32+:32], eb, data[j][l*32+:32], be[j][l*4+:4],
                        ins));
      end
    end
  endfunction

  function automatic void check_packet(input logic [HdrW-1:0] hflit, input logic [FW-1:0] data[$],
                                       input logic [FW/8-1:0] be[$]);
    wn_red_hdr_t h;
    seqexp e;
    int g;
    string what;
    h = wn_red_hdr_t'(hflit[WnHdrBits-1:0]);
    g = int'(h.group);
    packets_seen++;
    what = $sformatf("group %0d seq %0d ptype %0d", g, h.seq, h.ptype);
    if (trace)
      $display("TRACE %s cycle %0d out %s resp %0d len %0d", name, cycle, what, h.resp, h.len);
    if (stale_gen[g] >= 0 && int'(h.gen) == stale_gen[g]) begin
      // A packet of a generation aborted after it was complete: only the
      // sequences complete at the abort may come out, whole
      bit fresh;
      fresh = !group[g].is_root || !stale_copy[g] || int'(h.seq) != stale_seq[g];
      check(!fresh || stale_left[g] > 0,
            $sformatf("%s: more packets of the aborted generation %0d than were complete",
                      what, stale_gen[g]));
      if (fresh) stale_left[g]--;
      stale_copy[g] = 1;
      stale_seq[g]  = int'(h.seq);
      stale_seen++;
      return;
    end
    if (pend[g].size() == 0) begin
      check(1'b0, $sformatf("%s: packet with no sequence outstanding in its group", what));
      return;
    end
    e = pend[g][0];
    if (e.seq > max_seq) max_seq = e.seq;
    what = $sformatf("group %0d seq %0d (expected seq %0d)", g, h.seq, e.seq % 256);
    check(int'(h.seq) == e.seq % 256, $sformatf("%s: out of sequence order", what));
    check(h.gen == group[g].gen, $sformatf("%s: gen %0d, expected %0d", what, h.gen, group[g].gen));
    check(h.root_x == group[g].root_x && h.root_y == group[g].root_y,
          $sformatf("%s: root (%0d,%0d), expected (%0d,%0d)", what, h.root_x, h.root_y,
                    group[g].root_x, group[g].root_y));
    check(int'(h.addr) == e.addr && int'(h.bytes) == e.bytes && int'(h.len) == e.len,
          $sformatf("%s: addr %0h bytes %0d len %0d, expected %0h %0d %0d", what, h.addr,
                    h.bytes, h.len, e.addr, e.bytes, e.len));
    check(h.resp == (e.err ? WnRespSlverr : WnRespOkay),
          $sformatf("%s: resp %0d, expected %0d", what, h.resp, e.err ? 2 : 0));
    check(h.qos_high == group[g].qos_high, $sformatf("%s: qos_high %0b, expected %0b", what,
                                                       h.qos_high, group[g].qos_high));
    check(int'(h.src_x) == TX && int'(h.src_y) == TY,
          $sformatf("%s: src (%0d,%0d), expected own tile", what, h.src_x, h.src_y));
    // Interface 9.3: fields a packet type does not use, and reserved bits,
    // are zero
    check(h.reserved == '0 && h.spare_prot == '0 && h.spare_shape == '0 && h.spare_count == '0,
          $sformatf("%s: unused fields not zero (reserved %0h prot %0h shape %0h count %0h)",
                    what, h.reserved, h.spare_prot, h.spare_shape, h.spare_count));
    if (!group[g].is_root)
      check(h.mc == '0, $sformatf("%s: partial with a nonzero mc field %0h", what, h.mc));
    check(data.size() == e.len - 1, $sformatf("%s: %0d data flits, expected %0d", what,
                                              data.size(), e.len - 1));
    if (!group[g].is_root) begin
      int px;
      int py;
      parent_xy(group[g].parent, px, py);
      check(h.ptype == WnPktRedPartial, $sformatf("%s: ptype %0d, expected 6", what, h.ptype));
      check(int'(h.dst_x) == px && int'(h.dst_y) == py,
            $sformatf("%s: dst (%0d,%0d), expected parent (%0d,%0d)", what, h.dst_x, h.dst_y,
                      px, py));
      if (!e.err) check_lines(e, data, be, what);
      void'(pend[g].pop_front());
      cons_base[g]++;
    end else begin
      logic [WnMaxTiles-1:0] rows_set;
      logic [MapSpace-1:0] map;
      int ry;
      int rows;
      int band;
      bit plus;
      ry   = int'(group[g].root_y);
      map  = hflit[WnHdrBits+:MapSpace];
      rows = int'(h.mc.rows);
      band = int'(h.mc.band);
      plus = (h.mc.kind == WnMcTrunkPlus);
      what = $sformatf("%s copy %0d (kind %0d band %0d rows %0d)", what, e.copies, h.mc.kind,
                       band, rows);
      check(h.ptype == WnPktRedResult, $sformatf("%s: ptype %0d, expected 7", what, h.ptype));
      check(h.mc.kind inside {WnMcTrunkPlus, WnMcTrunkMinus} && rows >= 1 && rows <= RowsFit,
            $sformatf("%s: not a trunk copy of at most %0d rows", what, RowsFit));
      check(!(e.half_a_seen && !plus), $sformatf("%s: a half B copy after half A", what));
      if (plus) e.half_a_seen = 1;
      check(int'(h.dst_x) == int'(group[g].root_x) &&
            int'(h.dst_y) == (plus ? wrap(ry + HalfA - 1, NY) : wrap(ry + HalfA, NY)),
            $sformatf("%s: dst (%0d,%0d), expected the end of its half", what, h.dst_x,
                      h.dst_y));
      rows_set = '0;
      for (int b = 0; b < MapSpace; b++) begin
        if (map[b]) begin
          int j;
          int y;
          int r;
          j = b / NX;
          check(j < rows && b < RowsFit * NX, $sformatf("%s: map bit %0d above the band", what, b));
          y = plus ? wrap(ry + band + j, NY) : wrap(ry - band - j, NY);
          r = wrap(y - ry, NY);
          check(plus ? (r < HalfA) : (r >= HalfA),
                $sformatf("%s: row %0d is not in the copy's half", what, y));
          rows_set |= tile_bit(b % NX, y);
        end
      end
      if (rows >= 1) begin
        check(map[0+:NX] != '0 && (map >> ((rows - 1) * NX)) != '0,
              $sformatf("%s: band does not start and end on a row with a member", what));
      end
      check((rows_set & e.seen) == '0, $sformatf("%s: tiles %h already had a copy", what,
                                                 rows_set & e.seen));
      check((rows_set & ~group[g].set) == '0,
            $sformatf("%s: tiles %h are not in the group set", what, rows_set & ~group[g].set));
      e.seen |= rows_set;
      if (e.copies == 0) begin
        e.copy_data = data;
        e.copy_be   = be;
        if (!e.err) check_lines(e, data, be, what);
      end else begin
        bit same;
        same = (data.size() == e.copy_data.size());
        for (int j = 0; same && j < data.size(); j++)
          same = (data[j] == e.copy_data[j]) && (be[j] == e.copy_be[j]);
        check(same, $sformatf("%s: data differ from the first copy", what));
      end
      e.copies++;
      if ((e.seen & group[g].set) == group[g].set || rows_set == '0) begin
        check(e.seen == group[g].set, $sformatf("%s: copies cover %h, set %h", what, e.seen,
                                                group[g].set));
        void'(pend[g].pop_front());
        cons_base[g]++;
      end
    end
  endfunction

  initial begin : consumer
    logic [HdrW-1:0] hflit;
    logic [FW-1:0] data[$];
    logic [FW/8-1:0] be[$];
    int rem;
    bit in_pkt;
    rem    = 0;
    in_pkt = 0;
    @(posedge rst_n);
    forever begin
      bit rdy;
      @(negedge clk);
      case (out_mode)
        0: rdy = 1'b1;
        1: rdy = ($urandom_range(1) == 1);
        2: rdy = ($urandom_range(9) == 0);
        default: rdy = 1'b0;
      endcase
      out_hdr_ready  = !in_pkt && rdy;
      out_data_ready = in_pkt && rdy;
      #1;
      if (!in_pkt && out_data_valid) early_data++;
      if (out_hdr_valid && out_hdr_ready) begin
        wn_red_hdr_t h;
        hflit = out_hdr;
        h     = wn_red_hdr_t'(hflit[WnHdrBits-1:0]);
        data.delete();
        be.delete();
        rem = int'(h.len) - 1;
        if (rem <= 0) check_packet(hflit, data, be);
        else in_pkt = 1;
      end else if (in_pkt && out_data_valid && out_data_ready) begin
        data.push_back(out_data);
        be.push_back(out_data_be);
        rem--;
        if (rem == 0) begin
          in_pkt = 0;
          check_packet(hflit, data, be);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  task automatic push_inputs(input inpkt list[$], input bit shuffle);
    inpkt parts[$];
    foreach (list[i]) begin
      if (list[i].part) parts.push_back(list[i]);
      else loc_q.push_back(list[i]);
    end
    if (shuffle) parts.shuffle();
    foreach (parts[i]) part_q.push_back(parts[i]);
  endtask

  // One full sequence of group g into the driver queues
  task automatic one_seq(input int g, input int nflits, input bit shuffle);
    inpkt list[$];
    seqexp e;
    gen_inputs(g, gen_next[g], nflits, list);
    e = build_exp(g, gen_next[g], list);
    pend[g].push_back(e);
    gen_next[g]++;
    push_inputs(list, shuffle);
  endtask

  task automatic wait_idle();
    int n;
    n = 0;
    do begin
      @(negedge clk);
      n++;
    end while ((loc_q.size() != 0 || part_q.size() != 0 || loc_busy || part_busy ||
                part_ret != part_sent) && n < PhaseTimeout);
    check(n < PhaseTimeout, $sformatf("inputs not all taken: loc %0d part %0d, credits %0d of %0d",
                                      loc_q.size(), part_q.size(), part_ret, part_sent));
    repeat (30) @(negedge clk);
  endtask

  // Send one input alone and let the engine take it
  task automatic send_alone(input inpkt p);
    if (trace)
      $display("TRACE %s cycle %0d send %s group %0d seq %0d gen %0d src (%0d,%0d) len %0d %0d",
               name, cycle, p.part ? "partial" : "contribution", p.g, wrap(p.seq, 256), p.gen,
               p.src_x, p.src_y, p.len, p.kind);
    if (p.part) part_q.push_back(p);
    else loc_q.push_back(p);
    wait_idle();
  endtask

  // Stream nseq sequences of each group in gmask, window permitting
  task automatic stream(input int nseq, input int gmask, input int nflits);
    int left[WnRedGroups];
    int busy;
    for (int g = 0; g < WnRedGroups; g++) left[g] = gmask[g] ? nseq : 0;
    do begin
      int order[$];
      busy = 0;
      for (int g = 0; g < WnRedGroups; g++) order.push_back(g);
      order.shuffle();
      foreach (order[i]) begin
        int g;
        g = order[i];
        if (left[g] > 0 && gen_next[g] - cons_base[g] < int'(SLOTS)) begin
          one_seq(g, nflits, 1);
          left[g]--;
          // Now and then an input of another generation or root, dropped
          // whatever the state of the slots
          if (noise && $urandom_range(5) == 0) begin
            inpkt x;
            bit part;
            part = !group[g].member || $urandom_range(1) == 1;
            x = extra_input(g, gen_next[g] - 1, part, $urandom_range(3),
                            ($urandom_range(1) == 1) ? WnRedErrGen : WnRedErrRoot);
            if (x.kind == WnRedErrGen) x.gen = wrap(x.gen + int'($urandom_range(1, 3)), 4);
            else x.root_y = wrap(x.root_y + 1, NY);
            expect_event(x.kind, x);
            if (part) part_q.push_back(x);
            else loc_q.push_back(x);
          end
        end
        busy += left[g];
      end
      do @(negedge clk); while (part_q.size() > 6 || loc_q.size() > 3);
    end while (busy > 0);
  endtask

  // Wait until every expected packet has come out (groups in skip excepted),
  // then match the events
  task automatic quiesce(input int skip = 0);
    int n;
    int left;
    wait_idle();
    n = 0;
    do begin
      @(negedge clk);
      n++;
      left = 0;
      for (int g = 0; g < WnRedGroups; g++) if (!skip[g]) left += pend[g].size();
    end while (left != 0 && n < PhaseTimeout);
    for (int g = 0; g < WnRedGroups; g++) begin
      if (!skip[g] && pend[g].size() != 0)
        check(1'b0, $sformatf("group %0d: %0d packets not out, first seq %0d (%0d inputs sent)",
                              g, pend[g].size(), pend[g][0].seq, group[g].inputs));
    end
    repeat (20) @(negedge clk);
    match_events();
  endtask

  function automatic void match_events();
    foreach (seen_ev[i]) begin
      int hit;
      hit = -1;
      foreach (exp_ev[k]) begin
        if (hit < 0 && exp_ev[k].kind == seen_ev[i].kind && exp_ev[k].g == seen_ev[i].g &&
            wrap(exp_ev[k].seq, 256) == seen_ev[i].seq && exp_ev[k].sx == seen_ev[i].sx &&
            exp_ev[k].sy == seen_ev[i].sy)
          hit = k;
      end
      check(hit >= 0, $sformatf("unexpected event %s group %0d seq %0d src (%0d,%0d)",
                                kind_name(seen_ev[i].kind), seen_ev[i].g, seen_ev[i].seq,
                                seen_ev[i].sx, seen_ev[i].sy));
      if (hit >= 0) exp_ev.delete(hit);
    end
    foreach (exp_ev[k])
      check(1'b0, $sformatf("missing event %s group %0d seq %0d src (%0d,%0d)",
                            kind_name(exp_ev[k].kind), exp_ev[k].g, wrap(exp_ev[k].seq, 256),
                            exp_ev[k].sx, exp_ev[k].sy));
    seen_ev.delete();
    exp_ev.delete();
  endfunction

  // A copy of an input of group g for sequence seq, counted or not
  function automatic inpkt extra_input(input int g, input int seq, input bit part, input int k,
                                       input int kind);
    inpkt p;
    p      = make_input(g, seq, part, k, 0, 0, 1, 0);
    p.kind = kind;
    return p;
  endfunction

  // Abort: enable falls, then rises with the next generation (and for the
  // root a new set, which may change only while the group is disabled)
  task automatic abort_group(input int g);
    group[g].enable = 1'b0;
    repeat (20) @(negedge clk);
    group[g].gen = group[g].gen + 1'b1;
    if (group[g].is_root) group[g].set = random_set();
    repeat (2) @(negedge clk);
    group[g].enable = 1'b1;
    cons_base[g]    = 0;
    gen_next[g]     = 0;
    repeat (10) @(negedge clk);
  endtask

  // Abort in the cycle that the forwarder takes the next copy from the split.
  // No port shows that cycle, so the forwarder is watched inside the engine.
  task automatic abort_on_copy(input int g);
    int n;
    n = 0;
    do begin
      @(negedge clk);
      #2;
      n++;
    end while (!(u_dut.u_fwd.state_q.name() == "FwdCopy" && int'(u_dut.u_fwd.g_q) == g &&
                 u_dut.u_fwd.copy_valid && u_dut.u_fwd.room_i) && n < PhaseTimeout);
    check(n < PhaseTimeout, $sformatf("group %0d: the forwarder took no copy", g));
    abort_group(g);
  endtask

  // Group settings: the roles of the header of this file
  function automatic logic [WnMaxTiles-1:0] random_set();
    logic [WnMaxTiles-1:0] set;
    int dens;
    set  = '0;
    dens = int'($urandom_range(1, 4));
    case ($urandom_range(5))
      0: ;  // the root alone
      1: begin  // one row
        int y;
        y = int'($urandom_range(NY - 1));
        for (int x = 0; x < NX; x++) set |= tile_bit(x, y);
      end
      2: begin  // the root's column
        for (int y = 0; y < NY; y++) set |= tile_bit(TX, y);
      end
      default: for (int t = 0; t < Tiles; t++) set[t] = ($urandom_range(4) < dens);
    endcase
    return set | tile_bit(TX, TY);
  endfunction

  function automatic void set_groups();
    logic [WnMaxTiles-1:0] set;
    set = random_set();
    group = '0;
    for (int g = 0; g < WnRedGroups; g++) begin
      group[g].enable  = 1'b1;
      group[g].gen     = WnRedGenBits'(g);
      group[g].on_tree = 1'b1;
    end
    group[0].op       = WnRedOpInt;
    group[0].qos_high = 1'b1;
    group[0].root_x   = WnCoordBits'(TX);
    group[0].root_y   = WnCoordBits'(TY);
    group[0].member   = 1'b1;
    group[0].is_root  = 1'b1;
    group[0].parent   = WnPortLocal;
    group[0].inputs   = 3'd5;
    group[0].set      = set;
    group[1].op       = WnRedOpFp32;
    group[1].root_x   = WnCoordBits'(TX);
    group[1].root_y   = WnCoordBits'(wrap(TY - 1, NY));
    group[1].member   = 1'b1;
    group[1].parent   = WnPortSouth;
    group[1].inputs   = 3'd4;
    group[1].set      = tile_bit(TX, TY - 1) | tile_bit(TX, TY) | tile_bit(TX + 1, TY);
    group[2].op       = WnRedOpInt;
    group[2].qos_high = 1'b1;
    group[2].root_x   = WnCoordBits'(wrap(TX - 1, NX));
    group[2].root_y   = WnCoordBits'(TY);
    group[2].member   = 1'b1;
    group[2].parent   = WnPortWest;
    group[2].inputs   = 3'd2;
    group[2].set      = tile_bit(TX - 1, TY) | tile_bit(TX, TY) | tile_bit(TX + 1, TY);
    group[3].op       = WnRedOpFp32;
    group[3].root_x   = WnCoordBits'(TX);
    group[3].root_y   = WnCoordBits'(wrap(TY + 1, NY));
    group[3].member   = 1'b0;
    group[3].parent   = WnPortNorth;
    group[3].inputs   = 3'd3;
    group[3].set      = tile_bit(TX, TY + 1) | tile_bit(TX, TY - 1) | tile_bit(TX + 1, TY);
  endfunction

  initial begin : main
    inpkt list[$];
    inpkt p;
    seqexp e;
    begin
      int unsigned add;
      if ($value$plusargs("tb_red_seed=%d", add)) seed = Seed + add;
    end
    void'($urandom(seed));
    set_groups();
    for (int g = 0; g < WnRedGroups; g++) begin
      cons_base[g] = 0;
      gen_next[g]  = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);

    // Each group alone, then all together
    phase = "basic";
    for (int g = 0; g < WnRedGroups; g++) begin
      stream(3, 1 << g, 0);
      quiesce();
    end
    stream(4, 4'hF, 0);
    quiesce();

    // Many sequences of all groups interleaved, random backpressure
    phase    = "stream";
    out_mode = 1;
    noise    = 1;
    stream(40, 4'hF, 0);
    quiesce();
    out_mode = 2;
    stream(12, 4'hF, 0);
    quiesce();
    noise = 0;

    // Back-to-back packets of one data flit on one slot: no gaps anywhere
    phase        = "short";
    out_mode     = 0;
    part_gap_max = 0;
    loc_gap_max  = 0;
    for (int g = 0; g < WnRedGroups; g++) begin
      stream(2 * SLOTS, 1 << g, 1);
      quiesce();
    end
    stream(2 * SLOTS, 4'hF, 1);
    quiesce();
    // Full length, no gaps
    stream(SLOTS, 4'hF, DataFlits);
    quiesce();
    part_gap_max = 2;
    loc_gap_max  = 3;

    // Output stalled long enough that every slot fills and cut-through
    // cannot be used; then released, then random stalls
    phase    = "stall";
    out_mode = 3;
    stream(SLOTS, 4'hF, 0);
    wait_idle();
    repeat (300) @(negedge clk);
    out_mode = 0;
    quiesce();
    for (int k = 0; k < 4; k++) begin
      fork
        stream(6, 4'hF, 0);
        begin
          repeat (k * 40 + 20) @(negedge clk);
          out_mode = 3;
          repeat (200) @(negedge clk);
          out_mode = 1;
        end
      join
      quiesce();
    end
    out_mode = 0;

    // A sequence that lacks an input holds back its own group only
    phase = "independent";
    for (int g = 0; g < WnRedGroups; g++) begin
      gen_inputs(g, gen_next[g], 0, list);
      e = build_exp(g, gen_next[g], list);
      pend[g].push_back(e);
      gen_next[g]++;
      p = list.pop_back();
      push_inputs(list, 1);
      stream(SLOTS - 1, 4'hF & ~(1 << g), 0);
      for (int o = 0; o < WnRedGroups; o++) begin
        if (o != g) begin
          stream(SLOTS, 1 << o, 0);
        end
      end
      quiesce(1 << g);
      check(pend[g].size() == 1, $sformatf("group %0d: a packet came out with an input missing",
                                           g));
      send_alone(p);
      quiesce();
    end

    // Inputs that are dropped
    phase = "drops";
    for (int g = 0; g < WnRedGroups; g++) begin
      // Other generation
      p = extra_input(g, cons_base[g], !group[g].member, 1, WnRedErrGen);
      p.gen = int'(group[g].gen) ^ 1;
      expect_event(WnRedErrGen, p);
      send_alone(p);
      p = extra_input(g, cons_base[g], 1, 2, WnRedErrGen);
      p.gen = int'(group[g].gen) ^ 2;
      expect_event(WnRedErrGen, p);
      send_alone(p);
      // Other root
      p = extra_input(g, cons_base[g], !group[g].member, 1, WnRedErrRoot);
      p.root_x = wrap(p.root_x + 1, NX);
      expect_event(WnRedErrRoot, p);
      send_alone(p);
      p = extra_input(g, cons_base[g], 1, 0, WnRedErrRoot);
      p.root_y = wrap(p.root_y + 1, NY);
      expect_event(WnRedErrRoot, p);
      send_alone(p);
      // Outside the window: just beyond, far beyond, behind
      p = extra_input(g, cons_base[g] + SLOTS, 1, 3, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
      p = extra_input(g, cons_base[g] + 128, !group[g].member, 0, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
      p = extra_input(g, cons_base[g] + 255, 1, 1, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
`ifdef TB_RED_PROBE
      for (int off = SLOTS; off < 256; off++) begin
        p = extra_input(g, cons_base[g] + off, 1, 3, WnRedErrSlot);
        expect_event(WnRedErrSlot, p);
        send_alone(p);
        if (seen_ev.size() == 0)
          $display("PROBE %s g%0d base %0d off %0d: no event", name, g, cons_base[g], off);
        match_events();
      end
`endif
      quiesce();
      // Too many inputs once the sequence is out
      one_seq(g, 0, 1);
      quiesce();
      p = extra_input(g, cons_base[g] - 1, 1, 0, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
      one_seq(g, 0, 1);
      quiesce();
    end
    // Too many inputs and a slot holding another sequence, output stalled
    for (int g = 0; g < WnRedGroups; g++) begin
      int s;
      out_mode = 3;
      s = gen_next[g];
      one_seq(g, 0, 1);
      one_seq(g, 0, 1);
      one_seq(g, 0, 1);
      wait_idle();
      p = extra_input(g, s + 2, 1, 1, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
      p = extra_input(g, s + 1, !group[g].member, 0, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
      // Beyond the window wherever the engine's oldest slot is: the slots
      // whose packets went into the output buffer may be free already, so
      // s + red_slots can be inside it
      p = extra_input(g, gen_next[g] + SLOTS, 1, 2, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
      p = extra_input(g, gen_next[g] + SLOTS + 1, 1, 3, WnRedErrSlot);
      expect_event(WnRedErrSlot, p);
      send_alone(p);
      out_mode = 1;
      quiesce();
      out_mode = 0;
      // The window goes on past the sequences that were dropped
      stream(SLOTS + 2, 1 << g, 0);
      quiesce();
    end
    // Disabled group: dropped with GEN, then enabled with a new generation
    for (int g = 0; g < WnRedGroups; g++) begin
      group[g].enable = 1'b0;
      repeat (10) @(negedge clk);
      p = extra_input(g, 0, 1, 1, WnRedErrGen);
      expect_event(WnRedErrGen, p);
      send_alone(p);
      if (group[g].member) begin
        p = extra_input(g, cons_base[g], 0, 0, WnRedErrGen);
        expect_event(WnRedErrGen, p);
        send_alone(p);
      end
      abort_group(g);
      quiesce();
      stream(3, 1 << g, 0);
      quiesce();
    end

    // Inputs that disagree with the first of their sequence, and SLVERR
    phase = "mismatch";
    for (int g = 0; g < WnRedGroups; g++) begin
      for (int m = 0; m < 4; m++) begin
        int n;
        gen_inputs(g, gen_next[g], (m == 2) ? ((DataFlits > 1) ? DataFlits - 1 : 1) : 0, list);
        n = list.size();
        case (m)
          0: list[n-1].addr = list[n-1].addr + FlitBytes;
          1: list[n-1].bytes = list[n-1].bytes - 4;
          2: begin
            // One data flit more or less than the first input
            if (list[n-1].len > 2) begin
              void'(list[n-1].data.pop_back());
              void'(list[n-1].be.pop_back());
              list[n-1].len--;
            end else begin
              list[n-1].data.push_back({Lanes{$urandom()}});
              list[n-1].be.push_back('1);
              list[n-1].len++;
            end
            list[n-1].bytes = (list[n-1].len - 1) * FlitBytes;
          end
          default: begin
            // SLVERR input, with lanes partly enabled
            list[n-1].resp = WnRespSlverr;
            list[n-1].be[0][3:0] = 4'h3;
          end
        endcase
        if (m < 3) list[n-1].kind = WnRedErrMismatch;
        e = build_exp(g, gen_next[g], list);
        pend[g].push_back(e);
        gen_next[g]++;
        // The first input alone, then the rest
        send_alone(list.pop_front());
        push_inputs(list, 0);
        quiesce();
      end
      // SLVERR first input
      gen_inputs(g, gen_next[g], 0, list);
      list[0].resp = WnRespSlverr;
      e = build_exp(g, gen_next[g], list);
      pend[g].push_back(e);
      gen_next[g]++;
      send_alone(list.pop_front());
      push_inputs(list, 1);
      quiesce();
      stream(2, 1 << g, 0);
      quiesce();
    end

    // Abort with slots partly filled, then a new generation
    phase = "abort";
    for (int g = 0; g < WnRedGroups; g++) begin
      int old_gen;
      for (int s = 0; s < 2; s++) begin
        gen_inputs(g, gen_next[g] + s, 0, list);
        void'(list.pop_back());
        if (s == 1 && list.size() > 1) void'(list.pop_back());
        push_inputs(list, 1);
      end
      wait_idle();
      repeat (50) @(negedge clk);
      old_gen = int'(group[g].gen);
      abort_group(g);
      // Inputs of the old generation are dropped
      p = extra_input(g, 0, 1, 0, WnRedErrGen);
      p.gen = old_gen;
      expect_event(WnRedErrGen, p);
      send_alone(p);
      if (group[g].member) begin
        p = extra_input(g, 1, 0, 0, WnRedErrGen);
        p.gen = old_gen;
        expect_event(WnRedErrGen, p);
        send_alone(p);
      end
      quiesce();
      out_mode = 1;
      stream(SLOTS + 2, 1 << g, 0);
      quiesce();
      out_mode = 0;
    end
    // Abort with sequences complete behind a stalled output and one partly
    // filled. What was already complete may still come out in the old
    // generation (its receivers drop it); nothing else may, and the new
    // generation must start clean.
    for (int g = 0; g < WnRedGroups; g++) begin
      out_mode = 3;
      one_seq(g, 0, 1);
      one_seq(g, 0, 1);
      gen_inputs(g, gen_next[g], 0, list);
      void'(list.pop_back());
      push_inputs(list, 1);
      wait_idle();
      repeat (50) @(negedge clk);
      stale_gen[g]  = int'(group[g].gen);
      stale_left[g] = pend[g].size();
      stale_copy[g] = 0;
      pend[g].delete();
      abort_group(g);
      out_mode = 1;
      stream(SLOTS + 2, 1 << g, 0);
      quiesce();
      stale_gen[g] = -1;
      out_mode     = 0;
    end

    // Abort in the cycle that the root's first copy is taken. Group 2 fills
    // the stalled output first, so that the root's sequence is not cut
    // through and waits for the forwarder. No copy of it may come out.
    phase    = "abort on copy";
    out_mode = 3;
    stream(2, 4'h4, 0);
    wait_idle();
    one_seq(0, 0, 1);
    wait_idle();
    pend[0].delete();
    out_mode = 0;
    abort_on_copy(0);
    quiesce();
    out_mode = 1;
    stream(SLOTS + 2, 4'h1, 0);
    quiesce();
    out_mode = 0;

    // Nodes with one input: the end of a branch (its own contribution
    // alone) and a tile that is no member with one child
    phase = "single";
    group[2].enable = 1'b0;
    group[3].enable = 1'b0;
    repeat (5) @(negedge clk);
    group[2].inputs = 3'd1;
    group[3].inputs = 3'd1;
    abort_group(2);
    abort_group(3);
    stream(2 * SLOTS, 4'hC, 1);
    quiesce();
    out_mode = 1;
    noise    = 1;
    stream(2 * SLOTS, 4'hF, 0);
    quiesce();

    // Network reset with slots partly filled: everything lost, counts from 0
    phase = "reset";
    for (int g = 0; g < WnRedGroups; g++) begin
      gen_inputs(g, gen_next[g], 0, list);
      if (list.size() > 1) void'(list.pop_back());
      else list.delete();
      push_inputs(list, 1);
    end
    wait_idle();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    part_sent = 0;
    part_ret  = 0;
    for (int g = 0; g < WnRedGroups; g++) begin
      cons_base[g] = 0;
      gen_next[g]  = 0;
    end
    rst_n = 1'b1;
    repeat (10) @(negedge clk);

    // All groups together once more, past sequence 255
    phase    = "final";
    out_mode = 1;
    stream(270, 4'hF, 0);
    quiesce();
    noise = 0;

    check(early_data == 0, $sformatf({"out_data_valid_o high in %0d cycles with no header ",
                                      "taken whose data were due"}, early_data));
    check(part_ret == part_sent, $sformatf("%0d partial credits not returned",
                                           part_sent - part_ret));
    $display("%s: %0d packets checked (%0d of aborted generations), sequences up to %0d, %0d %s",
             name, packets_seen, stale_seen, max_seq, cycle, "cycles");
    done_o = 1;
  end

endmodule

module tb_reduce;
  localparam int NumCfgs = 6;

  int passed[NumCfgs];
  int failed[NumCfgs];
  bit done[NumCfgs];

  // 128-bit flits on 8 x 8: two map rows per copy, so the root sends bands
  tb_reduce_cfg #(
      .FW   (128),
      .SLOTS(4),
      .NX   (8),
      .NY   (8),
      .TX   (3),
      .TY   (5),
      .Seed (11)
  ) u_c0 (
      .passed_o(passed[0]),
      .failed_o(failed[0]),
      .done_o  (done[0])
  );

  tb_reduce_cfg #(
      .FW   (512),
      .SLOTS(16),
      .NX   (4),
      .NY   (4),
      .TX   (0),
      .TY   (3),
      .Seed (23)
  ) u_c1 (
      .passed_o(passed[1]),
      .failed_o(failed[1]),
      .done_o  (done[1])
  );

  tb_reduce_cfg #(
      .FW   (256),
      .SLOTS(8),
      .NX   (5),
      .NY   (3),
      .TX   (4),
      .TY   (0),
      .Seed (37)
  ) u_c2 (
      .passed_o(passed[2]),
      .failed_o(failed[2]),
      .done_o  (done[2])
  );

  // The other corners: 128-bit flits with 16 slots on 4 x 4 (four map rows
  // per copy), 512-bit flits with 4 slots on 16 x 16 at the far corner
  tb_reduce_cfg #(
      .FW   (128),
      .SLOTS(16),
      .NX   (4),
      .NY   (4),
      .TX   (1),
      .TY   (2),
      .Seed (41)
  ) u_c3 (
      .passed_o(passed[3]),
      .failed_o(failed[3]),
      .done_o  (done[3])
  );

  tb_reduce_cfg #(
      .FW   (512),
      .SLOTS(4),
      .NX   (16),
      .NY   (16),
      .TX   (15),
      .TY   (15),
      .Seed (53)
  ) u_c4 (
      .passed_o(passed[4]),
      .failed_o(failed[4]),
      .done_o  (done[4])
  );

  // 128-bit flits on 16 x 16: one map row per copy, up to 16 copies
  tb_reduce_cfg #(
      .FW   (128),
      .SLOTS(8),
      .NX   (16),
      .NY   (16),
      .TX   (7),
      .TY   (0),
      .Seed (67)
  ) u_c5 (
      .passed_o(passed[5]),
      .failed_o(failed[5]),
      .done_o  (done[5])
  );

  initial begin
    int p;
    int f;
    wait (done[0] && done[1] && done[2] && done[3] && done[4] && done[5]);
    p = 0;
    f = 0;
    for (int c = 0; c < NumCfgs; c++) begin
      p += passed[c];
      f += failed[c];
    end
    $display("%0d passed, %0d failed", p, f);
    if (f != 0) $fatal(1);
    $finish;
  end

  initial begin
    int p;
    int f;
    repeat (2_000_000) @(posedge u_c0.clk);
    p = 0;
    f = 1;
    for (int c = 0; c < NumCfgs; c++) begin
      p += passed[c];
      f += failed[c];
      if (!done[c]) $display("FAIL: watchdog, configuration %0d not done", c);
    end
    $display("%0d passed, %0d failed", p, f);
    $fatal(1);
  end

endmodule
