// ============================================================================
// tb_ni_targ.sv : target port bursts, strobes and responses against a model
// ============================================================================

`include "wn_typedef.svh"

module tb_ni_targ;
  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configurations and settings
  // --------------------------------------------------------------------------

  localparam int NumCfgs = 7;
  localparam int unsigned FlitWidths[NumCfgs] = '{256, 128, 512, 128, 256, 128, 256};
  localparam int unsigned AxiWidths[NumCfgs] = '{512, 64, 128, 512, 512, 512, 128};
  localparam int unsigned Outstanding[NumCfgs] = '{16, 4, 32, 8, 16, 8, 4};
  localparam bit TileSync[NumCfgs] = '{0, 0, 0, 0, 1, 1, 1};
  localparam int unsigned Seeds[NumCfgs] = '{11, 22, 33, 44, 55, 66, 77};
  localparam int NumPackets = 600;
  localparam int MemBytes = 65536;

  int passed = 0;
  int failed = 0;
  int cfgs_done = 0;

  localparam time ClockPeriod = 10;

  logic clk = 1'b0;

  always #(ClockPeriod / 2) clk = !clk;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic wn_cfg_t make_cfg(input int c);
    wn_cfg_t cfg;
    cfg                  = WnCfgDefault;
    cfg.flit_width       = FlitWidths[c];
    cfg.axi_data_width   = AxiWidths[c];
    cfg.targ_outstanding = Outstanding[c];
    cfg.tile_sync        = TileSync[c];
    cfg.local_addr_width = 16;
    return cfg;
  endfunction

  // The read region holds a fixed pattern
  function automatic byte unsigned pattern(input int addr);
    return byte'((addr * 37 + (addr >> 8) * 11 + 5) & 255);
  endfunction

  // One request as the model sees it
  class request_c;
    wn_hdr_t      hdr;
    bit           write;
    int           flit0;
    int           flits;
    byte unsigned payload  [];
    bit           be       [];
    int           beat_addr[];
    int           beat_low [];
    int           beat_high[];
    int           beat_pos [];
    wn_resp_e     resp;
    bit           paced;
    bit           gap;
  endclass

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam wn_cfg_t Cfg = make_cfg(c);
    localparam int F = Cfg.flit_width / 8;
    localparam int W = Cfg.axi_data_width / 8;
    localparam int NumIds = Cfg.targ_outstanding;

    `WN_TYPEDEF_ALL(Cfg)

    logic                                 rst_n = 1'b0;
    targ_req_t                            axi_req;
    targ_resp_t                           axi_resp;
    logic                                 req_hdr_valid = 1'b0;
    logic                                 req_hdr_ready;
    wn_pkt_hdr_t                          req_hdr;
    logic                                 req_data_valid = 1'b0;
    logic                                 req_data_ready;
    logic        [Cfg.axi_data_width-1:0] req_data;
    logic        [                 W-1:0] req_be;
    logic                                 req_last;
    logic                                 rsp_hdr_valid;
    logic                                 rsp_hdr_ready = 1'b0;
    wn_pkt_hdr_t                          rsp_hdr;
    logic                                 rsp_data_valid;
    logic                                 rsp_data_ready = 1'b0;
    logic        [Cfg.axi_data_width-1:0] rsp_data;
    logic        [                 W-1:0] rsp_be;
    logic                                 rsp_last;
    logic        [       WnCoordBits-1:0] tile_x;
    logic        [       WnCoordBits-1:0] tile_y;

    assign tile_x = 4'(c + 2);
    assign tile_y = 4'(c + 5);

    wn_ni_targ #(
        .Cfg        (Cfg),
        .targ_req_t (targ_req_t),
        .targ_resp_t(targ_resp_t)
    ) u_dut (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .tile_x_i        (tile_x),
        .tile_y_i        (tile_y),
        .harvest_i       (harvest_map(Cfg, '0, '0)),
        .net_up_i        (1'b1),
        .axi_req_o       (axi_req),
        .axi_resp_i      (axi_resp),
        .req_hdr_valid_i (req_hdr_valid),
        .req_hdr_ready_o (req_hdr_ready),
        .req_hdr_i       (req_hdr),
        .req_data_valid_i(req_data_valid),
        .req_data_ready_o(req_data_ready),
        .req_data_i      (req_data),
        .req_be_i        (req_be),
        .req_last_i      (req_last),
        .rsp_hdr_valid_o (rsp_hdr_valid),
        .rsp_hdr_ready_i (rsp_hdr_ready),
        .rsp_hdr_o       (rsp_hdr),
        .rsp_data_valid_o(rsp_data_valid),
        .rsp_data_ready_i(rsp_data_ready),
        .rsp_data_o      (rsp_data),
        .rsp_be_o        (rsp_be),
        .rsp_last_o      (rsp_last)
    );

    // ------------------------------------------------------------------------
    // Model of a packet
    // ------------------------------------------------------------------------

    request_c by_tag         [int];
    request_c words_queue    [$];
    int       rng = Seeds[c];

    // Beats follow the AXI address rules; the payload is the flit-aligned
    // image of the block for INCR and WRAP, and the beats back to back for
    // FIXED.
    function automatic request_c make_request(input int seq);
      request_c req;
      int       size;
      int       bytes_per_beat;
      int       beats;
      int       block;
      int       start;
      int       kind;
      int       window;
      int       first_byte;
      int       last_byte;
      req       = new();
      req.hdr   = '0;
      req.write = ($urandom_range(0, 1) == 0);
      size      = $urandom_range(0, $clog2(W));
      if ($urandom_range(0, 1) == 0) size = $clog2(W);
      bytes_per_beat = 1 << size;
      block = ($urandom_range(0, MemBytes / 256 / 2 - 1) + (req.write ? MemBytes / 512 : 0)) * 256;
      kind = $urandom_range(0, 5);
      if (kind <= 3) begin
        req.hdr.burst = WnBurstIncr;
        beats         = $urandom_range(1, 256 / bytes_per_beat);
        if (beats > 256) beats = 256;
        start = $urandom_range(0, 256 / bytes_per_beat - beats) * bytes_per_beat;
        if ($urandom_range(0, 2) == 0) start += $urandom_range(0, bytes_per_beat - 1);
      end else if (kind == 4) begin
        req.hdr.burst = WnBurstWrap;
        do beats = 2 << $urandom_range(0, 3); while (beats * bytes_per_beat > 256);
        window = beats * bytes_per_beat;
        start  = $urandom_range(0, 256 / bytes_per_beat - 1) * bytes_per_beat;
      end else begin
        req.hdr.burst = WnBurstFixed;
        beats         = $urandom_range(1, 16);
        if (beats * bytes_per_beat > 256) beats = 256 / bytes_per_beat;
        start = $urandom_range(0, 256 / bytes_per_beat - 1) * bytes_per_beat;
        if ($urandom_range(0, 2) == 0) start += $urandom_range(0, bytes_per_beat - 1);
      end
      req.hdr.ptype      = req.write ? WnPktWriteReq : WnPktReadReq;
      req.hdr.src_x      = 4'($urandom());
      req.hdr.src_y      = 4'($urandom());
      req.hdr.dst_x      = tile_x;
      req.hdr.dst_y      = tile_y;
      req.hdr.tag        = wn_tag_t'(seq);
      req.hdr.qos_high   = 1'($urandom());
      req.hdr.last       = 1'($urandom());
      req.hdr.addr       = 32'(block + start);
      req.hdr.beats      = 8'(beats - 1);
      req.hdr.size       = 3'(size);
      req.hdr.prot       = 3'($urandom());
      req.hdr.resp_count = 9'd1;

      // Beat addresses and lanes
      req.beat_addr      = new[beats];
      req.beat_low       = new[beats];
      req.beat_high      = new[beats];
      req.beat_pos       = new[beats];
      for (int k = 0; k < beats; k++) begin
        int addr;
        int aligned;
        if (req.hdr.burst == WnBurstFixed) begin
          addr = start;
        end else if (req.hdr.burst == WnBurstWrap) begin
          int base;
          base = (start / window) * window;
          addr = base + ((start - base + k * bytes_per_beat) % window);
        end else begin
          addr = (k == 0) ? start : (start / bytes_per_beat) * bytes_per_beat + k * bytes_per_beat;
        end
        aligned          = (addr / bytes_per_beat) * bytes_per_beat;
        req.beat_addr[k] = addr;
        req.beat_low[k]  = addr % W;
        req.beat_high[k] = aligned % W + bytes_per_beat - 1;
        req.beat_pos[k]  = k * bytes_per_beat;
      end

      // Payload bytes touched by the burst
      if (req.hdr.burst == WnBurstFixed) begin
        req.flit0 = 0;
        req.flits = (beats * bytes_per_beat + F - 1) / F;
      end else begin
        first_byte = (req.hdr.burst == WnBurstWrap) ? (start / window) * window : start;
        last_byte  = (req.hdr.burst == WnBurstWrap) ? first_byte + window - 1 :
            (start / bytes_per_beat) * bytes_per_beat + beats * bytes_per_beat - 1;
        req.flit0 = first_byte / F;
        req.flits = last_byte / F - req.flit0 + 1;
      end
      req.payload = new[req.flits * F];
      req.be      = new[req.flits * F];
      for (int i = 0; i < req.payload.size(); i++) begin
        req.payload[i] = 0;
        req.be[i]      = 0;
      end
      for (int k = 0; k < beats; k++) begin
        for (int lane = req.beat_low[k]; lane <= req.beat_high[k]; lane++) begin
          int index;
          int addr;
          if (req.hdr.burst == WnBurstFixed) begin
            index = req.beat_pos[k] + lane - (req.beat_high[k] - bytes_per_beat + 1);
            addr  = block + (req.beat_addr[k] / W) * W + lane;
          end else begin
            index = (req.beat_addr[k] / W) * W + lane - req.flit0 * F;
            addr  = block + (req.beat_addr[k] / W) * W + lane;
          end
          if (req.write) begin
            req.payload[index] = byte'($urandom());
            req.be[index]      = ($urandom_range(0, 5) != 0);
          end else begin
            req.payload[index] = pattern(addr);
            req.be[index]      = 1'b1;
          end
        end
      end
      req.hdr.len   = req.write ? WnLenBits'(1 + req.flits) : WnLenBits'(1);
      req.hdr.bytes = 9'(req.flits * F);
      req.resp      = WnRespOkay;
      req.paced     = 1'b1;
      req.gap       = 1'b0;
      return req;
    endfunction

    // ------------------------------------------------------------------------
    // Payload pace
    // ------------------------------------------------------------------------

    // W beats may pause only in a write that starts early and whose words
    // come more slowly than the network delivers them at zero load. The pace
    // is taken where each word is handed over, from the ready that the port
    // samples, so that it does not depend on the order of processes at the
    // clock edge.
    localparam int WordRate = (W > F) ? W / F : 1;
    localparam int WordSize = $clog2(W);

    // ------------------------------------------------------------------------
    // Request stream
    // ------------------------------------------------------------------------

    int sent = 0;
    int answered = 0;

    // Each valid is lowered only in a cycle that sends nothing, and a word is
    // built before it is driven. This avoids two nonblocking writes to one
    // signal in one time step, because Verilator 5.052 keeps the first of them
    // in a process that waits on a clock.
    initial begin
      void'($urandom(rng));
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      fork
        begin : headers
          for (int seq = 0; seq < NumPackets; seq++) begin
            request_c req;
            while (by_tag.exists(
                seq % 256
            )) begin
              req_hdr_valid <= 1'b0;
              @(posedge clk);
            end
            req             = make_request(seq % 256);
            by_tag[seq%256] = req;
            if (req.write) words_queue.push_back(req);
            while ($urandom_range(
                0, 3
            ) == 0) begin
              req_hdr_valid <= 1'b0;
              @(posedge clk);
            end
            req_hdr_valid <= 1'b1;
            req_hdr       <= '{mc_map: '0, hdr: req.hdr};
            do @(posedge clk); while (!req_hdr_ready);
            sent++;
          end
          req_hdr_valid <= 1'b0;
        end
        begin : payloads
          forever begin
            request_c req;
            int       words;
            bit       steady;
            time      last_take;
            while (words_queue.size() == 0) begin
              req_data_valid <= 1'b0;
              @(posedge clk);
            end
            req    = words_queue.pop_front();
            words  = (req.flits * F + W - 1) / W;

            // One write in four keeps the network's pace throughout, so that
            // every seed has early starts that must run without a gap
            steady = TileSync[c] && ($urandom_range(0, 3) == 0);
            for (int m = 0; m < words; m++) begin
              logic [Cfg.axi_data_width-1:0] word;
              logic [                 W-1:0] be;
              for (int b = 0; b < W; b++) begin
                word[8*b+:8] = (m * W + b < req.payload.size()) ? req.payload[m*W+b] : 8'h00;
                be[b]        = (m * W + b < req.payload.size()) ? req.be[m*W+b] : 1'b0;
              end
              // With one clock the words come no faster than the crossing
              // delivers them
              if (TileSync[c] && m != 0) begin
                repeat (WordRate - 1) begin
                  req_data_valid <= 1'b0;
                  @(posedge clk);
                end
              end
              while (!steady && $urandom_range(
                  0, 4
              ) == 0) begin
                req_data_valid <= 1'b0;
                @(posedge clk);
              end
              req_data_valid <= 1'b1;
              req_data       <= word;
              req_be         <= be;
              req_last       <= (m == words - 1);
              do @(posedge clk); while (!req_data_ready);

              if (m != 0 && $time - last_take > WordRate * ClockPeriod) req.paced = 1'b0;
              last_take = $time;
            end
          end
        end
      join_none
    end

    // ------------------------------------------------------------------------
    // SRAM model
    // ------------------------------------------------------------------------

    request_c aw_expect        [$];
    request_c ar_expect        [$];
    request_c w_order          [$];
    request_c by_id            [int];
    int       b_pending        [$];
    int       r_pending        [$];
    int       r_beat           [int];
    int       w_beat = 0;
    bit       w_started = 1'b0;
    int       paced_full = 0;
    int       r_current = -1;
    int       b_current = -1;

    always @(posedge clk) begin
      if (req_hdr_valid && req_hdr_ready) begin
        if (by_tag[req_hdr.hdr.tag].write) aw_expect.push_back(by_tag[req_hdr.hdr.tag]);
        else ar_expect.push_back(by_tag[req_hdr.hdr.tag]);
      end
    end

    function automatic wn_resp_e random_resp();
      int pick;
      pick = $urandom_range(0, 39);
      if (pick == 0) return WnRespSlverr;
      if (pick == 1) return WnRespDecerr;
      if (pick == 2) return WnRespExokay;
      return WnRespOkay;
    endfunction

    function automatic wn_resp_e worse(input wn_resp_e a, input wn_resp_e b);
      int rank_a;
      int rank_b;
      rank_a = (a == WnRespDecerr) ? 2 : (a == WnRespSlverr) ? 1 : 0;
      rank_b = (b == WnRespDecerr) ? 2 : (b == WnRespSlverr) ? 1 : 0;
      return (rank_a >= rank_b) ? ((a == WnRespExokay) ? WnRespOkay : a) :
          ((b == WnRespExokay) ? WnRespOkay : b);
    endfunction

    initial axi_resp = '0;

    always @(posedge clk) begin
      if (rst_n) begin
        // Write address
        if (axi_req.aw_valid && axi_resp.aw_ready) begin
          request_c req;
          req = aw_expect.pop_front();
          check(req != null, $sformatf("cfg %0d AW without a request", c));
          if (req != null) begin
            check(
                axi_req.aw.addr == 16'(req.hdr.addr) && axi_req.aw.len == req.hdr.beats &&
                  axi_req.aw.size == req.hdr.size && axi_req.aw.burst == req.hdr.burst &&
                  axi_req.aw.prot == req.hdr.prot && axi_req.aw.lock == 1'b0 &&
                  axi_req.aw.cache == '0 && axi_req.aw.qos == '0,
                $sformatf("cfg %0d AW fields of tag %0d", c, req.hdr.tag));
            check(axi_req.aw.id < NumIds && !by_id.exists(axi_req.aw.id), $sformatf(
                  "cfg %0d AW ID %0d", c, axi_req.aw.id));
            by_id[axi_req.aw.id] = req;
            w_order.push_back(req);
          end
        end

        // Read address
        if (axi_req.ar_valid && axi_resp.ar_ready) begin
          request_c req;
          req = ar_expect.pop_front();
          check(req != null, $sformatf("cfg %0d AR without a request", c));
          if (req != null) begin
            check(
                axi_req.ar.addr == 16'(req.hdr.addr) && axi_req.ar.len == req.hdr.beats &&
                  axi_req.ar.size == req.hdr.size && axi_req.ar.burst == req.hdr.burst &&
                  axi_req.ar.prot == req.hdr.prot && axi_req.ar.lock == 1'b0 &&
                  axi_req.ar.cache == '0 && axi_req.ar.qos == '0,
                $sformatf("cfg %0d AR fields of tag %0d", c, req.hdr.tag));
            check(axi_req.ar.id < NumIds && !by_id.exists(axi_req.ar.id), $sformatf(
                  "cfg %0d AR ID %0d", c, axi_req.ar.id));
            by_id[axi_req.ar.id] = req;
            r_pending.push_back(axi_req.ar.id);
            r_beat[axi_req.ar.id] = 0;
          end
        end
        check(by_id.num() <= NumIds, $sformatf("cfg %0d more than %0d inside", c, NumIds));

        // A W gap is noted against the burst at the head
        if (w_order.size() != 0) begin
          if (w_started && !axi_req.w_valid) w_order[0].gap = 1'b1;
          if (axi_req.w_valid) w_started = 1'b1;
        end

        // Write data, checked lane by lane
        if (axi_req.w_valid && axi_resp.w_ready) begin
          request_c req;
          req = (w_order.size() != 0) ? w_order[0] : null;
          check(req != null, $sformatf("cfg %0d W beat without AW", c));
          if (req != null) begin
            int k;
            k = w_beat;
            for (int lane = 0; lane < W; lane++) begin
              bit  strobe;
              byte value;
              strobe = 1'b0;
              value  = 0;
              if (lane >= req.beat_low[k] && lane <= req.beat_high[k]) begin
                int index;
                if (req.hdr.burst == WnBurstFixed) begin
                  index = req.beat_pos[k] + lane - (req.beat_high[k] - (1 << req.hdr.size) + 1);
                end else begin
                  index = (req.beat_addr[k] / W) * W + lane - req.flit0 * F;
                end
                strobe = req.be[index];
                value  = req.payload[index];
              end
              check(
                  axi_req.w.strb[lane] == strobe && (!strobe || axi_req.w.data[8*lane+:8] == value),
                  $sformatf("cfg %0d W lane %0d of beat %0d, tag %0d", c, lane, k, req.hdr.tag));
            end
            check(axi_req.w.last == (k == req.hdr.beats), $sformatf(
                  "cfg %0d WLAST at beat %0d", c, k));
            if (k == req.hdr.beats) begin
              bit early;
              early = TileSync[c] && req.hdr.burst == WnBurstIncr && req.hdr.size == WordSize &&
                  req.hdr.beats + 1 == (req.flits * F + W - 1) / W;
              check(!req.gap || (early && !req.paced), $sformatf(
                    "cfg %0d W gap in tag %0d", c, req.hdr.tag));
              if (early && req.paced) paced_full++;
              void'(w_order.pop_front());
              w_beat    = 0;
              w_started = 1'b0;
              foreach (by_id[id]) if (by_id[id] == req) b_pending.push_back(id);
            end else begin
              w_beat++;
            end
          end
        end

        // Write responses in any order
        if (axi_resp.b_valid && axi_req.b_ready) b_current = -1;
        if (b_current < 0 && b_pending.size() != 0 && $urandom_range(0, 2) == 0) begin
          int pick;
          pick      = $urandom_range(0, b_pending.size() - 1);
          b_current = b_pending[pick];
          b_pending.delete(pick);
          axi_resp.b_valid <= 1'b1;
          axi_resp.b.id    <= 5'(b_current);
          axi_resp.b.resp  <= random_resp();
        end else if (b_current < 0) begin
          axi_resp.b_valid <= 1'b0;
        end

        // Read beats, interleaved across IDs
        if (axi_resp.r_valid && axi_req.r_ready) begin
          int id;
          id             = axi_resp.r.id;
          by_id[id].resp = worse(by_id[id].resp, wn_resp_e'(axi_resp.r.resp));
          r_beat[id]++;
          if (axi_resp.r.last) begin
            foreach (r_pending[i])
            if (r_pending[i] == id) begin
              r_pending.delete(i);
              break;
            end
          end
          r_current = -1;
        end
        if (r_current < 0 && r_pending.size() != 0 && $urandom_range(0, 3) != 0) begin
          int                                id;
          request_c                          req;
          int                                k;
          logic     [Cfg.axi_data_width-1:0] word;
          id        = r_pending[$urandom_range(0, r_pending.size()-1)];
          req       = by_id[id];
          k         = r_beat[id];
          r_current = id;
          for (int lane = 0; lane < W; lane++) begin
            word[8*lane+:8] =
                pattern((int'(req.hdr.addr) / 256) * 256 + (req.beat_addr[k] / W) * W + lane);
          end
          axi_resp.r_valid <= 1'b1;
          axi_resp.r.id    <= 5'(id);
          axi_resp.r.data  <= word;
          axi_resp.r.resp  <= random_resp();
          axi_resp.r.last  <= (k == req.hdr.beats);
        end else if (r_current < 0) begin
          axi_resp.r_valid <= 1'b0;
        end

        axi_resp.aw_ready <= ($urandom_range(0, 3) != 0);
        axi_resp.ar_ready <= ($urandom_range(0, 3) != 0);
        axi_resp.w_ready  <= ($urandom_range(0, 3) != 0);
      end
    end

    // The B status is kept with its request when it is handed over
    always @(posedge clk) begin
      if (rst_n && axi_resp.b_valid && axi_req.b_ready) begin
        by_id[axi_resp.b.id].resp = worse(WnRespOkay, wn_resp_e'(axi_resp.b.resp));
      end
    end

    // ------------------------------------------------------------------------
    // Response stream
    // ------------------------------------------------------------------------

    request_c current = null;
    int       word_index = 0;

    // Walked with first and next, because a foreach in a function of a
    // generate loop does not elaborate in every simulator
    function automatic void retire(input request_c req);
      int id;
      bit more;
      more = by_id.first(id);
      while (more) begin
        if (by_id[id] == req) begin
          by_id.delete(id);
          break;
        end
        more = by_id.next(id);
      end
      by_tag.delete(int'(req.hdr.tag));
      answered++;
    endfunction

    always @(posedge clk) begin
      if (rst_n) begin
        if (rsp_hdr_valid && rsp_hdr_ready) begin
          request_c req;
          bit       with_data;
          check(current == null, $sformatf("cfg %0d header inside a response", c));
          check(by_tag.exists(int'(rsp_hdr.hdr.tag)), $sformatf("cfg %0d unknown tag", c));
          req       = by_tag[int'(rsp_hdr.hdr.tag)];
          with_data = !req.write && (req.resp == WnRespOkay);
          check(
              rsp_hdr.hdr.ptype == (req.write ? WnPktWriteAck : WnPktReadResp) &&
                rsp_hdr.hdr.dst_x == req.hdr.src_x && rsp_hdr.hdr.dst_y == req.hdr.src_y &&
                rsp_hdr.hdr.src_x == tile_x && rsp_hdr.hdr.src_y == tile_y &&
                rsp_hdr.hdr.tag == req.hdr.tag && rsp_hdr.hdr.qos_high == req.hdr.qos_high &&
                rsp_hdr.hdr.resp == req.resp && rsp_hdr.mc_map == '0,
              $sformatf("cfg %0d response header of tag %0d", c, req.hdr.tag));
          check(rsp_hdr.hdr.len == (with_data ? WnLenBits'(1 + req.flits) : WnLenBits'(1)),
                $sformatf("cfg %0d response length %0d of tag %0d", c, rsp_hdr.hdr.len, req.hdr.tag
                ));
          if (with_data) begin
            current    = req;
            word_index = 0;
          end else begin
            retire(req);
          end
        end
        if (rsp_data_valid && rsp_data_ready) begin
          check(current != null, $sformatf("cfg %0d response data without header", c));
          if (current != null) begin
            for (int b = 0; b < W; b++) begin
              int index;
              index = word_index * W + b;
              if (index < current.payload.size()) begin
                check(
                    rsp_be[b] == current.be[index] &&
                      (!current.be[index] || rsp_data[8*b+:8] == current.payload[index]),
                    $sformatf("cfg %0d read byte %0d of tag %0d", c, index, current.hdr.tag));
              end else begin
                check(!rsp_be[b], $sformatf("cfg %0d enable beyond the payload", c));
              end
            end
            word_index++;
            check(rsp_last == (word_index == (current.flits * F + W - 1) / W), $sformatf(
                  "cfg %0d read last flag", c));
            if (rsp_last) begin
              retire(current);
              current = null;
            end
          end
        end
      end
      // As in the crossing, data is taken only after its header
      rsp_hdr_ready  <= ($urandom_range(0, 3) != 0) && (current == null);
      rsp_data_ready <= ($urandom_range(0, 3) != 0) && (current != null);
    end

    initial begin
      wait (answered == NumPackets);
      $display("cfg %0d (flit %0d, axi %0d, %0d IDs, tile_sync %0d) finished at %0t", c,
               Cfg.flit_width, Cfg.axi_data_width, NumIds, TileSync[c], $time);
      $display("cfg %0d paced full-width INCR writes: %0d", c, paced_full);
      check(!TileSync[c] || paced_full >= 5, $sformatf(
            "cfg %0d only %0d paced full-width INCR writes", c, paced_full));
      cfgs_done++;
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------

  initial begin
    fork
      wait (cfgs_done == NumCfgs);
      repeat (400000) @(posedge clk);
    join_any
    if (cfgs_done != NumCfgs) begin
      failed++;
      $display("FAIL: timeout with %0d of %0d configurations done", cfgs_done, NumCfgs);
      $display("answered %0d %0d %0d %0d %0d %0d %0d", g_cfg[0].answered, g_cfg[1].answered,
               g_cfg[2].answered, g_cfg[3].answered, g_cfg[4].answered, g_cfg[5].answered,
               g_cfg[6].answered);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ni_targ failed");
    $finish;
  end

endmodule
