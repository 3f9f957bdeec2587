// ============================================================================
// tb_rob.sv : initiator port and ROB loopback against a reference model
// ============================================================================

module tb_rob;
  import wn_pkg::*;
  import wn_build_pkg::*;

  // --------------------------------------------------------------------------
  // Build constants
  // --------------------------------------------------------------------------

  localparam int DataBits = Cfg.axi_data_width;
  localparam int StrbBits = DataBits / 8;
  localparam int WordBytes = StrbBits;
  localparam int FlitBytes = Cfg.flit_width / 8;
  localparam int LocalBits = Cfg.local_addr_width;
  localparam int MaxWords = 256 / WordBytes;
  localparam int MaxSize = $clog2(WordBytes);
  localparam int NumIds = 4;
  localparam int PageBytes = 4096;
  localparam int ReadPages = 4;
  localparam int WritePages = 3;
  localparam int WritePageBase = 2048;
  localparam logic [63:0] McastBase = 64'hC0_0000_0000;
  localparam logic [63:0] McastMask = 64'hFF_0000_0000;
  localparam int McastWindows = 3;
  // Reduction windows: group 0 takes the lower half of the A0 prefix and
  // group 1, tried after it, the whole prefix. Group 2 (A1) is enabled but
  // never active, and group 3 is disabled over multicast window 0. A
  // multicast entry below the others covers the A0 prefix too, and loses
  // to the reduction windows.
  localparam logic [63:0] RedBase = 64'hA0_0000_0000;
  localparam logic [63:0] RedBase2 = 64'hA1_0000_0000;
  localparam logic [63:0] RedHalf = 64'h00_8000_0000;
  localparam int RedV = wn_pkg::red_window(Cfg);
  localparam int NumTiles = Cfg.num_x * Cfg.num_y;
  localparam logic [3:0] OwnX = 4'(Cfg.num_x / 2);
  localparam logic [3:0] OwnY = 4'(Cfg.num_y - 1);
  localparam int Timeout = 400000;

  int unsigned seed = 1;
  int          num_bursts = 1500;
  bit          perf = 0;
  int          write_percent = 50;
  int          net_resets = 2;
  int          passed = 0;
  int          failed = 0;
  int          cycle = 0;

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return urange(0, 99) < percent;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", tick, what);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Memory contents and target errors
  // --------------------------------------------------------------------------

  function automatic logic [7:0] pattern(input int tile, input longint addr);
    logic [31:0] mix;
    mix = 32'(addr) * 32'h9E37_79B1 + 32'(tile) * 32'h85EB_CA6B;
    return mix[31:24] ^ mix[7:0];
  endfunction

  // Some blocks answer with an error status, decided per tile and block
  function automatic wn_resp_e poison(input int tile, input longint addr);
    logic [31:0] mix;
    if (perf) return WnRespOkay;
    mix = (32'(addr >> 8) * 32'h2545_F491) ^ (32'(tile) * 32'h27D4_EB2D) ^ seed;
    mix = mix ^ (mix >> 15);
    if (mix[7:0] < 8'd6) return WnRespSlverr;
    if (mix[7:0] < 8'd10) return WnRespDecerr;
    return WnRespOkay;
  endfunction

  function automatic wn_resp_e worse(input wn_resp_e a, input wn_resp_e b);
    if (a == WnRespDecerr || b == WnRespDecerr) return WnRespDecerr;
    if (a == WnRespSlverr || b == WnRespSlverr) return WnRespSlverr;
    return WnRespOkay;
  endfunction

  // Tile memory as seen at the target, and the model's expectation
  logic [7:0] target_mem[longint];
  logic [7:0] model_mem [longint];

  function automatic longint mem_key(input int tile, input longint addr);
    return (longint'(tile) << 40) | addr;
  endfunction

  // --------------------------------------------------------------------------
  // AXI beat addresses
  // --------------------------------------------------------------------------

  function automatic longint beat_addr(input longint start, input int size, input int len,
                                       input int burst, input int beat);
    longint step;
    longint window;
    longint wrap_base;
    step = longint'(1) << size;
    if (burst == WnBurstFixed) return start;
    if (burst == WnBurstWrap) begin
      window    = step * (len + 1);
      wrap_base = start & ~(window - 1);
      return wrap_base + ((start - wrap_base + beat * step) % window);
    end
    if (beat == 0) return start;
    return (start & ~(step - 1)) + beat * step;
  endfunction

  // --------------------------------------------------------------------------
  // Bursts and expectations
  // --------------------------------------------------------------------------

  typedef enum int {
    KindNet,
    KindDecode,
    KindOutside,
    KindMcast,
    KindRed
  } kind_e;

  // Window 0 holds a random set, window 1 every tile and window 2 none
  logic [WnMaxTiles-1:0] window_set[McastWindows];

  typedef struct {
    int          seq;
    bit          write;
    int          id;
    kind_e       kind;
    int          window;
    int          group;
    int          tile;
    logic [63:0] addr;
    longint      local_addr;
    int          len;
    int          size;
    int          burst;
  } burst_t;

  // A relaxed response belongs to a burst cut by a network reset, and may
  // also be SLVERR (with zero data)
  typedef struct {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] mask;
    wn_resp_e            resp;
    bit                  last;
    bit                  packet_end;
    int                  seq;
    bit                  relaxed;
  } r_exp_t;

  typedef struct {
    wn_resp_e resp;
    int       seq;
    bit       relaxed;
  } b_exp_t;

  // A contribution burst is admitted or refused at its decode, which the
  // testbench follows with its own count of the group's window
  typedef struct {
    burst_t item;
    int     packets;
    bit     bad[$];
  } red_burst_t;

  red_burst_t red_bursts[int];
  int         red_reads = 0;

  typedef struct {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    bit                  last;
  } w_beat_t;

  typedef struct {
    longint                addr;
    int                    tile;
    int                    beats;
    int                    size;
    int                    burst;
    bit                    last;
    int                    seq;
    bit                    mcast;
    logic [WnMaxTiles-1:0] left;
    int                    total;
    bit                    red;
    int                    group;
    bit                    bad;
  } pkt_exp_t;

  pkt_exp_t pkt_expect            [     2]  [$];
  burst_t   ar_queue              [     $];
  burst_t   aw_queue              [     $];
  w_beat_t  w_queue               [     $];
  r_exp_t   r_expect              [NumIds]  [$];
  b_exp_t   b_expect              [NumIds]  [$];
  int       expect_decode = 0;
  int       expect_mcast_read = 0;
  int       sent_errors = 0;
  int       next_seq = 0;
  bit       accepted              [int];

  // Writer of each byte's final value, and the bytes left unknown because the
  // burst that would write them last was cut by a network reset
  int       last_writer           [longint];
  bit       unknown               [longint];
  longint   written               [int]     [$];

  function automatic int tile_index(input int x, input int y);
    return y * Cfg.num_x + x;
  endfunction

  int perf_block[2][NumIds];

  function automatic void make_burst(output burst_t item, input bit write);
    int step;
    int total;
    int start;
    int page;
    int x;
    int y;
    int choice;

    item.seq    = next_seq++;
    item.write  = write;
    item.window = 0;
    item.group  = 0;
    item.id     = urange(0, NumIds - 1);
    item.size   = urange(0, MaxSize);
    step        = 1 << item.size;
    choice      = urange(0, 99);
    item.burst  = (choice < 55) ? WnBurstIncr : (choice < 78) ? WnBurstWrap : WnBurstFixed;

    if (item.burst == WnBurstWrap) begin
      item.len = (1 << urange(1, 4)) - 1;
    end else if (chance(15)) begin
      item.len = urange(0, 255);
    end else begin
      item.len = urange(0, 15);
    end
    total = step * (item.len + 1);
    if (item.burst == WnBurstIncr && total > PageBytes) begin
      item.len = PageBytes / step - 1;
      total    = PageBytes;
    end

    if (item.burst == WnBurstIncr) begin
      start = urange(0, (PageBytes - total) / step) * step;
      if (chance(40)) start += urange(0, step - 1);
    end else if (item.burst == WnBurstWrap) begin
      start = urange(0, PageBytes / step - 1) * step;
    end else begin
      start = urange(0, PageBytes / step - 1) * step;
      if (chance(40)) start += urange(0, step - 1);
    end

    page = write ? (WritePageBase + item.id * WritePages + urange(0, WritePages - 1)) :
        urange(0, ReadPages - 1);
    x = urange(0, Cfg.num_x - 1);
    y = urange(0, Cfg.num_y - 1);
    if (chance(25)) begin
      x = OwnX;
      y = OwnY;
    end
    item.tile       = tile_index(x, y);
    item.local_addr = longint'(page) * PageBytes + start;
    item.addr       = 64'(item.local_addr) | (64'(x) << LocalBits) | (64'(y) << (LocalBits + 4));

    // Whole aligned blocks at full width for the throughput run
    if (perf) begin
      item.size = MaxSize;
      item.burst = WnBurstIncr;
      item.len = 256 / WordBytes - 1;
      // Blocks are taken in turn, so the hazard hold never stalls the run
      page = write ? (WritePageBase + item.id * WritePages) : 0;
      item.local_addr = longint'(page) * PageBytes + longint'(perf_block[write][item.id]) * 256;
      perf_block[write][item.id] = (perf_block[write][item.id] + 1) % (WritePages * 16);
      item.addr = 64'(item.local_addr) | (64'(x) << LocalBits) | (64'(y) << (LocalBits + 4));
      item.kind = KindNet;
      return;
    end

    choice    = urange(0, 99);
    item.kind = KindNet;
    if (choice < 3) begin
      item.kind = KindOutside;
      item.addr = item.addr | (64'(urange(1, 'h3f)) << 32);
    end else if (choice < 7) begin
      item.kind   = KindMcast;
      item.window = (choice == 6) ? 2 : urange(0, 1);
      item.addr   = (item.addr & ~McastMask) | McastBase | (64'(item.window) << 32);
    end else if (choice < 9 && Cfg.num_x < 16) begin
      item.kind               = KindDecode;
      item.addr[LocalBits+:4] = 4'(urange(Cfg.num_x, 15));
    end else if (choice >= 10 && choice < 20) begin
      make_red(item);
    end
  endfunction

  // A contribution of a few blocks, mostly at full width, sometimes larger
  // than the window, narrow, or FIXED
  function automatic void make_red(ref burst_t item);
    int step;
    int total;
    int start;
    int choice;
    item.kind  = KindRed;
    choice     = urange(0, 99);
    item.group = (choice < 45) ? 0 : (choice < 88) ? 1 : 2;
    item.size  = chance(75) ? MaxSize : urange(0, MaxSize);
    step       = 1 << item.size;
    choice     = urange(0, 99);
    item.burst = (choice < 60) ? WnBurstIncr : (choice < 92) ? WnBurstWrap : WnBurstFixed;
    if (item.burst == WnBurstWrap) begin
      item.len = (1 << urange(1, 4)) - 1;
    end else if (chance(85)) begin
      item.len = urange(0, ((RedV == 0 ? 1 : RedV) * 256) / step - 1);
      if (item.len > 255) item.len = 255;
    end else begin
      item.len = urange(0, 255);
    end
    total = step * (item.len + 1);
    if (item.burst == WnBurstIncr && total > PageBytes) begin
      item.len = PageBytes / step - 1;
      total    = PageBytes;
    end
    if (item.burst == WnBurstIncr) begin
      start = urange(0, (PageBytes - total) / step) * step;
      if (chance(15)) start += urange(0, step - 1);
    end else begin
      start = urange(0, PageBytes / step - 1) * step;
    end
    item.local_addr = (item.local_addr & ~longint'(PageBytes - 1)) + start;
    item.tile       = tile_index(OwnX, OwnY);
    item.addr       = 64'(item.local_addr) | (64'(urange(0, 15)) << LocalBits) |
        (64'(urange(0, 7)) << (LocalBits + 4));
    if (item.group == 0) item.addr = item.addr | RedBase;
    else if (item.group == 1) item.addr = item.addr | RedBase | RedHalf;
    else item.addr = item.addr | RedBase2;
  endfunction

  // Strobes of a contribution lane are mostly all set or all clear, and a
  // few lanes are left partly set. The choice is made per lane, so narrow
  // beats of one lane agree.
  function automatic int lane_mode(input int seq, input longint lane);
    logic [31:0] mix;
    mix = (32'(seq) * 32'h9E37_79B1) ^ (32'(lane) * 32'h85EB_CA6B) ^ seed;
    mix = mix ^ (mix >> 13);
    mix = mix * 32'hC2B2_AE35;
    mix = mix ^ (mix >> 16);
    if ((32'(seq) * 32'h2545_F491 ^ seed) % 100 >= 25) return (mix % 100 < 85) ? 0 : 1;
    return (mix % 100 < 85) ? 0 : (mix % 100 < 97) ? 1 : 2;
  endfunction

  // Packets of one burst, cut as the specification gives: INCR and large WRAP
  // windows at block edges in beat order, small WRAP windows whole, FIXED
  // every 256 bytes of beat data. A local answer is one piece.
  // A write to a window with tiles goes to the network like a unicast write
  function automatic bit is_network(input burst_t item);
    if (item.kind == KindNet) return 1'b1;
    if (item.kind == KindRed) return item.write;
    return item.kind == KindMcast && item.write && window_set[item.window] != '0;
  endfunction

  function automatic bit starts_packet(input burst_t item, input int beat);
    int     step;
    longint addr;
    longint previous;
    step = 1 << item.size;
    if (beat == 0) return 1'b1;
    if (!is_network(item)) return 1'b0;
    if (item.burst == WnBurstFixed) return (beat % (256 / step)) == 0;
    if (item.burst == WnBurstWrap && step * (item.len + 1) <= 256) return 1'b0;
    addr     = beat_addr(item.local_addr, item.size, item.len, item.burst, beat);
    previous = beat_addr(item.local_addr, item.size, item.len, item.burst, beat - 1);
    return (addr >> 8) != (previous >> 8);
  endfunction

  function automatic void expect_packets(input burst_t item);
    pkt_exp_t pkt;
    int       step;
    step      = 1 << item.size;
    pkt.tile  = item.tile;
    pkt.size  = item.size;
    pkt.beats = 0;
    pkt.seq   = item.seq;
    pkt.mcast = (item.kind == KindMcast);
    pkt.left  = pkt.mcast ? window_set[item.window] : '0;
    pkt.total = $countones(pkt.left);
    pkt.red   = (item.kind == KindRed);
    pkt.group = item.group;
    pkt.bad   = 1'b0;
    for (int k = 0, index = 0; k <= item.len; k++) begin
      if (starts_packet(item, k)) begin
        if (k != 0) pkt_expect[item.write].push_back(pkt);
        if (pkt.red) pkt.bad = red_bursts[item.seq].bad[index++];
        pkt.addr = beat_addr(item.local_addr, item.size, item.len, item.burst, k);
        pkt.beats = 0;
        pkt.burst = (item.burst == WnBurstWrap && step * (item.len + 1) > 256) ?
            WnBurstIncr : item.burst;
        pkt.last = 1'b0;
      end
      pkt.beats++;
    end
    pkt.last = 1'b1;
    pkt_expect[item.write].push_back(pkt);
  endfunction

  // Expected responses and memory effect of one burst, from the AXI rules
  function automatic void expect_burst(input burst_t item);
    wn_resp_e status;
    wn_resp_e local_status;
    w_beat_t  beat;
    r_exp_t   r_beat;
    longint   addr;
    longint   top;

    local_status = (item.kind == KindMcast || item.kind == KindRed) ? WnRespSlverr : WnRespDecerr;
    status       = WnRespOkay;
    if (item.kind == KindDecode || item.kind == KindOutside) expect_decode++;
    if ((item.kind == KindMcast || item.kind == KindRed) && !is_network(item)) expect_mcast_read++;
    if (item.kind == KindRed && !item.write) red_reads++;
    if (item.kind == KindRed && item.write) begin
      expect_red(item);
      return;
    end
    if (is_network(item)) expect_packets(item);

    for (int k = 0; k <= item.len; k++) begin
      wn_resp_e beat_status;
      addr        = beat_addr(item.local_addr, item.size, item.len, item.burst, k);
      top         = addr | ((longint'(1) << item.size) - 1);
      beat_status = local_status;
      if (item.kind == KindNet) beat_status = poison(item.tile, addr);
      if (is_network(item) && item.kind == KindMcast) begin
        beat_status = WnRespOkay;
        for (int t = 0; t < NumTiles; t++) begin
          if (window_set[item.window][t]) beat_status = worse(beat_status, poison(t, addr));
        end
      end
      status = worse(status, beat_status);
      if (item.write) begin
        beat.data = '0;
        beat.strb = '0;
        beat.last = (k == item.len);
        for (longint b = addr; b <= top; b++) begin
          int lane;
          lane                 = int'(b % WordBytes);
          beat.data[lane*8+:8] = 8'(rnd());
          beat.strb[lane]      = chance(75);
          if (beat.strb[lane] && is_network(item)) begin
            int first;
            int stop;
            first = (item.kind == KindNet) ? item.tile : 0;
            stop  = (item.kind == KindNet) ? item.tile + 1 : NumTiles;
            for (int t = first; t < stop; t++) begin
              bit dest;
              dest = (item.kind == KindNet) || window_set[item.window][t];
              if (dest && poison(t, addr) == WnRespOkay) begin
                model_mem[mem_key(t, b)]   = beat.data[lane*8+:8];
                last_writer[mem_key(t, b)] = item.seq;
                written[item.seq].push_back(mem_key(t, b));
              end
            end
          end
        end
        w_queue.push_back(beat);
      end else begin
        r_beat.data       = '0;
        r_beat.mask       = '0;
        r_beat.resp       = beat_status;
        r_beat.last       = (k == item.len);
        r_beat.seq        = item.seq;
        r_beat.relaxed    = 1'b0;
        r_beat.packet_end = (k == item.len) || starts_packet(item, k + 1);
        for (longint b = addr; b <= top; b++) begin
          int lane;
          lane              = int'(b % WordBytes);
          r_beat.mask[lane] = 1'b1;
          if (beat_status == WnRespOkay) r_beat.data[lane*8+:8] = pattern(item.tile, b);
        end
        r_expect[item.id].push_back(r_beat);
      end
    end
    if (item.write) b_expect[item.id].push_back('{resp: status, seq: item.seq, relaxed: 1'b0});
  endfunction

  // A contribution burst as if admitted: its packets, and each packet that
  // has a partly set lane is SLVERR and writes nothing. The others are the
  // result of a group of one member, written at the contribution's own
  // local address in this tile. A refusal at the decode takes it back.
  function automatic void expect_red(input burst_t item);
    red_burst_t                red;
    w_beat_t                   beat;
    longint                    addr;
    longint                    top;
    int                        index;
    int                        lanes     [int] [longint];
    logic       [7:0]          bytes     [int] [longint];
    wn_resp_e                  status;
    int                        own;

    own       = tile_index(OwnX, OwnY);
    red.item  = item;
    index     = -1;
    for (int k = 0; k <= item.len; k++) begin
      if (starts_packet(item, k)) index++;
      addr      = beat_addr(item.local_addr, item.size, item.len, item.burst, k);
      top       = addr | ((longint'(1) << item.size) - 1);
      beat.data = '0;
      beat.strb = '0;
      beat.last = (k == item.len);
      for (longint b = addr; b <= top; b++) begin
        int lane;
        int mode;
        lane                 = int'(b % WordBytes);
        beat.data[lane*8+:8] = 8'(rnd());
        mode                 = lane_mode(item.seq, b >> 2);
        beat.strb[lane]      = (mode == 0) || (mode == 2 && chance(50));
        if (!lanes.exists(index) || !lanes[index].exists(b >> 2)) lanes[index][b>>2] = 0;
        if (beat.strb[lane]) begin
          lanes[index][b>>2]++;
          bytes[index][b] = beat.data[lane*8+:8];
        end
      end
      w_queue.push_back(beat);
    end
    red.packets = index + 1;
    status      = WnRespOkay;
    for (int n = 0; n < red.packets; n++) begin
      bit     bad;
      int     counts[longint];
      bad    = 1'b0;
      counts = lanes[n];
      foreach (counts[lane]) if (counts[lane] != 0 && counts[lane] != 4) bad = 1'b1;
      red.bad.push_back(bad);
      if (bad) status = WnRespSlverr;
      if (!bad && bytes.exists(n)) begin
        logic [7:0] values[longint];
        values = bytes[n];
        foreach (values[b]) begin
          model_mem[mem_key(own, b)]   = values[b];
          last_writer[mem_key(own, b)] = item.seq;
          written[item.seq].push_back(mem_key(own, b));
        end
      end
    end
    red_bursts[item.seq] = red;
    expect_packets(item);
    b_expect[item.id].push_back('{resp: status, seq: item.seq, relaxed: 1'b0});
  endfunction

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            net_ready = 1'b0;
  logic                            net_up = 1'b0;
  ini_req_t                        axi_req;
  ini_resp_t                       axi_resp;
  wn_mc_entry_t  [WnMcEntries-1:0] mc_table;
  wn_err_event_t [            1:0] err_event;
  wn_red_window_t [WnRedGroups-1:0] red_window;
  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq = '0;
  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] red_done = '0;
  wn_red_event_t                   red_event;

  logic                            req_hdr_valid;
  logic                            req_hdr_ready;
  wn_pkt_hdr_t                     req_hdr;
  logic                            req_data_valid;
  logic                            req_data_ready;
  logic          [   DataBits-1:0] req_data;
  logic          [   StrbBits-1:0] req_be;
  logic                            req_last;
  logic                            rsp_hdr_valid;
  logic                            rsp_hdr_ready;
  wn_pkt_hdr_t                     rsp_hdr;
  logic                            rsp_data_valid;
  logic                            rsp_data_ready;
  logic          [   DataBits-1:0] rsp_data;
  logic          [   StrbBits-1:0] rsp_be;
  logic                            rsp_last;

  always #5 clk = !clk;

  int tick = 0;

  always @(posedge clk) tick <= tick + 1;

  // The register block hands over each entry as its set of tiles
  always_comb begin
    mc_table = '0;
    for (int w = 0; w < McastWindows; w++) begin
      mc_table[3+w].enable = 1'b1;
      mc_table[3+w].base   = McastBase | (64'(w) << 32);
      mc_table[3+w].mask   = McastMask;
      mc_table[3+w].map    = window_set[w];
    end
    mc_table[2].enable = 1'b1;
    mc_table[2].base   = RedBase;
    mc_table[2].mask   = McastMask;
    mc_table[2].map    = window_set[1];
  end

  always_comb begin
    red_window         = '0;
    red_window[0]      = '{enable: 1'b1, active: 1'b1, gen: 2'd1, base: RedBase,
                           mask: McastMask | RedHalf};
    red_window[1]      = '{enable: 1'b1, active: 1'b1, gen: 2'd2, base: RedBase, mask: McastMask};
    red_window[2]      = '{enable: 1'b1, active: 1'b0, gen: 2'd3, base: RedBase2,
                           mask: McastMask};
    red_window[3]      = '{enable: 1'b0, active: 1'b1, gen: 2'd0, base: McastBase,
                           mask: McastMask};
  end

  wn_ni_init #(
      .Cfg       (Cfg),
      .ini_req_t (ini_req_t),
      .ini_resp_t(ini_resp_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tile_x_i        (OwnX),
      .tile_y_i        (OwnY),
      .harvest_i       (harvest_map(Cfg, '0, '0)),
      .net_ready_i     (net_ready),
      .net_up_i        (net_up),
      .mc_room_i       (1'b1),
      .axi_req_i       (axi_req),
      .axi_resp_o      (axi_resp),
      .mc_table_i      (mc_table),
      .qos_thresh_i    (4'd8),
      .err_event_o     (err_event),
      .red_window_i    (red_window),
      .red_seq_i       (red_seq),
      .red_done_i      (red_done),
      .red_event_o     (red_event),
      .req_hdr_valid_o (req_hdr_valid),
      .req_hdr_ready_i (req_hdr_ready),
      .req_hdr_o       (req_hdr),
      .req_data_valid_o(req_data_valid),
      .req_data_ready_i(req_data_ready),
      .req_data_o      (req_data),
      .req_be_o        (req_be),
      .req_last_o      (req_last),
      .rsp_hdr_valid_i (rsp_hdr_valid),
      .rsp_hdr_ready_o (rsp_hdr_ready),
      .rsp_hdr_i       (rsp_hdr),
      .rsp_data_valid_i(rsp_data_valid),
      .rsp_data_ready_o(rsp_data_ready),
      .rsp_data_i      (rsp_data),
      .rsp_be_i        (rsp_be),
      .rsp_last_i      (rsp_last)
  );

  // --------------------------------------------------------------------------
  // AXI manager
  // --------------------------------------------------------------------------

  // Handshake rates; the throughput run sets every one to 100
  int ready_percent = 70;
  int valid_percent = 60;
  int serve_percent = 60;
  int delay_max = 80;

  int ar_seq = -1;
  int aw_seq = -1;
  // Sequence of the AW on the port, changed with the port's signals
  int aw_shown = -1;

  initial begin
    axi_req = '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // AR
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        check(net_ready && net_up, "AR accepted while the network is in reset");
        accepted[ar_seq] = 1'b1;
        axi_req.ar_valid <= 1'b0;
      end
      if ((!axi_req.ar_valid || axi_resp.ar_ready) && ar_queue.size() != 0 && chance(
              valid_percent
          )) begin
        burst_t item;
        item   = ar_queue.pop_front();
        ar_seq = item.seq;
        axi_req.ar_valid <= 1'b1;
        axi_req.ar.id    <= 6'(item.id);
        axi_req.ar.addr  <= 40'(item.addr);
        axi_req.ar.len   <= 8'(item.len);
        axi_req.ar.size  <= 3'(item.size);
        axi_req.ar.burst <= 2'(item.burst);
        axi_req.ar.lock  <= chance(10);
        axi_req.ar.cache <= 4'(urange(0, 15));
        axi_req.ar.prot  <= 3'(urange(0, 7));
        axi_req.ar.qos   <= 4'(urange(0, 15));
      end

      // AW
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        check(net_ready && net_up, "AW accepted while the network is in reset");
        accepted[aw_seq] = 1'b1;
        axi_req.aw_valid <= 1'b0;
      end
      if (axi_req.w_valid && axi_resp.w_ready) begin
        check(net_ready && net_up, "W accepted while the network is in reset");
      end
      if ((!axi_req.aw_valid || axi_resp.aw_ready) && aw_queue.size() != 0 && chance(
              valid_percent
          )) begin
        burst_t item;
        item   = aw_queue.pop_front();
        aw_seq = item.seq;
        aw_shown <= item.seq;
        axi_req.aw_valid <= 1'b1;
        axi_req.aw.id    <= 6'(item.id);
        axi_req.aw.addr  <= 40'(item.addr);
        axi_req.aw.len   <= 8'(item.len);
        axi_req.aw.size  <= 3'(item.size);
        axi_req.aw.burst <= 2'(item.burst);
        axi_req.aw.lock  <= chance(10);
        axi_req.aw.cache <= 4'(urange(0, 15));
        axi_req.aw.prot  <= 3'(urange(0, 7));
        axi_req.aw.qos   <= 4'(urange(0, 15));
      end

      // W, driven ahead of AW where it can be
      if (axi_req.w_valid && axi_resp.w_ready) axi_req.w_valid <= 1'b0;
      if ((!axi_req.w_valid || axi_resp.w_ready) && w_queue.size() != 0 && chance(
              valid_percent + 20
          )) begin
        w_beat_t beat;
        beat = w_queue.pop_front();
        axi_req.w_valid <= 1'b1;
        axi_req.w.data  <= beat.data;
        axi_req.w.strb  <= beat.strb;
        axi_req.w.last  <= beat.last;
      end

      axi_req.r_ready <= chance(ready_percent);
      axi_req.b_ready <= chance(ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Reduction windows
  // --------------------------------------------------------------------------

  // Network half: stamped and result counts of groups 0 and 1. Results
  // arrive with the acks, in any order, and the count advances in sequence
  // order. Group 2 is never active and its counts wander.
  int         stamp       [WnRedGroups];
  int         done_count  [WnRedGroups];
  bit         arrived     [WnRedGroups] [int];
  int         phantom_due = -1;
  int         phantom     [WnRedGroups] [$];
  int         late_due = -1;
  int         late_stamps = 0;
  int         late_raised = 0;

  initial begin
    for (int g = 0; g < WnRedGroups; g++) begin
      stamp[g]      = 0;
      done_count[g] = 0;
    end
  end

  function automatic void red_arrive(input int group, input int seq);
    arrived[group][seq] = 1'b1;
    while (arrived[group].exists(done_count[group])) begin
      arrived[group].delete(done_count[group]);
      done_count[group] = (done_count[group] + 1) % 256;
    end
  endfunction

  // The counts start again from a value of the testbench's choosing, with up
  // to two older contributions whose results arrive later, as after a tile
  // reset alone. The port must take the counts while it is closed.
  function automatic void red_seed(input int group, input int count, input int owed);
    stamp[group]      = count;
    done_count[group] = (count - owed + 256) % 256;
    arrived[group].delete();
    phantom[group].delete();
    for (int k = 0; k < owed; k++) phantom[group].push_back((done_count[group] + k) % 256);
  endfunction

  always @(posedge clk) begin
    // A contribution cut by the reset is stamped late, often after the port
    // has reopened, and its result arrives with the other owed ones
    if (late_due >= 0 && tick >= late_due) begin
      for (int g = 0; g < 2; g++) begin
        phantom[g].push_back(stamp[g]);
        stamp[g] = (stamp[g] + 1) % 256;
        late_stamps++;
      end
      late_due = -1;
    end

    if (phantom_due >= 0 && tick >= phantom_due && late_due < 0) begin
      for (int g = 0; g < WnRedGroups; g++) begin
        while (phantom[g].size() != 0) red_arrive(g, phantom[g].pop_front());
      end
      phantom_due = -1;
    end
    for (int g = 0; g < 2; g++) begin
      red_seq[g]  <= WnRedSeqBits'(stamp[g]);
      red_done[g] <= WnRedSeqBits'(done_count[g]);
    end
    red_seq[2]  <= WnRedSeqBits'($urandom);
    red_done[2] <= WnRedSeqBits'($urandom);
    red_seq[3]  <= '0;
    red_done[3] <= '0;
  end

  // The port's view of each window: the admitted count, which follows the
  // stamped count while the port is closed or the group inactive, and is
  // raised to a stamped count up to 127 ahead of it at any time. Each AW is
  // decoded in port order, and a burst to a window is admitted or refused
  // there from the packets the testbench cut it into.
  int         model_issued  [WnRedGroups];
  int         decode_wait   [$];
  bit         decode_stale  [int];
  int         red_admitted = 0;
  int         red_refused = 0;
  int         red_refused_room = 0;
  int         red_refused_idle = 0;
  int         red_refused_fixed = 0;
  int         red_packets = 0;
  int         red_lane_packets = 0;
  int         red_narrow = 0;

  typedef struct {
    int group;
    int seq;
    int burst;
    bit optional;
  } red_exp_t;

  red_exp_t refuse_expect[$];
  red_exp_t lane_expect  [$];

  function automatic void red_refuse(input int seq);
    red_burst_t red;
    red = red_bursts[seq];
    for (int dir = 0; dir < 2; dir++) begin
      pkt_exp_t kept[$];
      for (int i = 0; i < pkt_expect[dir].size(); i++) begin
        if (pkt_expect[dir][i].seq != seq) kept.push_back(pkt_expect[dir][i]);
      end
      pkt_expect[dir] = kept;
    end
    for (int i = 0; i < b_expect[red.item.id].size(); i++) begin
      if (b_expect[red.item.id][i].seq == seq) b_expect[red.item.id][i].resp = WnRespSlverr;
    end
    if (written.exists(seq)) begin
      for (int k = 0; k < written[seq].size(); k++) begin
        if (last_writer[written[seq][k]] == seq) unknown[written[seq][k]] = 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < WnRedGroups; g++) model_issued[g] = 0;
      decode_wait.delete();
      decode_stale.delete();
    end else begin
      int admit_group;
      int admit_count;
      admit_group = -1;
      admit_count = 0;
      for (int g = 0; g < WnRedGroups; g++) begin
        int ahead;
        ahead = (int'(red_seq[g]) - model_issued[g] + 256) % 256;
        if (ahead != 0 && ahead < 128) begin
          model_issued[g] = int'(red_seq[g]);
          if (g < 2 && net_ready && net_up && red_window[g].active) late_raised++;
        end
      end
      if (axi_req.aw_valid && axi_resp.aw_ready) decode_wait.push_back(aw_shown);
      if (!net_up) foreach (decode_wait[i]) decode_stale[decode_wait[i]] = 1'b1;
      if (dut.u_wr.aw_load) begin
        int seq;
        check(decode_wait.size() != 0, "AW decoded that was never accepted");
        seq = decode_wait.pop_front();
        if (red_bursts.exists(seq) && !decode_stale.exists(seq)) begin
          red_burst_t red;
          int         group;
          int         room;
          bit         admit;
          red   = red_bursts[seq];
          group = red.item.group;
          room  = (RedV - (model_issued[group] - int'(red_done[group])) + 512) % 256;
          admit = red_window[group].active && red.item.burst != WnBurstFixed &&
              red.packets <= room;
          if (red.item.size < 2) red_narrow++;
          if (admit) begin
            red_admitted++;
            red_packets += red.packets;
            for (int n = 0; n < red.packets; n++) begin
              if (red.bad[n]) begin
                red_lane_packets++;
                lane_expect.push_back('{group: group, seq: (model_issued[group] + n) % 256,
                                        burst: seq, optional: 1'b0});
              end
            end
            admit_group = group;
            admit_count = red.packets;
          end else begin
            red_refused++;
            if (!red_window[group].active) red_refused_idle++;
            else if (red.item.burst == WnBurstFixed) red_refused_fixed++;
            else red_refused_room++;
            refuse_expect.push_back('{group: group, seq: model_issued[group], burst: seq,
                                      optional: 1'b0});
            red_refuse(seq);
          end
        end
        decode_stale.delete(seq);
      end
      for (int g = 0; g < WnRedGroups; g++) begin
        if (!(net_ready && net_up) || !red_window[g].active) model_issued[g] = int'(red_seq[g]);
        else if (g == admit_group) model_issued[g] = (model_issued[g] + admit_count) % 256;
      end
    end
  end

  // Each event is one pulse, refusals in decode order and partly set lanes
  // in packet order, with this tile as the source
  int red_events = 0;

  always @(posedge clk) begin
    if (rst_n && red_event.valid) begin
      bit lane;
      bit refused;
      red_events++;
      lane    = red_event.kind[WnRedErrLane];
      refused = red_event.kind[WnRedErrRefused];
      check(red_event.src_x == OwnX && red_event.src_y == OwnY && (lane || refused) &&
            (red_event.kind & ~((WnRedErrBits'(1) << WnRedErrLane) |
                                (WnRedErrBits'(1) << WnRedErrRefused))) == '0,
            $sformatf("reduction event kind %b source %0d,%0d", red_event.kind, red_event.src_x,
                      red_event.src_y));
      if (refused) begin
        if (refuse_expect.size() == 0) begin
          check(1'b0, "refusal event with no refused burst");
        end else begin
          red_exp_t want;
          want = refuse_expect.pop_front();
          if (!lane) begin
            check(int'(red_event.group) == want.group && int'(red_event.seq) == want.seq,
                  $sformatf("refusal event group %0d seq %0d, expected group %0d seq %0d",
                            red_event.group, red_event.seq, want.group, want.seq));
          end
        end
      end
      if (lane) begin
        bit found;
        found = 1'b0;
        while (lane_expect.size() != 0 && !found) begin
          red_exp_t want;
          want = lane_expect.pop_front();
          if (int'(red_event.group) == want.group && int'(red_event.seq) == want.seq) found = 1'b1;
          else check(want.optional, $sformatf(
                     "lane event group %0d seq %0d, expected group %0d seq %0d",
                     red_event.group, red_event.seq, want.group, want.seq));
        end
        check(found, $sformatf("lane event group %0d seq %0d that no packet asked for",
                               red_event.group, red_event.seq));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Response checks
  // --------------------------------------------------------------------------

  int r_beats = 0;
  bit r_open = 0;
  int r_open_id = 0;
  int b_count = 0;
  int decode_events = 0;
  int mcast_events = 0;
  int resp_events = 0;
  int net_events = 0;
  int cut_beats = 0;
  int cut_bursts = 0;

  always @(posedge clk) begin
    if (rst_n && axi_resp.r_valid && axi_req.r_ready) begin
      int     id;
      r_exp_t want;
      id = int'(axi_resp.r.id);
      r_beats++;
      if (id >= NumIds || r_expect[id].size() == 0) begin
        check(1'b0, $sformatf("R beat for ID %0d with nothing outstanding", id));
      end else begin
        logic ok;
        want = r_expect[id].pop_front();
        check(!r_open || id == r_open_id, $sformatf(
              "R beat of ID %0d inside a packet of ID %0d", id, r_open_id));
        r_open    = !want.packet_end;
        r_open_id = id;
        ok        = (axi_resp.r.resp == want.resp) && (axi_resp.r.last == want.last);
        if (want.resp != WnRespOkay) ok &= (axi_resp.r.data == '0);
        for (int lane = 0; lane < WordBytes; lane++) begin
          if (want.mask[lane] && axi_resp.r.data[lane*8+:8] != want.data[lane*8+:8]) ok = 1'b0;
        end
        if (want.relaxed && axi_resp.r.resp == WnRespSlverr && axi_resp.r.data == '0 &&
            axi_resp.r.last == want.last) begin
          ok = 1'b1;
          cut_beats++;
        end
        check(ok, $sformatf(
              "R ID %0d: resp %0d last %0d data %h, expected resp %0d last %0d data %h mask %h",
              id,
              axi_resp.r.resp,
              axi_resp.r.last,
              axi_resp.r.data,
              want.resp,
              want.last,
              want.data,
              want.mask
              ));
      end
    end

    if (rst_n && axi_resp.b_valid && axi_req.b_ready) begin
      int id;
      id = int'(axi_resp.b.id);
      b_count++;
      if (id >= NumIds || b_expect[id].size() == 0) begin
        check(1'b0, $sformatf("B for ID %0d with nothing outstanding", id));
      end else begin
        b_exp_t want;
        want = b_expect[id].pop_front();
        if (want.relaxed && axi_resp.b.resp == WnRespSlverr) cut_bursts++;
        check(axi_resp.b.resp == want.resp || (want.relaxed && axi_resp.b.resp == WnRespSlverr),
              $sformatf("B ID %0d: resp %0d, expected %0d", id, axi_resp.b.resp, want.resp));
      end
    end

    if (rst_n && err_event[0].valid) begin
      if (err_event[0].kind[WnErrDecode]) decode_events++;
      if (err_event[0].kind[WnErrMcastRead]) mcast_events++;
      if (err_event[0].kind[WnErrNetReset]) net_events++;
    end
    if (rst_n && err_event[1].valid) begin
      resp_events++;
      check(err_event[1].kind == (WnErrBits'(1) << WnErrResp) && err_event[1].resp != WnRespOkay,
            "response error event fields");
    end
  end

  // --------------------------------------------------------------------------
  // Behavioural network and target
  // --------------------------------------------------------------------------

  typedef struct {
    wn_hdr_t                           hdr;
    int                                words;
    logic [MaxWords-1:0][DataBits-1:0] data;
    logic [MaxWords-1:0][StrbBits-1:0] be;
    int                                due;
    int                                id;
    bit                                mcast;
    bit                                first;
    int                                total;
    logic [WnMaxTiles-1:0]             tiles;
    bit                                red;
    int                                red_group;
    int                                red_stamp;
  } packet_t;

  packet_t write_hdrs            [$];
  packet_t write_data            [$];
  packet_t collecting;
  packet_t pool                  [$];
  packet_t responses             [$];
  packet_t sending;
  bit      sending_hdr = 0;
  int      sending_word = 0;
  bit      sending_data = 0;
  packet_t data_next;
  packet_t data_queue            [$];
  int      outstanding_reads = 0;

  // Outstanding packets per direction, ID, tile and block, for the hazard
  // rule. A multicast packet meets every tile, so packets are also counted
  // per block, and multicast packets per block on their own, until the last
  // ack of every copy has been sent.
  int      in_flight             [string];
  int      in_flight_block       [string];
  int      in_flight_mc          [string];
  int      mc_open               [int];

  // A contribution is held as a write to this tile
  function automatic string hazard_key(input wn_hdr_t hdr, input int id, input bit red = 1'b0);
    if (red) begin
      return $sformatf("%0d/%0d/%0d/%0d/%0h", hdr.tag.is_write, id, OwnX, OwnY, hdr.addr >> 8);
    end
    return
        $sformatf("%0d/%0d/%0d/%0d/%0h", hdr.tag.is_write, id, hdr.dst_x, hdr.dst_y, hdr.addr >> 8);
  endfunction

  function automatic string block_key(input wn_hdr_t hdr, input int id);
    return $sformatf("%0d/%0d/%0h", hdr.tag.is_write, id, hdr.addr >> 8);
  endfunction

  function automatic void count_key(ref int counts[string], input string key, input int step);
    if (!counts.exists(key)) counts[key] = 0;
    counts[key] += step;
  endfunction

  function automatic int key_count(ref int counts[string], input string key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  // Tiles of one multicast copy, from its band and row map as the interface
  // specification places them: north copies count rows up from the source
  // row, south copies down, and row j of the map holds columns 0 to X - 1.
  function automatic logic [WnMaxTiles-1:0] copy_tiles(input wn_pkt_hdr_t pkt);
    logic [WnMaxTiles-1:0] tiles;
    int                    row;
    bit                    north;
    tiles = '0;
    north = (pkt.hdr.mc.kind == WnMcTrunkPlus);
    for (int j = 0; j < int'(pkt.hdr.mc.rows); j++) begin
      if (north) row = (int'(OwnY) + int'(pkt.hdr.mc.band) + j) % Cfg.num_y;
      else row = ((int'(OwnY) - int'(pkt.hdr.mc.band) - j) % Cfg.num_y + Cfg.num_y) % Cfg.num_y;
      for (int x = 0; x < Cfg.num_x; x++) begin
        if (pkt.mc_map[j*Cfg.num_x+x]) tiles[row*Cfg.num_x+x] = 1'b1;
      end
    end
    return tiles;
  endfunction

  // Byte layout of a packet's payload, from the header alone
  typedef struct {
    int     count;
    longint addr[256 * 8];
    int     offset[256 * 8];
  } layout_t;

  function automatic void payload_layout(input wn_hdr_t hdr, output layout_t map, output int flits,
                                         output int span_bytes);
    int     beats;
    int     step;
    longint low;
    longint high;
    longint window;
    int     base;
    beats = int'(hdr.beats) + 1;
    step  = 1 << hdr.size;
    low   = hdr.addr;
    if (hdr.burst == WnBurstWrap) begin
      window = longint'(step) * beats;
      low    = hdr.addr & ~(window - 1);
    end
    base      = int'(low % 256) / FlitBytes * FlitBytes;
    map.count = 0;
    high      = 0;
    for (int k = 0; k < beats; k++) begin
      longint addr;
      longint top;
      addr = beat_addr(hdr.addr, hdr.size, beats - 1, hdr.burst, k);
      top  = addr | longint'(step - 1);
      if (top > high) high = top;
      for (longint b = addr; b <= top; b++) begin
        map.addr[map.count] = b;
        if (hdr.burst == WnBurstFixed) begin
          map.offset[map.count] = k * step + int'(b - (addr & ~longint'(step - 1)));
        end else begin
          map.offset[map.count] = int'(b % 256) - base;
        end
        map.count++;
      end
    end
    if (hdr.burst == WnBurstFixed) begin
      flits      = (beats * step + FlitBytes - 1) / FlitBytes;
      span_bytes = beats * step;
    end else begin
      flits      = int'(high % 256) / FlitBytes - int'(low % 256) / FlitBytes + 1;
      span_bytes = int'(high - hdr.addr) + 1;
      if (hdr.burst == WnBurstWrap) span_bytes = int'(window);
      check((high >> 8) == (low >> 8), $sformatf("packet at %h crosses a block", hdr.addr));
    end
  endfunction

  function automatic int words_of(input int flits);
    return (flits * FlitBytes + WordBytes - 1) / WordBytes;
  endfunction

  // The slot is taken on the edge that sends its header, so the ID is read
  // from the allocation request rather than from the slot.
  function automatic int slot_id(input wn_hdr_t hdr);
    return hdr.tag.is_write ? int'(dut.wr_alloc_id) : int'(dut.rd_alloc_id);
  endfunction

  // Copies of one multicast packet follow each other and together reach its
  // set exactly once
  function automatic void compare_packet(input wn_pkt_hdr_t pkt, ref packet_t item);
    pkt_exp_t want;
    wn_hdr_t  hdr;
    bit       ok;
    hdr = pkt.hdr;
    if (pkt_expect[hdr.tag.is_write].size() == 0) begin
      check(1'b0, "request packet that no burst asked for");
      return;
    end
    want       = pkt_expect[hdr.tag.is_write][0];
    item.mcast = (hdr.ptype == WnPktMcastWrite);
    item.first = 1'b1;
    item.total = 1;
    item.tiles = '0;
    if (item.mcast || want.mcast) begin
      check(item.mcast && want.mcast, "multicast packet where a unicast one was expected, or back");
      check(
          hdr.mc.kind inside {WnMcTrunkPlus, WnMcTrunkMinus} && hdr.mc.rows != '0 &&
            int'(hdr.dst_x) == int'(OwnX) && (pkt.mc_map >> (int'(hdr.mc.rows) * Cfg.num_x)) == '0,
          $sformatf(
          "copy kind %0d band %0d rows %0d dst %0d,%0d",
          hdr.mc.kind,
          hdr.mc.band,
          hdr.mc.rows,
          hdr.dst_x,
          hdr.dst_y
          ));
      item.tiles = copy_tiles(pkt);
      item.first = ($countones(want.left) == want.total);
      item.total = want.total;
      check(item.tiles != '0 && (item.tiles & ~want.left) == '0, $sformatf(
            "copy tiles %h outside the tiles still due %h", item.tiles, want.left));
      check(int'(hdr.resp_count) == $countones(item.tiles), $sformatf(
            "copy resp_count %0d for %0d tiles", hdr.resp_count, $countones(item.tiles)));
      check(
          int'(hdr.dst_y) == (int'(OwnY) + (Cfg.num_y + 1) / 2 -
                                (hdr.mc.kind == WnMcTrunkPlus ? 1 : 0)) % Cfg.num_y,
          $sformatf("copy dst_y %0d is not the end of its half", hdr.dst_y));
      pkt_expect[hdr.tag.is_write][0].left = want.left & ~item.tiles;
      want.tile                            = tile_index(int'(hdr.dst_x), int'(hdr.dst_y));
    end
    if (!want.mcast || pkt_expect[hdr.tag.is_write][0].left == '0) begin
      void'(pkt_expect[hdr.tag.is_write].pop_front());
    end
    // A contribution names its group and generation in place of a tile, has
    // no route, and carries SLVERR when a lane is partly set
    check((hdr.ptype == WnPktRedContrib) == want.red, "contribution packet type");
    if (want.red) begin
      check(int'(hdr.dst_x) == want.group && hdr.dst_y == WnCoordBits'(red_window[want.group].gen) &&
            hdr.route == '0 && hdr.mc == '0 && pkt.mc_map == '0 && hdr.resp_count == 1 &&
            hdr.resp == (want.bad ? WnRespSlverr : WnRespOkay), $sformatf(
            "contribution dst %0d,%0d route %h mc %h resp_count %0d resp %0d, expected group %0d bad %0d",
            hdr.dst_x, hdr.dst_y, hdr.route, hdr.mc, hdr.resp_count, hdr.resp, want.group, want.bad));
      hdr.dst_x = OwnX;
      hdr.dst_y = OwnY;
    end
    ok = (longint'(hdr.addr) == want.addr) && (tile_index(int'(hdr.dst_x), int'(hdr.dst_y)) ==
                                               want.tile) && (int'(hdr.beats) + 1 == want.beats) &&
        (int'(hdr.size) == want.size) && (int'(hdr.burst) == want.burst) && (hdr.last == want.last);
    check(ok, $sformatf(
          "packet addr %h tile %0d,%0d beats %0d size %0d burst %0d last %0d, expected addr %h tile %0d beats %0d size %0d burst %0d last %0d",
          hdr.addr,
          hdr.dst_x,
          hdr.dst_y,
          hdr.beats + 1,
          hdr.size,
          hdr.burst,
          hdr.last,
          want.addr,
          want.tile,
          want.beats,
          want.size,
          want.burst,
          want.last
          ));
  endfunction

  // Fields that a request does not use
  function automatic void check_unused(input wn_hdr_t hdr);
    bit ok;
    ok = hdr.ptype inside {WnPktReadReq, WnPktWriteReq, WnPktMcastWrite, WnPktRedContrib};
    ok &= (hdr.resp == WnRespOkay || hdr.ptype == WnPktRedContrib) && hdr.reserved == '0;
    if (hdr.ptype != WnPktMcastWrite) ok &= hdr.resp_count == 1 && hdr.mc == '0;
    check(ok, $sformatf(
          "request ptype %0d resp %0d resp_count %0d mc %h reserved %h",
          hdr.ptype,
          hdr.resp,
          hdr.resp_count,
          hdr.mc,
          hdr.reserved
          ));
  endfunction

  function automatic void accept_packet(input packet_t item);
    string key;
    string block;
    key   = hazard_key(item.hdr, item.id, item.red);
    block = block_key(item.hdr, item.id);
    if (item.mcast) begin
      if (item.first) begin
        check(key_count(in_flight_block, block) == 0, $sformatf(
              "multicast packet %s issued while an older one is outstanding", block));
        count_key(in_flight_block, block, 1);
        count_key(in_flight_mc, block, 1);
        mc_open[int'(item.hdr.tag.slot)] = item.total;
      end
    end else begin
      check(key_count(in_flight, key) == 0 && key_count(in_flight_mc, block) == 0, $sformatf(
            "packet %s ptype %0d issued while an older one is outstanding", key, item.hdr.ptype));
      count_key(in_flight, key, 1);
      count_key(in_flight_block, block, 1);
    end
    item.due = tick + (perf ? delay_max : urange(2, delay_max));
    pool.push_back(item);
  endfunction

  // The hazard hold of a packet ends with its last response
  function automatic void release_packet(input packet_t item);
    string block;
    block = block_key(item.hdr, item.id);
    if (item.mcast) begin
      mc_open[int'(item.hdr.tag.slot)]--;
      if (mc_open[int'(item.hdr.tag.slot)] == 0) begin
        mc_open.delete(int'(item.hdr.tag.slot));
        count_key(in_flight_block, block, -1);
        count_key(in_flight_mc, block, -1);
      end
    end else begin
      count_key(in_flight, hazard_key(item.hdr, item.id, item.red), -1);
      count_key(in_flight_block, block, -1);
    end
  endfunction

  // A write lands in the tile memory unless its block answers an error
  function automatic void serve(input packet_t item);
    layout_t                               map;
    int                                    flits;
    int                                    span_bytes;
    int                                    tile;
    wn_resp_e                              status;
    packet_t                               answer;
    logic     [MaxWords-1:0][StrbBits-1:0] covered;

    tile   = tile_index(int'(item.hdr.dst_x), int'(item.hdr.dst_y));
    status = poison(tile, longint'(item.hdr.addr));
    // The result of a group of one member is the contribution itself, and
    // its write completes with the status the contribution carried
    if (item.red) begin
      tile   = tile_index(OwnX, OwnY);
      status = item.hdr.resp;
    end
    payload_layout(item.hdr, map, flits, span_bytes);
    check(
        item.hdr.src_x == OwnX && item.hdr.src_y == OwnY &&
          (item.mcast || item.hdr.resp_count == 1),
        "request source fields");
    if (item.hdr.burst != WnBurstFixed) begin
      check(int'(item.hdr.bytes) == span_bytes, $sformatf(
            "bytes %0d, expected %0d", item.hdr.bytes, span_bytes));
    end

    answer          = item;
    answer.data     = '0;
    answer.be       = '0;
    answer.hdr.resp = status;

    if (item.mcast) begin
      serve_copy(item, map, flits);
      return;
    end

    if (item.hdr.tag.is_write) begin
      check(item.hdr.ptype == (item.red ? WnPktRedContrib : WnPktWriteReq), "write packet type");
      check(int'(item.hdr.len) == flits + 1, $sformatf(
            "write len %0d, expected %0d flits", item.hdr.len, flits + 1));
      check(item.words == words_of(flits), $sformatf(
            "write words %0d, expected %0d", item.words, words_of(flits)));
      covered = '0;
      for (int i = 0; i < map.count; i++) begin
        int word;
        int lane;
        word                = map.offset[i] / WordBytes;
        lane                = map.offset[i] % WordBytes;
        covered[word][lane] = 1'b1;
        if (item.be[word][lane] && status == WnRespOkay) begin
          target_mem[mem_key(tile, map.addr[i])] = item.data[word][lane*8+:8];
        end
      end
      check((item.be & ~covered) == '0, "write enables outside the packet's bytes");
      answer.hdr.ptype = WnPktWriteAck;
      answer.hdr.len   = 1;
      answer.words     = 0;
    end else begin
      check(item.hdr.ptype == WnPktReadReq && item.hdr.len == 1, "read packet type and length");
      answer.hdr.ptype = WnPktReadResp;
      if (status == WnRespOkay) begin
        answer.hdr.len = WnLenBits'(flits + 1);
        answer.words   = words_of(flits);
        for (int i = 0; i < map.count; i++) begin
          int word;
          int lane;
          word                         = map.offset[i] / WordBytes;
          lane                         = map.offset[i] % WordBytes;
          answer.data[word][lane*8+:8] = pattern(tile, map.addr[i]);
          answer.be[word][lane]        = 1'b1;
        end
      end else begin
        answer.hdr.len = 1;
        answer.words   = 0;
      end
    end
    responses.push_back(answer);
  endfunction

  // Every tile of a copy performs the write and acks on its own
  function automatic void serve_copy(input packet_t item, input layout_t map, input int flits);
    logic [MaxWords-1:0][StrbBits-1:0] covered;
    check(int'(item.hdr.len) == flits + 1 && item.words == words_of(flits), $sformatf(
          "copy len %0d words %0d for %0d flits", item.hdr.len, item.words, flits));
    covered = '0;
    for (int i = 0; i < map.count; i++) begin
      covered[map.offset[i]/WordBytes][map.offset[i]%WordBytes] = 1'b1;
    end
    check((item.be & ~covered) == '0, "copy enables outside the packet's bytes");
    for (int t = 0; t < NumTiles; t++) begin
      packet_t  answer;
      wn_resp_e status;
      if (!item.tiles[t]) continue;
      status = poison(t, longint'(item.hdr.addr));
      for (int i = 0; i < map.count; i++) begin
        int word;
        int lane;
        word = map.offset[i] / WordBytes;
        lane = map.offset[i] % WordBytes;
        if (item.be[word][lane] && status == WnRespOkay) begin
          target_mem[mem_key(t, map.addr[i])] = item.data[word][lane*8+:8];
        end
      end
      answer           = item;
      answer.data      = '0;
      answer.be        = '0;
      answer.words     = 0;
      answer.hdr.ptype = WnPktWriteAck;
      answer.hdr.len   = 1;
      answer.hdr.resp  = status;
      answer.hdr.src_x = WnCoordBits'(t % Cfg.num_x);
      answer.hdr.src_y = WnCoordBits'(t / Cfg.num_x);
      responses.push_back(answer);
    end
  endfunction

  initial begin
    req_hdr_ready    = 1'b0;
    req_data_ready   = 1'b0;
    rsp_hdr_valid    = 1'b0;
    rsp_data_valid   = 1'b0;
    rsp_hdr          = '0;
    rsp_data         = '0;
    rsp_be           = '0;
    rsp_last         = 1'b0;
    collecting.words = 0;
    collecting.data  = '0;
    collecting.be    = '0;
  end

  // Every burst accepted before a network reset and not yet answered in full
  // may end with SLVERR, sends no further packet, and leaves the bytes it
  // would have written last unknown
  int net_resets_seen = 0;
  int net_expect = 0;
  int cut_count = 0;

  function automatic void cut_outstanding();
    bit cut[int];
    for (int id = 0; id < NumIds; id++) begin
      foreach (r_expect[id][i]) begin
        if (accepted.exists(r_expect[id][i].seq)) begin
          r_expect[id][i].relaxed  = 1'b1;
          cut[r_expect[id][i].seq] = 1'b1;
        end
      end
      foreach (b_expect[id][i]) begin
        if (accepted.exists(b_expect[id][i].seq)) begin
          b_expect[id][i].relaxed  = 1'b1;
          cut[b_expect[id][i].seq] = 1'b1;
        end
      end
    end
    for (int dir = 0; dir < 2; dir++) begin
      pkt_exp_t kept[$];
      foreach (pkt_expect[dir][i]) begin
        if (!cut.exists(pkt_expect[dir][i].seq)) kept.push_back(pkt_expect[dir][i]);
      end
      pkt_expect[dir] = kept;
    end
    foreach (lane_expect[i]) if (cut.exists(lane_expect[i].burst)) lane_expect[i].optional = 1'b1;
    foreach (cut[seq]) begin
      foreach (written[seq][k]) begin
        if (last_writer[written[seq][k]] == seq) unknown[written[seq][k]] = 1'b1;
      end
    end
    if (pool.size() != 0 || responses.size() != 0 || sending_hdr) net_expect++;
    net_resets_seen++;
    cut_count += cut.size();
  endfunction

  bit net_was_up = 1'b0;
  int mc_packets = 0;
  int mc_copies = 0;

  always @(posedge clk) begin
    // A network reset loses every packet in the network
    if (rst_n && !net_up) begin
      check(!req_hdr_valid && !req_data_valid, "request offered while the network is in reset");
      if (net_was_up) begin
        cut_outstanding();
        for (int g = 0; g < 2; g++) red_seed(g, urange(0, 255), urange(0, 2));
        phantom_due = tick + 200;
        late_due    = tick + urange(20, 60);
      end
      pool.delete();
      responses.delete();
      data_queue.delete();
      write_hdrs.delete();
      write_data.delete();
      in_flight.delete();
      in_flight_block.delete();
      in_flight_mc.delete();
      mc_open.delete();
      collecting.words = 0;
      collecting.data  = '0;
      collecting.be    = '0;
      sending_hdr      = 1'b0;
      sending_data     = 1'b0;
      rsp_hdr_valid  <= 1'b0;
      rsp_data_valid <= 1'b0;
    end
    net_was_up = net_up;

    if (rst_n && net_up) begin
      // Request headers and write data
      if (req_hdr_valid && req_hdr_ready) begin
        packet_t item;
        item.hdr   = req_hdr.hdr;
        item.words = 0;
        item.id    = slot_id(req_hdr.hdr);
        item.red   = (req_hdr.hdr.ptype == WnPktRedContrib);
        if (item.red) begin
          item.red_group         = int'(req_hdr.hdr.dst_x);
          item.red_stamp         = stamp[item.red_group];
          stamp[item.red_group] = (stamp[item.red_group] + 1) % 256;
        end
        compare_packet(req_hdr, item);
        check_unused(req_hdr.hdr);
        if (item.mcast) begin
          mc_copies++;
          if (item.first) mc_packets++;
        end
        if (req_hdr.hdr.tag.is_write) write_hdrs.push_back(item);
        else accept_packet(item);
      end
      if (req_data_valid && req_data_ready) begin
        collecting.data[collecting.words] = req_data;
        collecting.be[collecting.words]   = req_be;
        collecting.words++;
        if (req_last) begin
          write_data.push_back(collecting);
          collecting.words = 0;
          collecting.data  = '0;
          collecting.be    = '0;
        end
      end
      while (write_hdrs.size() != 0 && write_data.size() != 0) begin
        packet_t item;
        packet_t words;
        item       = write_hdrs.pop_front();
        words      = write_data.pop_front();
        item.words = words.words;
        item.data  = words.data;
        item.be    = words.be;
        accept_packet(item);
      end
      req_hdr_ready  <= chance(ready_percent);
      req_data_ready <= chance(ready_percent);

      // Targets serve packets in any order
      if (pool.size() != 0 && chance(serve_percent)) begin
        int pick;
        pick = urange(0, pool.size() - 1);
        if (perf) pick = 0;
        if (pool[pick].due <= tick) begin
          serve(pool[pick]);
          pool.delete(pick);
        end
      end

      // Response headers, with the data words following on their own channel.
      // The next header may be offered while earlier words are still going.
      if (rsp_hdr_valid && rsp_hdr_ready) begin
        release_packet(sending);
        if (sending.red) red_arrive(sending.red_group, sending.red_stamp);
        if (sending.hdr.resp != WnRespOkay) sent_errors++;
        rsp_hdr_valid <= 1'b0;
        if (sending.words != 0) data_queue.push_back(sending);
        sending_hdr = 1'b0;
      end
      if (rsp_data_valid && rsp_data_ready) begin
        rsp_data_valid <= 1'b0;
        sending_word++;
        if (sending_word == data_next.words) sending_data = 1'b0;
      end
      if (!sending_data && data_queue.size() != 0) begin
        data_next    = data_queue.pop_front();
        sending_data = 1'b1;
        sending_word = 0;
      end
      if (sending_data && (!rsp_data_valid || rsp_data_ready) && chance(valid_percent + 20)) begin
        rsp_data_valid <= 1'b1;
        rsp_data       <= data_next.data[sending_word];
        rsp_be         <= data_next.be[sending_word];
        rsp_last       <= (sending_word == data_next.words - 1);
      end
      if (!sending_hdr && responses.size() != 0 && chance(valid_percent + 10)) begin
        int pick;
        pick = urange(0, responses.size() - 1);
        // The throughput run sends acks ahead of read data, as a response
        // network with free capacity would, so that neither direction waits on
        // the other in the testbench.
        if (perf) begin
          pick = 0;
          foreach (responses[index]) begin
            if (responses[index].words == 0) begin
              pick = index;
              break;
            end
          end
        end
        sending = responses[pick];
        responses.delete(pick);
        sending_hdr = 1'b1;
        rsp_hdr_valid <= 1'b1;
        rsp_hdr       <= '{mc_map: '0, hdr: sending.hdr};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Throughput and latency
  // --------------------------------------------------------------------------

  int ar_ticks                    [$];
  int w_last_ticks                [$];
  int read_latency_min = Timeout;
  int write_latency_min = Timeout;
  int r_first = -1;
  int r_last = 0;
  int r_fires = 0;
  int w_first = -1;
  int w_last = 0;
  int w_fires = 0;
  int read_slots_max = 0;
  int write_slots_max = 0;

  // With one packet per burst, headers of a direction leave in AR and last-W
  // order, so each header is matched with the handshake it answers.
  always @(posedge clk) begin
    if (rst_n && perf) begin
      if (axi_req.ar_valid && axi_resp.ar_ready) ar_ticks.push_back(tick);
      if (axi_req.w_valid && axi_resp.w_ready) begin
        if (w_first < 0) w_first = tick;
        w_last = tick;
        w_fires++;
        if (axi_req.w.last) w_last_ticks.push_back(tick);
      end
      if (axi_resp.r_valid && axi_req.r_ready) begin
        if (r_first < 0) r_first = tick;
        r_last = tick;
        r_fires++;
      end
      if (req_hdr_valid && req_hdr_ready) begin
        int latency;
        if (req_hdr.hdr.tag.is_write) begin
          latency = tick - w_last_ticks.pop_front();
          if (latency < write_latency_min) write_latency_min = latency;
        end else begin
          latency = tick - ar_ticks.pop_front();
          if (latency < read_latency_min) read_latency_min = latency;
        end
      end
    end
    if (rst_n) begin
      if ($countones(dut.u_rob.u_rd.valid) > read_slots_max) begin
        read_slots_max = $countones(dut.u_rob.u_rd.valid);
      end
      if ($countones(dut.u_rob.u_wr.valid) > write_slots_max) begin
        write_slots_max = $countones(dut.u_rob.u_wr.valid);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  function automatic bit all_done();
    if (ar_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0) return 0;
    if (pkt_expect[0].size() != 0 || pkt_expect[1].size() != 0) return 0;
    for (int id = 0; id < NumIds; id++) begin
      if (r_expect[id].size() != 0 || b_expect[id].size() != 0) return 0;
    end
    return 1;
  endfunction

  function automatic void queue_bursts(input int count);
    burst_t item;
    for (int n = 0; n < count; n++) begin
      make_burst(item, chance(write_percent));
      expect_burst(item);
      if (item.write) aw_queue.push_back(item);
      else ar_queue.push_back(item);
    end
  endfunction

  // Both domains enter reset together. Everything in flight is lost, so the
  // testbench forgets its expectations and its network.
  task automatic reset_all();
    rst_n     <= 1'b0;
    net_ready <= 1'b0;
    net_up    <= 1'b0;
    @(posedge clk);
    axi_req = '0;
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    for (int id = 0; id < NumIds; id++) begin
      r_expect[id].delete();
      b_expect[id].delete();
    end
    pkt_expect[0].delete();
    pkt_expect[1].delete();
    write_hdrs.delete();
    write_data.delete();
    pool.delete();
    responses.delete();
    data_queue.delete();
    in_flight.delete();
    in_flight_block.delete();
    in_flight_mc.delete();
    mc_open.delete();
    accepted.delete();
    last_writer.delete();
    unknown.delete();
    written.delete();
    target_mem.delete();
    model_mem.delete();
    collecting.words  = 0;
    collecting.data   = '0;
    collecting.be     = '0;
    sending_hdr       = 0;
    sending_data      = 0;
    rsp_hdr_valid     = 1'b0;
    rsp_data_valid    = 1'b0;
    r_open            = 0;
    expect_decode     = 0;
    expect_mcast_read = 0;
    sent_errors       = 0;
    decode_events     = 0;
    mcast_events      = 0;
    resp_events       = 0;
    refuse_expect.delete();
    lane_expect.delete();
    for (int g = 0; g < WnRedGroups; g++) red_seed(g, 0, 0);
    phantom_due = -1;
    late_due    = -1;
    repeat (3) @(posedge clk);
  endtask

  initial begin
    burst_t item;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bursts=%d", num_bursts));
    void'($value$plusargs("perf=%d", perf));
    void'($value$plusargs("writes=%d", write_percent));
    void'($value$plusargs("net_resets=%d", net_resets));
    rng_state     = seed * 32'h9E37_79B9 + 32'd1;
    window_set[0] = '0;
    window_set[1] = '0;
    for (int t = 0; t < NumTiles; t++) begin
      window_set[0][t] = chance(50);
      window_set[1][t] = 1'b1;
    end
    window_set[0][urange(0, NumTiles-1)] = 1'b1;
    window_set[2]                        = '0;
    if (perf) begin
      ready_percent = 100;
      valid_percent = 100;
      serve_percent = 100;
      delay_max     = 30;
    end

    // The window counts are taken while the port is closed, group 0 close to
    // the wrap of its count with two results still owed
    red_seed(0, 253, 2);
    red_seed(1, 90, 1);
    phantom_due = 300;

    // The port stays closed until the network is out of reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (6) @(posedge clk);
    check(!axi_resp.ar_ready && !axi_resp.aw_ready && !axi_resp.w_ready,
          "port open before the network");

    // Traffic cut short by a reset of both domains
    if (!perf) begin
      queue_bursts(num_bursts / 8);
      net_ready <= 1'b1;
      net_up    <= 1'b1;
      repeat (400) @(posedge clk);
      reset_all();
    end

    // An AR and an AW wait at the port in the first cycle after reset
    queue_bursts(num_bursts);
    if (!perf) begin
      item             = ar_queue.pop_front();
      ar_seq           = item.seq;
      axi_req.ar_valid = 1'b1;
      axi_req.ar.id    = 6'(item.id);
      axi_req.ar.addr  = 40'(item.addr);
      axi_req.ar.len   = 8'(item.len);
      axi_req.ar.size  = 3'(item.size);
      axi_req.ar.burst = 2'(item.burst);
      item             = aw_queue.pop_front();
      aw_seq           = item.seq;
      aw_shown         = item.seq;
      axi_req.aw_valid = 1'b1;
      axi_req.aw.id    = 6'(item.id);
      axi_req.aw.addr  = 40'(item.addr);
      axi_req.aw.len   = 8'(item.len);
      axi_req.aw.size  = 3'(item.size);
      axi_req.aw.burst = 2'(item.burst);
    end
    rst_n     <= 1'b1;
    net_ready <= 1'b1;
    net_up    <= 1'b1;

    // Network resets alone in mid-traffic, with requests waiting at the port
    // for the first cycle after each
    while (!all_done() && cycle < Timeout) begin
      @(posedge clk);
      cycle++;
      if (cycle == Timeout / 4) ready_percent = 95;
      if (!perf && net_resets_seen < net_resets && cycle == 700 + 2500 * net_resets_seen) begin
        net_up <= 1'b0;
        repeat (urange(
            4, 40
        )) begin
          @(posedge clk);
          cycle++;
        end
        net_up <= 1'b1;
      end
    end
    repeat (20) @(posedge clk);

    check(all_done(), "every burst answered");
    check(
        pool.size() == 0 && responses.size() == 0 && data_queue.size() == 0 &&
          !sending_hdr && !sending_data,
        "no packet left in the network");
    begin
      int known_model;
      int known_target;
      known_model  = 0;
      known_target = 0;
      foreach (model_mem[key]) begin
        if (unknown.exists(key)) continue;
        known_model++;
        check(target_mem.exists(key) && target_mem[key] == model_mem[key], $sformatf(
              "memory byte %h", key));
      end
      foreach (target_mem[key]) if (!unknown.exists(key)) known_target++;
      check(known_target == known_model, $sformatf(
            "memory holds %0d bytes, expected %0d", known_target, known_model));
    end
    check(net_events >= net_expect && net_events <= net_resets_seen, $sformatf(
          "%0d network reset events for %0d resets, %0d with packets lost",
          net_events,
          net_resets_seen,
          net_expect
          ));
    check(resp_events == sent_errors, $sformatf(
          "%0d response error events, expected %0d", resp_events, sent_errors));
    check(decode_events <= expect_decode && (expect_decode == 0 || decode_events != 0), $sformatf(
          "%0d decode events for %0d bursts", decode_events, expect_decode));
    check(mcast_events <= expect_mcast_read && (expect_mcast_read == 0 || mcast_events != 0),
          $sformatf("%0d multicast read events for %0d bursts", mcast_events, expect_mcast_read));
    check(refuse_expect.size() == 0, $sformatf("%0d refusal events missing", refuse_expect.size()));
    foreach (lane_expect[i]) begin
      check(lane_expect[i].optional, $sformatf("lane event of group %0d seq %0d missing",
                                               lane_expect[i].group, lane_expect[i].seq));
    end
    if (!perf) begin
      check(red_admitted != 0 && red_refused_room != 0 && red_refused_idle != 0 &&
            red_refused_fixed != 0 && red_lane_packets != 0 && red_narrow != 0 && red_reads != 0,
            "every contribution case met");
    end

    if (perf) begin
      real r_rate;
      real w_rate;
      r_rate = real'(r_fires) / real'(r_last - r_first + 1);
      w_rate = real'(w_fires) / real'(w_last - w_first + 1);
      if (r_fires != 0) begin
        $display("tb_rob: R %0.3f beats per cycle, AR to header %0d cycles", r_rate,
                 read_latency_min);
        check(r_rate >= 0.95, "R streams one beat per cycle");
        check(read_latency_min == 1, "one cycle from AR to header");
      end
      if (w_fires != 0) begin
        $display("tb_rob: W %0.3f beats per cycle, last W to header %0d cycles", w_rate,
                 write_latency_min);
        check(w_rate >= 0.95, "W streams one beat per cycle");
        check(write_latency_min == 0, "header in the cycle of the last W");
      end
    end
    $display("tb_rob: %0d bursts, %0d R beats, %0d B, %0d cycles, %0d error responses", num_bursts,
             r_beats, b_count, cycle, sent_errors);
    $display("tb_rob: at most %0d read and %0d write slots in use", read_slots_max,
             write_slots_max);
    $display("tb_rob: %0d network resets cut %0d bursts, %0d B and %0d R beats with SLVERR",
             net_resets_seen, cut_count, cut_bursts, cut_beats);
    $display("tb_rob: %0d multicast packets sent as %0d copies", mc_packets, mc_copies);
    $display("tb_rob: %0d contribution bursts admitted as %0d packets, %0d with a partly set lane",
             red_admitted, red_packets, red_lane_packets);
    $display("tb_rob: %0d refused: %0d without room, %0d inactive, %0d FIXED; %0d narrow, %0d events",
             red_refused, red_refused_room, red_refused_idle, red_refused_fixed, red_narrow,
             red_events);
    $display("tb_rob: %0d reads of a reduction window", red_reads);
    $display("tb_rob: %0d contributions stamped late, %0d counts raised while open", late_stamps,
             late_raised);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rob failed");
    $finish;
  end

endmodule
