// ============================================================================
// tb_inject.sv : upstream output port model driving one router input
// ============================================================================

module tb_inject
  import wn_pkg::*;
  import tb_router_pkg::*;
#(
    parameter wn_cfg_t     Cfg    = WnCfgDefault,
    parameter type         flit_t = logic,
    parameter int unsigned Index  = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [WnCoordBits-1:0] cur_x_i,
    input  logic       [WnCoordBits-1:0] cur_y_i,
    output flit_t                        flit_o,
    input  wn_credit_t                   credit_i,
    output logic       [  WnCntBits-1:0] credits_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam int unsigned UnicastVcs = Cfg.vc_adaptive + 2 * Cfg.vc_escape;
  localparam int unsigned ResFlits = max_pkt(Cfg);
  localparam int unsigned SharedFlits = shared_flits(Cfg);
  localparam int unsigned Depth = buf_depth(Cfg);
  localparam int unsigned FlitWidth = Cfg.flit_width;
  localparam int unsigned MapBits = Cfg.num_x * mc_rows_fit(Cfg);

  typedef struct {
    int unsigned id;
    int unsigned vc;
    int unsigned idx;
  } active_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  int unsigned credits;
  wn_credit_t  credit_q;
  int unsigned res_used     [NumVcs];
  int unsigned shared_used  [NumVcs];
  int unsigned shared_total;
  bit          busy         [NumVcs];
  int unsigned in_flight    [NumVcs];
  active_t     active       [     $];

  // credits_o is registered so that other blocks read it without an
  // ordering race against the blocking updates below

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic bit fits(input int unsigned vc, input int unsigned len);
    int unsigned room;
    if (busy[vc]) return 1'b0;
    // A multicast VC takes a packet only into an empty region
    if (vc >= UnicastVcs && res_used[vc] != 0) return 1'b0;
    room = ResFlits - res_used[vc];
    if (vc < UnicastVcs) room += SharedFlits - shared_total;
    return len <= room;
  endfunction

  function automatic flit_t build_flit(input int unsigned id, input int unsigned idx,
                                       input int unsigned vc);
    flit_t                               flit;
    logic    [                    511:0] data;
    logic    [                     63:0] be;
    wn_hdr_t                             hdr;
    logic    [FlitWidth+FlitWidth/8-1:0] word;
    data       = data_pattern(id, idx);
    be         = be_pattern(id, idx);
    flit       = '0;
    flit.valid = 1'b1;
    flit.head  = (idx == 0);
    flit.tail  = (idx == db[id].len - 1);
    flit.vc    = WnVcBits'(vc);
    flit.be    = be[FlitWidth/8-1:0];
    flit.data  = data[FlitWidth-1:0];
    if (idx == 0) begin
      if (db[id].mcast) begin
        hdr                      = make_hdr(id, db[id].mc_route);
        hdr.mc                   = db[id].mc;
        word                     = {flit.be, flit.data};
        word[WnHdrBits+:MapBits] = db[id].mc_map[MapBits-1:0];
        {flit.be, flit.data}     = word;
      end else begin
        hdr = make_hdr(id, ref_route(Cfg, cur_x_i, cur_y_i, db[id].dst_x, db[id].dst_y));
      end
      flit.data[WnHdrBits-1:0] = hdr;
    end
    return flit;
  endfunction

  // --------------------------------------------------------------------------
  // Credits, admission and sending
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    int unsigned id;
    int unsigned len;
    int unsigned eligible[$];
    int unsigned vc;
    int unsigned pick;
    int unsigned take;
    int unsigned ready   [$];
    flit_t       flit;
    bit          sent;

    if (!rst_ni) begin
      credits = Depth;
      credit_q <= '0;
      shared_total = 0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        res_used[v]    = 0;
        shared_used[v] = 0;
        in_flight[v]   = 0;
        busy[v]        = 1'b0;
      end
      active.delete();
      flit_o    <= '0;
      credits_o <= WnCntBits'(Depth);
    end else begin

      // Apply the credit registered last cycle, shared space first
      if (credit_q.valid) begin
        vc = credit_q.vc;
        if (vc < NumVcs && in_flight[vc] == 0) begin
          tb_error($sformatf("input bfm %0d: credit for VC %0d before its flit", Index, vc));
        end else if (vc < NumVcs) begin
          in_flight[vc]--;
        end
        if (vc >= NumVcs) begin
          tb_error($sformatf("input bfm %0d: credit for VC %0d out of range", Index, vc));
        end else if (shared_used[vc] > 0) begin
          shared_used[vc]--;
          shared_total--;
        end else if (res_used[vc] > 0) begin
          res_used[vc]--;
        end else begin
          tb_error($sformatf("input bfm %0d: credit for VC %0d with nothing charged", Index, vc));
        end
        if (credits >= Depth) begin
          tb_error($sformatf("input bfm %0d: credit beyond the buffer size", Index));
        end else begin
          credits++;
        end
      end
      credit_q <= credit_i;

      // Admit the front packet, at most one per cycle
      if (inj_q[Index].size() > 0 && active.size() < max_active[Index]) begin
        id  = inj_q[Index][0];
        len = db[id].len;
        eligible.delete();
        if (db[id].vc_hint >= 0) begin
          if (fits(db[id].vc_hint, len)) eligible.push_back(db[id].vc_hint);
        end else if (db[id].mcast) begin
          for (int unsigned v = UnicastVcs; v < NumVcs; v++) begin
            if (fits(v, len)) eligible.push_back(v);
          end
        end else begin
          for (int unsigned v = 0; v < Cfg.vc_adaptive; v++) begin
            if (fits(v, len)) eligible.push_back(v);
          end
          if (eligible.size() == 0 || chance(20)) begin
            for (int unsigned v = Cfg.vc_adaptive; v < UnicastVcs; v++) begin
              if (fits(v, len)) eligible.push_back(v);
            end
          end
        end
        if (eligible.size() > 0) begin
          vc   = eligible[rnd_below(eligible.size())];
          take = (len < ResFlits - res_used[vc]) ? len : ResFlits - res_used[vc];
          res_used[vc] += take;
          shared_used[vc] += len - take;
          shared_total += len - take;
          busy[vc] = 1'b1;
          active.push_back('{id: id, vc: vc, idx: 0});
          void'(inj_q[Index].pop_front());
        end
      end

      // Send one flit of an admitted packet
      flit_o <= '0;
      sent = 1'b0;
      if (active.size() > 0 && !paused[Index] && chance(send_pct[Index])) begin
        ready.delete();
        for (int unsigned a = 0; a < active.size(); a++) begin
          id = active[a].id;
          if (!(db[id].hold && db[id].hold_at == int'(active[a].idx))) ready.push_back(a);
        end
        if (ready.size() > 0) begin
          pick = ready[rnd_below(ready.size())];
          id   = active[pick].id;
          flit = build_flit(id, active[pick].idx, active[pick].vc);
          if (credits == 0) begin
            tb_error($sformatf("input bfm %0d: no credit left", Index));
          end else begin
            credits--;
          end
          flit_o <= flit;
          sent = 1'b1;
          in_flight[active[pick].vc]++;
          if (verbose) begin
            $display("cycle %0d: input %0d sends packet %0d flit %0d VC %0d%s%s", cycle + 1, Index,
                     id, active[pick].idx, active[pick].vc, flit.head ? " head" : "",
                     flit.tail ? " tail" : "");
          end
          if (trace_flits)
            flit_in_log.push_back('{cycle: cycle + 1, id: id, idx: active[pick].idx});
          if (active[pick].idx == 0) db[id].t_head_in = cycle + 1;
          if (flit.tail) begin
            db[id].t_tail_in      = cycle + 1;
            busy[active[pick].vc] = 1'b0;
            active.delete(pick);
          end else begin
            active[pick].idx++;
          end
        end
      end

      credits_o <= WnCntBits'(credits + credit_i.valid + sent);
    end
  end

endmodule
