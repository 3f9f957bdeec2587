// ============================================================================
// tb_inbuf_env.sv : upstream, reader and reference for one input buffer
// ============================================================================

`include "wn_typedef.svh"

module tb_inbuf_env #(
    parameter int unsigned FlitWidth  = 256,
    parameter int unsigned VcAdaptive = 1,
    parameter int unsigned VcEscape   = 1,
    parameter int unsigned VcMcast    = 1,
    parameter int unsigned BufPackets = 2,
    parameter int unsigned Cycles     = 20000,
    parameter int unsigned Seed       = 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  function automatic wn_cfg_t make_cfg();
    wn_cfg_t cfg;
    cfg             = WnCfgDefault;
    cfg.flit_width  = FlitWidth;
    cfg.vc_adaptive = VcAdaptive;
    cfg.vc_escape   = VcEscape;
    cfg.vc_mcast    = VcMcast;
    cfg.buf_packets = BufPackets;
    return cfg;
  endfunction

  localparam wn_cfg_t Cfg = make_cfg();
  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam int unsigned Depth = buf_depth(Cfg);
  localparam int unsigned MaxPkt = max_pkt(Cfg);
  localparam int unsigned Shared = shared_flits(Cfg);
  localparam int unsigned BeWidth = FlitWidth / 8;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned DrainCycles = 4 * Depth + 100;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned Ports = WnNumPorts;

  `WN_TYPEDEF_FLIT(flit_t, FlitWidth)

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                                    rst_n;
  flit_t                                   in_flit;
  wn_credit_t                              credit;
  logic         [   NumVcs-1:0]            vc_ready;
  logic         [   NumVcs-1:0]            vc_head;
  logic         [   NumVcs-1:0]            vc_tail;
  wn_hdr_info_t [   NumVcs-1:0]            vc_info;
  logic         [   NumVcs-1:0][Ports-1:0] vc_branch;
  logic         [   NumVcs-1:0][Ports-1:0] vc_pick;
  logic         [   NumVcs-1:0][Ports-1:0] vc_held;
  logic         [   NumVcs-1:0][Ports-1:0] vc_held_q;
  logic                                    rd_valid;
  logic         [ WnVcBits-1:0]            rd_vc;
  logic         [   NumVcs-1:0]            offer;
  int unsigned                             idle_offer = 0;
  logic         [    Ports-1:0]            rd_branch;
  flit_t                                   s2_flit;
  logic         [WnCntBits-1:0]            occupancy;

  wn_inbuf #(
      .Cfg   (Cfg),
      .flit_t(flit_t),
      .NumVcs(NumVcs),
      .Depth (Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_flit_i  (in_flit),
      .credit_o   (credit),
      .vc_ready_o (vc_ready),
      .vc_head_o  (vc_head),
      .vc_tail_o  (vc_tail),
      .vc_info_o  (vc_info),
      .vc_branch_o(vc_branch),
      .vc_pick_o  (vc_pick),
      .vc_held_i  (vc_held_q),
      .offer_i    (offer),
      .rd_valid_i (rd_valid),
      .rd_vc_i    (rd_vc),
      .rd_branch_i(rd_branch),
      .s2_flit_o  (s2_flit),
      .occupancy_o(occupancy)
  );

  // The router holds its VC grants in flops. The reference changes them at
  // the edge, so the buffer sees the change just after it.
  assign #1 vc_held_q = vc_held;

  // The read VC is offered with every read. Without a read the offer walks
  // over every VC and none, so that ungranted reads are exercised too.
  always @(posedge clk_i) idle_offer <= (idle_offer + 1) % (NumVcs + 1);

  assign offer = rd_valid ? NumVcs'(1) << rd_vc : NumVcs'(1) << idle_offer;

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------

  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d ^ (Seed * 64'h9e37_79b9);

  function automatic longint unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return int'(next_random() % longint'(range));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return pick(100) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------

  typedef struct {
    logic                 head;
    logic                 tail;
    logic [BeWidth-1:0]   be;
    logic [FlitWidth-1:0] data;
    wn_hdr_info_t         info;
    int                   sent_cycle;
  } flit_rec_t;

  // Flits received by the buffer and not yet read, per VC
  flit_rec_t                   buffered           [NumVcs] [    $];
  // Flits of the admitted packet not yet sent, per VC
  flit_rec_t                   pending            [NumVcs] [    $];
  // Read side: the packet whose header was read and whose tail was not
  bit                          read_open          [NumVcs];
  wn_hdr_info_t                read_info          [NumVcs];
  // Admission accounting of the upstream output port
  int                          res_used           [NumVcs];
  int                          shared_charge      [NumVcs];
  int                          shared_used;
  int                          occupancy_ref;

  // Multicast VCs: the packet in the region, flit k at index k, the live
  // branches with their cursors, and the branches that hold a downstream VC
  flit_rec_t                   region             [NumVcs] [    $];
  logic         [   Ports-1:0] live               [NumVcs];
  int                          cursor             [NumVcs] [Ports];

  wn_credit_t                  credit_seen;
  bit                          expect_credit;
  bit                          expect_s2;
  logic         [WnVcBits-1:0] expect_vc;
  flit_rec_t                   expect_flit;

  int                          passed;
  int                          failed;
  int                          cycle;

  // Statistics
  int                          stat_flits;
  int                          stat_bypass;
  int                          stat_long_wait;
  int                          stat_full;
  int                          stat_max_occupancy;
  int                          stat_mc_reads;
  int                          stat_mc_kept;

  assign passed_o = passed;
  assign failed_o = failed;

  function automatic bit is_mcast_vc(input int vc);
    return vc >= int'(VcAdaptive + 2 * VcEscape);
  endfunction

  function automatic void report(input string what, input string expected, input string seen);
    failed++;
    if (failed <= MaxReports) begin
      $display("FAIL inbuf fw%0d vcs%0d depth%0d seed %0d cycle %0d: %s expected %s seen %s",
               FlitWidth, NumVcs, Depth, Seed, cycle, what, expected, seen);
    end
  endfunction

  function automatic void check_bit(input string what, input logic expected, input logic seen);
    if (seen === expected) passed++;
    else report(what, $sformatf("%b", expected), $sformatf("%b", seen));
  endfunction

  function automatic void clear_reference();
    for (int vc = 0; vc < NumVcs; vc++) begin
      buffered[vc].delete();
      pending[vc].delete();
      read_open[vc] = 0;
      read_info[vc] = '0;
      region[vc].delete();
      live[vc]    = '0;
      vc_held[vc] = '0;
      for (int o = 0; o < Ports; o++) cursor[vc][o] = 0;
      res_used[vc]      = 0;
      shared_charge[vc] = 0;
    end
    shared_used   = 0;
    occupancy_ref = 0;
    expect_s2     = 0;
    expect_credit = 0;
  endfunction

  // Branch view of a multicast VC as the router contract defines it: the
  // branches that hold their VC and whose flit has arrived, at the lowest
  // such cursor
  function automatic logic [Ports-1:0] mc_pick(input int vc);
    logic [Ports-1:0] ready;
    logic [Ports-1:0] pick;
    int               low;
    low = MaxPkt;
    for (int o = 0; o < Ports; o++) begin
      ready[o] = live[vc][o] && vc_held[vc][o] && cursor[vc][o] < region[vc].size();
      if (ready[o] && cursor[vc][o] < low) low = cursor[vc][o];
    end
    for (int o = 0; o < Ports; o++) pick[o] = ready[o] && cursor[vc][o] == low;
    return pick;
  endfunction

  function automatic int mc_pick_pos(input int vc, input logic [Ports-1:0] pick);
    for (int o = 0; o < Ports; o++) if (pick[o]) return cursor[vc][o];
    return 0;
  endfunction

  function automatic bit mc_ready(input int vc);
    return (mc_pick(vc) != '0) || ((live[vc] & ~vc_held[vc]) != '0);
  endfunction

  function automatic logic [Ports-1:0] random_subset(input logic [Ports-1:0] from);
    logic [Ports-1:0] subset;
    if (from == '0) return '0;
    do subset = Ports'(next_random()) & from; while (subset == '0);
    return subset;
  endfunction

  // --------------------------------------------------------------------------
  // Packet generation
  // --------------------------------------------------------------------------

  function automatic logic [FlitWidth-1:0] random_data();
    logic [FlitWidth-1:0] data;
    for (int i = 0; i < FlitWidth; i += 64) data = (data << 64) | FlitWidth'(next_random());
    return data;
  endfunction

  function automatic int unsigned random_length();
    int unsigned roll;
    roll = pick(10);
    if (roll < 3) return 1;
    if (roll < 6) return MaxPkt;
    return 1 + pick(MaxPkt);
  endfunction

  function automatic void make_packet(input int vc, input int unsigned length);
    logic         [FlitWidth-1:0] header_bits;
    wn_hdr_t                      hdr;
    wn_hdr_info_t                 info;
    flit_rec_t                    rec;

    header_bits = random_data();
    hdr         = wn_hdr_t'(header_bits[WnHdrBits-1:0]);
    hdr.len     = WnLenBits'(length);
    if (is_mcast_vc(vc)) begin
      hdr.ptype = WnPktMcastWrite;
      while (hdr.route.cand == '0) hdr.route.cand = Ports'(next_random());
    end else begin
      hdr.ptype = chance(50) ? WnPktWriteReq : WnPktReadResp;
    end

    // Summary as the router contract defines it
    info.route    = hdr.route;
    info.len      = hdr.len;
    info.qos_high = hdr.qos_high;
    info.mcast    = is_mcast_vc(vc);

    for (int unsigned index = 0; index < length; index++) begin
      rec.head = index == 0;
      rec.tail = index == length - 1;
      rec.be   = BeWidth'(next_random());
      rec.data = random_data();
      if (index == 0) rec.data[WnHdrBits-1:0] = hdr;
      rec.info       = info;
      rec.sent_cycle = 0;
      pending[vc].push_back(rec);
    end
  endfunction

  // Whole-packet admission: reservation first, then shared space
  function automatic bit try_admit(input int vc, input int unsigned length);
    int reserve_free;
    int shared_free;
    int from_reserve;
    reserve_free = MaxPkt - res_used[vc];
    shared_free  = is_mcast_vc(vc) ? 0 : Shared - shared_used;
    if (pending[vc].size() != 0 || int'(length) > reserve_free + shared_free) return 0;
    // A multicast VC takes a packet only when its whole region is free
    if (is_mcast_vc(vc) && res_used[vc] != 0) return 0;
    from_reserve = (int'(length) < reserve_free) ? length : reserve_free;
    res_used[vc] += from_reserve;
    shared_charge[vc] += length - from_reserve;
    shared_used += length - from_reserve;
    make_packet(vc, length);
    return 1;
  endfunction

  function automatic void return_credit(input int vc);
    if (shared_charge[vc] > 0) begin
      shared_charge[vc]--;
      shared_used--;
    end else begin
      res_used[vc]--;
    end
    if (res_used[vc] < 0) report("credit", "charged VC", $sformatf("VC %0d uncharged", vc));
  endfunction

  // --------------------------------------------------------------------------
  // Traffic phases
  // --------------------------------------------------------------------------

  typedef enum int {
    ReadGreedy,
    ReadSlow,
    ReadStall,
    ReadStarve
  } read_phase_e;

  read_phase_e read_phase;
  int          send_percent;
  int          focus_vc;
  int          victim_vc;
  int          phase_left;
  bit          draining;
  bit          first_after_reset;

  function automatic void new_phase();
    read_phase   = read_phase_e'(pick(4));
    send_percent = chance(30) ? 100 : 10 + pick(90);
    focus_vc     = chance(40) ? pick(NumVcs) : -1;
    victim_vc    = pick(NumVcs);
    phase_left   = 50 + pick(read_phase == ReadStall ? 300 : 1500);
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle decisions
  // --------------------------------------------------------------------------

  function automatic void drive_upstream();
    int candidates[$];
    int vc;

    in_flit = '0;
    if (first_after_reset) begin
      void'(try_admit(pick(NumVcs), random_length()));
    end else if (!draining && chance(send_percent)) begin
      // At most one admission per cycle
      vc = (focus_vc >= 0 && chance(80)) ? focus_vc : pick(NumVcs);
      void'(try_admit(vc, random_length()));
    end

    for (int v = 0; v < NumVcs; v++) if (pending[v].size() != 0) candidates.push_back(v);
    if (candidates.size() == 0) return;
    if (!(draining || first_after_reset || chance(send_percent))) return;

    vc            = candidates[pick(candidates.size())];
    in_flit.valid = 1'b1;
    in_flit.head  = pending[vc][0].head;
    in_flit.tail  = pending[vc][0].tail;
    in_flit.vc    = WnVcBits'(vc);
    in_flit.be    = pending[vc][0].be;
    in_flit.data  = pending[vc][0].data;
  endfunction

  function automatic void drive_reader();
    int candidates[$];
    int percent;

    rd_valid  = 1'b0;
    rd_vc     = '0;
    rd_branch = '0;
    case (read_phase)
      ReadGreedy: percent = 100;
      ReadSlow:   percent = 30;
      ReadStall:  percent = 0;
      default:    percent = 90;
    endcase
    if (draining) percent = 100;
    if (!chance(percent)) return;

    for (int vc = 0; vc < NumVcs; vc++) begin
      if (is_mcast_vc(vc) ? !mc_ready(vc) : buffered[vc].size() == 0) continue;
      if (!draining && read_phase == ReadStarve && vc == victim_vc) continue;
      candidates.push_back(vc);
    end
    if (candidates.size() == 0) return;
    rd_valid = 1'b1;
    rd_vc    = WnVcBits'(candidates[pick(candidates.size())]);

    // Some of the branches at the lowest cursor win their outputs, or some
    // branches without a VC read the header speculatively
    if (is_mcast_vc(int'(rd_vc))) begin
      if (mc_pick(int'(rd_vc)) != '0) rd_branch = random_subset(mc_pick(int'(rd_vc)));
      else rd_branch = random_subset(live[rd_vc] & ~vc_held[rd_vc]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Output checks, between edges
  // --------------------------------------------------------------------------

  function automatic void check_outputs();
    credit_seen = credit;
    check_bit("credit valid", expect_credit, credit.valid);
    if (expect_credit && credit.valid) begin
      if (credit.vc == expect_vc) passed++;
      else report("credit vc", $sformatf("%0d", expect_vc), $sformatf("%0d", credit.vc));
    end

    check_bit("s2 valid", expect_s2, s2_flit.valid);
    if (expect_s2 && s2_flit.valid) begin
      if (s2_flit.head === expect_flit.head && s2_flit.tail === expect_flit.tail &&
          s2_flit.vc === expect_vc && s2_flit.be === expect_flit.be &&
          s2_flit.data === expect_flit.data)
        passed++;
      else
        report($sformatf("s2 flit vc %0d", expect_vc), $sformatf(
               "h%0b t%0b be %h data %h",
               expect_flit.head,
               expect_flit.tail,
               expect_flit.be,
               expect_flit.data
               ), $sformatf(
               "h%0b t%0b vc %0d be %h data %h",
               s2_flit.head,
               s2_flit.tail,
               s2_flit.vc,
               s2_flit.be,
               s2_flit.data
               ));
    end

    if (32'(occupancy) == occupancy_ref) passed++;
    else report("occupancy", $sformatf("%0d", occupancy_ref), $sformatf("%0d", occupancy));

    for (int vc = 0; vc < NumVcs; vc++) begin
      logic      [Ports-1:0] pick_set;
      flit_rec_t             next_rec;
      if (is_mcast_vc(vc)) begin
        pick_set = mc_pick(vc);
        check_bit($sformatf("ready vc %0d", vc), mc_ready(vc), vc_ready[vc]);
        if (vc_branch[vc] === live[vc]) passed++;
        else
          report($sformatf("branches vc %0d", vc), $sformatf("%b", live[vc]), $sformatf(
                 "%b", vc_branch[vc]));
        if (vc_pick[vc] === pick_set) passed++;
        else
          report($sformatf("pick vc %0d", vc), $sformatf("%b", pick_set), $sformatf(
                 "%b", vc_pick[vc]));
        if (live[vc] != '0) begin
          next_rec = region[vc][(pick_set=='0)?0 : mc_pick_pos(vc, pick_set)];
          check_bit($sformatf("head vc %0d", vc), next_rec.head, vc_head[vc]);
          check_bit($sformatf("tail vc %0d", vc), next_rec.tail, vc_tail[vc]);
          if (vc_info[vc] === region[vc][0].info) passed++;
          else
            report($sformatf("info vc %0d", vc), $sformatf("%h", region[vc][0].info), $sformatf(
                   "%h", vc_info[vc]));
        end
        continue;
      end

      // Multicast-only ports stay zero on unicast VCs
      if (vc_branch[vc] === '0 && vc_pick[vc] === '0 && vc_tail[vc] === 1'b0) passed++;
      else
        report($sformatf("multicast ports vc %0d", vc), "branch 0 pick 0 tail 0", $sformatf(
               "branch %b pick %b tail %b", vc_branch[vc], vc_pick[vc], vc_tail[vc]));

      check_bit($sformatf("ready vc %0d", vc), buffered[vc].size() != 0, vc_ready[vc]);
      if (buffered[vc].size() != 0) begin
        check_bit($sformatf("head vc %0d", vc), buffered[vc][0].head, vc_head[vc]);
        if (vc_info[vc] === buffered[vc][0].info) passed++;
        else
          report($sformatf("info vc %0d", vc), $sformatf("%h", buffered[vc][0].info), $sformatf(
                 "%h", vc_info[vc]));
      end else if (read_open[vc]) begin
        if (vc_info[vc] === read_info[vc]) passed++;
        else
          report($sformatf("open info vc %0d", vc), $sformatf("%h", read_info[vc]), $sformatf(
                 "%h", vc_info[vc]));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference update at the clock edge
  // --------------------------------------------------------------------------

  function automatic void commit_edge();
    flit_rec_t rec;
    int        vc;

    // Credit returned in the cycle that ends here
    if (credit_seen.valid) return_credit(int'(credit_seen.vc));

    // Read of a flit buffered before this edge
    expect_s2     = 0;
    expect_credit = 0;
    if (rd_valid && is_mcast_vc(int'(rd_vc))) begin
      logic [Ports-1:0] lowest;
      logic [Ports-1:0] was_held;
      int               low;
      int               pos;
      vc       = int'(rd_vc);
      was_held = vc_held[vc] & rd_branch;
      pos      = mc_pick_pos(vc, rd_branch);
      rec      = region[vc][pos];
      low      = MaxPkt;
      for (int o = 0; o < Ports; o++) if (live[vc][o] && cursor[vc][o] < low) low = cursor[vc][o];
      for (int o = 0; o < Ports; o++) lowest[o] = live[vc][o] && cursor[vc][o] == low;
      if (rec.sent_cycle == cycle - 1) stat_bypass++;
      expect_s2     = 1;
      expect_vc     = rd_vc;
      expect_flit   = rec;
      // Flit pos is released when the last branch reads it
      expect_credit = (lowest & ~rd_branch) == '0;
      if (expect_credit) occupancy_ref--;
      else stat_mc_kept++;
      stat_mc_reads++;
      for (int o = 0; o < Ports; o++) begin
        if (!rd_branch[o]) continue;
        if (rec.tail) begin
          live[vc][o]    = 1'b0;
          cursor[vc][o]  = 0;
          vc_held[vc][o] = 1'b0;
        end else begin
          cursor[vc][o]  = cursor[vc][o] + 1;
          vc_held[vc][o] = 1'b1;
        end
      end
      if (was_held != rd_branch && was_held != '0) begin
        report("multicast read", "held or speculative branches", $sformatf("%b", rd_branch));
      end
      if (live[vc] == '0) region[vc].delete();
      stat_flits++;
    end else if (rd_valid) begin
      vc  = int'(rd_vc);
      rec = buffered[vc].pop_front();
      if (rec.sent_cycle == cycle - 1) stat_bypass++;
      if (cycle - rec.sent_cycle > 100) stat_long_wait++;
      if (rec.head) begin
        read_open[vc] = !rec.tail;
        read_info[vc] = rec.info;
      end else if (rec.tail) begin
        read_open[vc] = 0;
      end
      expect_s2     = 1;
      expect_credit = 1;
      expect_vc     = rd_vc;
      expect_flit   = rec;
      occupancy_ref--;
      stat_flits++;
    end

    // Branches granted a downstream VC, as the VC allocator would
    for (int v = 0; v < NumVcs; v++) begin
      if (is_mcast_vc(v) && chance(30))
        vc_held[v] = vc_held[v] | random_subset(live[v] & ~vc_held[v]);
    end

    // Flit taken into the input register
    if (in_flit.valid) begin
      vc             = int'(in_flit.vc);
      rec            = pending[vc].pop_front();
      rec.sent_cycle = cycle;
      if (is_mcast_vc(vc)) begin
        if (rec.head && (live[vc] != '0 || region[vc].size() != 0)) begin
          report("multicast header", "empty region", "packet in progress");
        end
        if (rec.head) live[vc] = rec.info.route.cand;
        region[vc].push_back(rec);
      end else begin
        buffered[vc].push_back(rec);
      end
      occupancy_ref++;
    end

    if (occupancy_ref > stat_max_occupancy) stat_max_occupancy = occupancy_ref;
    if (occupancy_ref == int'(Depth)) stat_full++;
  endfunction

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  task automatic reset_dut(input int unsigned length);
    rst_n     = 1'b0;
    in_flit   = '0;
    rd_valid  = 1'b0;
    rd_vc     = '0;
    rd_branch = '0;
    clear_reference();
    repeat (length) @(negedge clk_i);
    rst_n             = 1'b1;
    first_after_reset = 1;
  endtask

  initial begin
    rst_n              = 1'b0;
    in_flit            = '0;
    rd_valid           = 1'b0;
    rd_vc              = '0;
    rd_branch          = '0;
    vc_held            = '0;
    done_o             = 1'b0;
    passed             = 0;
    failed             = 0;
    cycle              = 0;
    draining           = 0;
    stat_flits         = 0;
    stat_bypass        = 0;
    stat_long_wait     = 0;
    stat_full          = 0;
    stat_max_occupancy = 0;
    stat_mc_reads      = 0;
    stat_mc_kept       = 0;
    new_phase();

    @(negedge clk_i);
    reset_dut(3);

    while (cycle < int'(Cycles + DrainCycles)) begin
      // Mid-traffic reset, then traffic from the first cycle after it
      if (cycle == int'(ResetCycle)) reset_dut(2 + pick(4));

      draining = cycle >= int'(Cycles);
      if (!draining && --phase_left <= 0) new_phase();

      check_outputs();
      drive_upstream();
      drive_reader();
      first_after_reset = 0;

      @(posedge clk_i);
      commit_edge();
      cycle++;
      @(negedge clk_i);
    end

    // Everything sent was read and every credit came back
    check_outputs();
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (buffered[vc].size() == 0 && pending[vc].size() == 0 && region[vc].size() == 0 &&
          live[vc] == '0)
        passed++;
      else report($sformatf("drain vc %0d", vc), "empty", "flits left");
      if (res_used[vc] == 0 && shared_charge[vc] == 0) passed++;
      else
        report($sformatf("credits vc %0d", vc), "all returned", $sformatf(
               "%0d reserved %0d shared", res_used[vc], shared_charge[vc]));
    end

    $display("inbuf fw%0d vcs%0d depth%0d: %0d flits, %0d read on arrival, %0d waited over 100",
             FlitWidth, NumVcs, Depth, stat_flits, stat_bypass, stat_long_wait);
    $display("inbuf fw%0d vcs%0d depth%0d: %0d cycles full, peak occupancy %0d", FlitWidth, NumVcs,
             Depth, stat_full, stat_max_occupancy);
    $display("inbuf fw%0d vcs%0d depth%0d: %0d multicast reads, %0d left a branch behind",
             FlitWidth, NumVcs, Depth, stat_mc_reads, stat_mc_kept);
    done_o = 1'b1;
  end

endmodule
