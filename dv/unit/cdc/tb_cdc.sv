// ============================================================================
// tb_cdc.sv : crossing, gearbox and packet-mode test on four paths
// ============================================================================

`include "wn_typedef.svh"

module tb_cdc;
  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configurations and settings
  // --------------------------------------------------------------------------

  localparam int NumCfgs = 5;
  localparam int unsigned FlitWidths[NumCfgs] = '{256, 256, 128, 512, 128};
  localparam int unsigned AxiWidths[NumCfgs] = '{512, 512, 64, 128, 512};
  localparam bit TileSyncs[NumCfgs] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
  localparam int unsigned Seeds[NumCfgs] = '{101, 202, 303, 404, 505};
  localparam int NumPackets = 400;
  localparam int NumPhases = 4;
  localparam int NocPeriodPs = 2222;

  int passed = 0;
  int failed = 0;
  int cfgs_done = 0;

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
    cfg                = WnCfgDefault;
    cfg.flit_width     = FlitWidths[c];
    cfg.axi_data_width = AxiWidths[c];
    cfg.tile_sync      = TileSyncs[c];
    return cfg;
  endfunction

  // A packet as the model sees it: header and flit-aligned payload bytes
  class packet_c;
    wn_pkt_hdr_t  hdr;
    byte unsigned data            [];
    bit           be              [];
    longint       first_word_time;
    int           first_word_mark;
    longint       last_word_time;
    int           mark;
  endclass

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam wn_cfg_t Cfg = make_cfg(c);
    localparam wn_cfg_t RspCfg = rsp_cfg(Cfg);
    localparam int F = Cfg.flit_width / 8;
    localparam int W = Cfg.axi_data_width / 8;
    localparam int MaxPkt = max_pkt(Cfg);
    localparam int ImageBits = Cfg.flit_width + F;
    localparam int PktHdrBits = $bits(wn_pkt_hdr_t);
    localparam bit CutThrough = Cfg.tile_sync && (W >= F);

    `WN_TYPEDEF_FLIT(flit_t, Cfg.flit_width)

    // ------------------------------------------------------------------------
    // Clocks and resets
    // ------------------------------------------------------------------------

    logic clk_noc = 1'b0;
    logic clk_tile_free = 1'b0;
    logic clk_tile;
    logic rst_noc_n = 1'b1;
    logic rst_tile_n = 1'b1;
    int   tile_half_ps = 1666;
    int   noc_half_ps = NocPeriodPs / 2;
    int   rng_seed = Seeds[c];
    int   done_paths = 0;

    int   noc_cycle = 0;
    int   inj_latency_min = 1000;
    int   ej_latency_min = 1000;
    int   data_latency_min = 1000;

    always #(noc_half_ps * 1ps) clk_noc = !clk_noc;

    // Counted on the falling edge so that it is stable at every rising edge
    always @(negedge clk_noc) noc_cycle++;
    always #(tile_half_ps * 1ps) clk_tile_free = !clk_tile_free;

    assign clk_tile = Cfg.tile_sync ? clk_noc : clk_tile_free;

    // Clock ratio changes between phases of the run
    initial begin
      void'($urandom(rng_seed));
      for (int phase = 0; phase < NumPhases; phase++) begin
        tile_half_ps = 700 + $urandom_range(0, 2400);
        noc_half_ps  = 900 + $urandom_range(0, 600);
        #(3us);
      end
    end

    // Resets fall after time zero, so that every asynchronous reset sees an
    // edge from the random start state
    initial begin
      #1ps;
      rst_noc_n  = 1'b0;
      rst_tile_n = 1'b0;
      repeat (8) @(posedge clk_tile);
      @(negedge clk_noc) rst_noc_n = 1'b1;
      @(negedge clk_tile) rst_tile_n = 1'b1;
    end

    // ------------------------------------------------------------------------
    // Device
    // ------------------------------------------------------------------------

    logic                                 net_ready;
    logic                                 mc_room;
    logic                                 net_up;
    logic                                 ini_req_hdr_valid = 1'b0;
    logic                                 ini_req_hdr_ready;
    wn_pkt_hdr_t                          ini_req_hdr;
    logic                                 ini_req_data_valid = 1'b0;
    logic                                 ini_req_data_ready;
    logic        [Cfg.axi_data_width-1:0] ini_req_data;
    logic        [                 W-1:0] ini_req_be;
    logic                                 ini_req_last;
    logic                                 ini_rsp_hdr_valid;
    logic                                 ini_rsp_hdr_ready = 1'b0;
    wn_pkt_hdr_t                          ini_rsp_hdr;
    logic                                 ini_rsp_data_valid;
    logic                                 ini_rsp_data_ready = 1'b0;
    logic        [Cfg.axi_data_width-1:0] ini_rsp_data;
    logic        [                 W-1:0] ini_rsp_be;
    logic                                 ini_rsp_last;
    logic                                 targ_req_hdr_valid;
    logic                                 targ_req_hdr_ready = 1'b0;
    wn_pkt_hdr_t                          targ_req_hdr;
    logic                                 targ_req_data_valid;
    logic                                 targ_req_data_ready = 1'b0;
    logic        [Cfg.axi_data_width-1:0] targ_req_data;
    logic        [                 W-1:0] targ_req_be;
    logic                                 targ_req_last;
    logic                                 targ_rsp_hdr_valid = 1'b0;
    logic                                 targ_rsp_hdr_ready;
    wn_pkt_hdr_t                          targ_rsp_hdr;
    logic                                 targ_rsp_data_valid = 1'b0;
    logic                                 targ_rsp_data_ready;
    logic        [Cfg.axi_data_width-1:0] targ_rsp_data;
    logic        [                 W-1:0] targ_rsp_be;
    logic                                 targ_rsp_last;
    flit_t                                req_inj_flit;
    wn_credit_t                           req_inj_credit = '0;
    flit_t                                req_ej_flit = '0;
    wn_credit_t                           req_ej_credit;
    flit_t                                rsp_inj_flit;
    wn_credit_t                           rsp_inj_credit = '0;
    flit_t                                rsp_ej_flit = '0;
    wn_credit_t                           rsp_ej_credit;
    wn_qos_cfg_t                          qos_off;
    logic        [         WnCntBits-1:0] req_inj_credits;
    logic        [         WnCntBits-1:0] rsp_inj_credits;
    logic        [         WnCntBits-1:0] req_ej_occupancy;
    logic        [         WnCntBits-1:0] rsp_ej_occupancy;

    assign qos_off = '{en: 1'b0, rate: 9'd256, depth: 8'd32};

    wn_cdc #(
        .Cfg   (Cfg),
        .flit_t(flit_t)
    ) u_dut (
        .clk_tile_i           (clk_tile),
        .rst_tile_ni          (rst_tile_n),
        .clk_noc_i            (clk_noc),
        .rst_noc_ni           (rst_noc_n),
        .tile_x_i             (4'd2),
        .tile_y_i             (4'd1),
        .harvest_i            (harvest_map(Cfg, '0, '0)),
        .net_up_o             (net_up),
        .net_ready_o          (net_ready),
        .mc_room_o            (mc_room),
        .ini_req_hdr_valid_i  (ini_req_hdr_valid),
        .ini_req_hdr_ready_o  (ini_req_hdr_ready),
        .ini_req_hdr_i        (ini_req_hdr),
        .ini_req_data_valid_i (ini_req_data_valid),
        .ini_req_data_ready_o (ini_req_data_ready),
        .ini_req_data_i       (ini_req_data),
        .ini_req_be_i         (ini_req_be),
        .ini_req_last_i       (ini_req_last),
        .ini_rsp_hdr_valid_o  (ini_rsp_hdr_valid),
        .ini_rsp_hdr_ready_i  (ini_rsp_hdr_ready),
        .ini_rsp_hdr_o        (ini_rsp_hdr),
        .ini_rsp_data_valid_o (ini_rsp_data_valid),
        .ini_rsp_data_ready_i (ini_rsp_data_ready),
        .ini_rsp_data_o       (ini_rsp_data),
        .ini_rsp_be_o         (ini_rsp_be),
        .ini_rsp_last_o       (ini_rsp_last),
        .targ_req_hdr_valid_o (targ_req_hdr_valid),
        .targ_req_hdr_ready_i (targ_req_hdr_ready),
        .targ_req_hdr_o       (targ_req_hdr),
        .targ_req_data_valid_o(targ_req_data_valid),
        .targ_req_data_ready_i(targ_req_data_ready),
        .targ_req_data_o      (targ_req_data),
        .targ_req_be_o        (targ_req_be),
        .targ_req_last_o      (targ_req_last),
        .targ_rsp_hdr_valid_i (targ_rsp_hdr_valid),
        .targ_rsp_hdr_ready_o (targ_rsp_hdr_ready),
        .targ_rsp_hdr_i       (targ_rsp_hdr),
        .targ_rsp_data_valid_i(targ_rsp_data_valid),
        .targ_rsp_data_ready_o(targ_rsp_data_ready),
        .targ_rsp_data_i      (targ_rsp_data),
        .targ_rsp_be_i        (targ_rsp_be),
        .targ_rsp_last_i      (targ_rsp_last),
        .req_inj_flit_o       (req_inj_flit),
        .req_inj_credit_i     (req_inj_credit),
        .req_ej_flit_i        (req_ej_flit),
        .req_ej_credit_o      (req_ej_credit),
        .rsp_inj_flit_o       (rsp_inj_flit),
        .rsp_inj_credit_i     (rsp_inj_credit),
        .rsp_ej_flit_i        (rsp_ej_flit),
        .rsp_ej_credit_o      (rsp_ej_credit),
        .qos_req_i            (qos_off),
        .qos_rsp_i            (qos_off),
        .req_inj_credits_o    (req_inj_credits),
        .rsp_inj_credits_o    (rsp_inj_credits),
        .req_ej_occupancy_o   (req_ej_occupancy),
        .rsp_ej_occupancy_o   (rsp_ej_occupancy),
        .red_group_i          ('0),
        .red_loc_valid_o      (),
        .red_loc_ready_i      (1'b0),
        .red_loc_head_o       (),
        .red_loc_tail_o       (),
        .red_loc_be_o         (),
        .red_loc_data_o       (),
        .red_out_hdr_valid_i  (1'b0),
        .red_out_hdr_ready_o  (),
        .red_out_hdr_i        ('0),
        .red_out_data_valid_i (1'b0),
        .red_out_data_ready_o (),
        .red_out_data_be_i    ('0),
        .red_out_data_i       ('0),
        .red_part_credit_i    (1'b0),
        .red_event_i          ('0),
        .red_state_o          (),
        .red_seq_o            (),
        .red_done_o           (),
        .red_drops_o          (),
        .red_event_o          ()
    );

    // ------------------------------------------------------------------------
    // Model
    // ------------------------------------------------------------------------

    // The header as it leaves the flit: bits beyond the flit are dropped
    function automatic wn_pkt_hdr_t carried(input wn_pkt_hdr_t hdr);
      logic [ImageBits-1:0] image;
      image = ImageBits'(PktHdrBits'(hdr));
      return wn_pkt_hdr_t'(PktHdrBits'(image));
    endfunction

    function automatic packet_c make_packet(input bit response);
      packet_c pkt;
      int      len;
      pkt = new();
      for (int i = 0; i < PktHdrBits / 32; i++) pkt.hdr[32*i+:32] = $urandom();
      len = $urandom_range(1, MaxPkt);
      if ($urandom_range(0, 3) == 0) len = MaxPkt;
      pkt.hdr.hdr.len       = WnLenBits'(len);
      pkt.hdr.hdr.tag.epoch = '0;
      if (response) begin
        pkt.hdr.hdr.ptype = ($urandom_range(0, 1) == 0) ? WnPktReadResp : WnPktWriteAck;
      end else begin
        case ($urandom_range(
            0, 2
        ))
          0: pkt.hdr.hdr.ptype = WnPktReadReq;
          1: pkt.hdr.hdr.ptype = WnPktWriteReq;
          default: pkt.hdr.hdr.ptype = WnPktMcastWrite;
        endcase

        // Counts within what the reorder buffer can have outstanding, taken
        // from the random header bits so that the random sequence is kept
        if (pkt.hdr.hdr.ptype == WnPktMcastWrite) begin
          pkt.hdr.hdr.resp_count = WnRespCntBits'(pkt.hdr.hdr.resp_count[2:0]) + 1'b1;
        end else begin
          pkt.hdr.hdr.resp_count = WnRespCntBits'(1);
        end
      end
      pkt.data = new[(len - 1) * F];
      pkt.be   = new[(len - 1) * F];
      for (int i = 0; i < (len - 1) * F; i++) begin
        pkt.data[i] = byte'($urandom());
        pkt.be[i]   = ($urandom_range(0, 7) != 0);
      end
      return pkt;
    endfunction

    function automatic int num_words(input packet_c pkt);
      return (pkt.data.size() + W - 1) / W;
    endfunction

    // ------------------------------------------------------------------------
    // Tile-side producers
    // ------------------------------------------------------------------------

    packet_c req_inj_sent   [$];
    packet_c mc_inj_sent    [$];
    packet_c rsp_inj_sent   [$];
    packet_c req_inj_words  [$];
    packet_c rsp_inj_words  [$];

    // The tile answers each request it receives, so the target guard sees
    // one response per kept header, in any order
    packet_c targ_answer    [$];

    // Responses outstanding at the initiator guard, as the model counts them
    int      rsp_expect = 0;

    task automatic drive_words(input bit response, input packet_c pkt);
      for (int m = 0; m < num_words(pkt); m++) begin
        logic [Cfg.axi_data_width-1:0] word;
        logic [                 W-1:0] be;
        word = '0;
        be   = '0;
        for (int b = 0; b < W; b++) begin
          if (m * W + b < pkt.data.size()) begin
            word[8*b+:8] = pkt.data[m*W+b];
            be[b]        = pkt.be[m*W+b];
          end
        end
        while ($urandom_range(
            0, 3
        ) == 0) begin
          if (response) targ_rsp_data_valid <= 1'b0;
          else ini_req_data_valid <= 1'b0;
          @(posedge clk_tile);
        end
        if (response) begin
          targ_rsp_data_valid <= 1'b1;
          targ_rsp_data       <= word;
          targ_rsp_be         <= be;
          targ_rsp_last       <= (m == num_words(pkt) - 1);
          do @(posedge clk_tile); while (!targ_rsp_data_ready);
        end else begin
          ini_req_data_valid <= 1'b1;
          ini_req_data       <= word;
          ini_req_be         <= be;
          ini_req_last       <= (m == num_words(pkt) - 1);
          do @(posedge clk_tile); while (!ini_req_data_ready);
        end
        if (m == 0) begin
          pkt.first_word_time = $time;
          pkt.first_word_mark = noc_cycle;
        end
        if (m == num_words(pkt) - 1) pkt.last_word_time = $time;
      end
    endtask

    // Each valid is lowered only in a cycle that sends nothing. This avoids two
    // nonblocking writes to one signal in one time step, because Verilator
    // 5.052 keeps the first of them in a process that waits on a clock.
    task automatic produce(input bit response);
      wait (!rst_tile_n);
      wait (rst_tile_n && net_ready);
      @(posedge clk_tile);
      fork
        begin : headers
          for (int i = 0; i < NumPackets; i++) begin
            packet_c pkt;
            if (response) begin
              int pick;
              while (targ_answer.size() == 0) begin
                targ_rsp_hdr_valid <= 1'b0;
                @(posedge clk_tile);
              end
              pick = $urandom_range(0, targ_answer.size() - 1);
              pkt  = targ_answer[pick];
              targ_answer.delete(pick);
            end else begin
              pkt = make_packet(response);
            end
            pkt.last_word_time = $time;
            if (response) begin
              rsp_inj_sent.push_back(pkt);
              rsp_inj_words.push_back(pkt);
            end else begin
              if (pkt.hdr.hdr.ptype == WnPktMcastWrite) mc_inj_sent.push_back(pkt);
              else req_inj_sent.push_back(pkt);
              req_inj_words.push_back(pkt);
            end
            while ($urandom_range(
                0, 2
            ) == 0) begin
              if (response) targ_rsp_hdr_valid <= 1'b0;
              else ini_req_hdr_valid <= 1'b0;
              @(posedge clk_tile);
            end
            if (response) begin
              targ_rsp_hdr_valid <= 1'b1;
              targ_rsp_hdr       <= pkt.hdr;
              do @(posedge clk_tile); while (!targ_rsp_hdr_ready);
              pkt.mark = noc_cycle;
            end else begin
              // A multicast copy goes only against a credit, read one cycle
              // after the last header so that its update is seen
              if (pkt.hdr.hdr.ptype == WnPktMcastWrite) begin
                do begin
                  ini_req_hdr_valid <= 1'b0;
                  @(posedge clk_tile);
                end while (!mc_room);
              end
              ini_req_hdr_valid <= 1'b1;
              ini_req_hdr       <= pkt.hdr;
              do @(posedge clk_tile); while (!ini_req_hdr_ready);
              pkt.mark = noc_cycle;
            end
          end
          if (response) targ_rsp_hdr_valid <= 1'b0;
          else ini_req_hdr_valid <= 1'b0;
        end
        begin : payloads
          for (int i = 0; i < NumPackets; i++) begin
            packet_c pkt;
            while ((response ? rsp_inj_words.size() : req_inj_words.size()) == 0) begin
              if (response) targ_rsp_data_valid <= 1'b0;
              else ini_req_data_valid <= 1'b0;
              @(posedge clk_tile);
            end
            if (response) pkt = rsp_inj_words.pop_front();
            else pkt = req_inj_words.pop_front();
            drive_words(response, pkt);
          end
          if (response) targ_rsp_data_valid <= 1'b0;
          else ini_req_data_valid <= 1'b0;
        end
      join
    endtask

    initial produce(1'b0);
    initial produce(1'b1);

    // ------------------------------------------------------------------------
    // Network-side consumers: the router's local input buffer
    // ------------------------------------------------------------------------

    task automatic consume_inj(input bit response);
      localparam int ReqDepth = buf_depth(Cfg);
      localparam int RspDepth = buf_depth(RspCfg);
      int                depth;
      int                held;
      logic       [ 3:0] held_vc    [$];
      logic       [ 3:0] open_vc    [$];
      packet_c           expected;
      int                flit_index;
      int                received;
      logic       [15:0] vc_open;
      flit_t             flit;
      wn_credit_t        credit;
      int                credits;
      depth      = response ? RspDepth : ReqDepth;
      held       = 0;
      received   = 0;
      flit_index = 0;
      vc_open    = '0;
      wait (!rst_noc_n);
      wait (rst_noc_n);
      forever begin
        @(posedge clk_noc);
        flit    = response ? rsp_inj_flit : req_inj_flit;
        credit  = response ? rsp_inj_credit : req_inj_credit;
        credits = response ? rsp_inj_credits : req_inj_credits;
        check(credits + held + credit.valid == depth, $sformatf(
              "cfg %0d %s injection credit sum %0d + %0d + %0d",
              c,
              response ? "rsp" : "req",
              credits,
              held,
              credit.valid
              ));

        // Credit return, one per cycle at random
        if (held > 0 && $urandom_range(0, 2) != 0) begin
          held--;
          credit.valid = 1'b1;
          credit.vc    = held_vc.pop_front();
        end else begin
          credit = '0;
        end
        if (response) rsp_inj_credit <= credit;
        else req_inj_credit <= credit;

        if (flit.valid) begin
          held++;
          held_vc.push_back(flit.vc);
          check(held <= depth, $sformatf("cfg %0d injection overflow", c));
          if (flit.head) begin
            check(!vc_open[flit.vc], $sformatf("cfg %0d header on a busy VC %0d", c, flit.vc));
            // Multicast packets may be overtaken by unicast ones
            if (response) expected = rsp_inj_sent.pop_front();
            else if (wn_pkt_type_e'(flit.data[2:0]) == WnPktMcastWrite) begin
              expected = mc_inj_sent.pop_front();
            end else begin
              expected = req_inj_sent.pop_front();
            end
            check(
                flit.data == Cfg.flit_width'(ImageBits'(PktHdrBits'(expected.hdr))) &&
                  flit.be == F'(ImageBits'(PktHdrBits'(expected.hdr)) >> Cfg.flit_width),
                $sformatf("cfg %0d %s header %0d", c, response ? "rsp" : "req", received));
            if (CutThrough && !response && expected.data.size() != 0) begin
              check($time > expected.first_word_time, $sformatf(
                    "cfg %0d header before its first word", c));
            end else begin
              check($time > expected.last_word_time, $sformatf(
                    "cfg %0d header before its last word", c));
            end
            if (!response) rsp_expect += expected.hdr.hdr.resp_count;
            if (!response && expected.data.size() != 0 &&
                noc_cycle - expected.first_word_mark < data_latency_min) begin
              data_latency_min = noc_cycle - expected.first_word_mark;
            end
            if (expected.data.size() == 0 && noc_cycle - expected.mark < inj_latency_min) begin
              inj_latency_min = noc_cycle - expected.mark;
            end
            if (expected.hdr.hdr.ptype == WnPktMcastWrite) begin
              check(flit.vc >= vc_mcast_id(Cfg, 0, 0) && flit.vc < num_vcs(Cfg), $sformatf(
                    "cfg %0d mcast VC %0d", c, flit.vc));
            end else begin
              check(flit.vc < Cfg.vc_adaptive || flit.vc == vc_escape_id(Cfg, 0, 0), $sformatf(
                    "cfg %0d unicast VC %0d", c, flit.vc));
            end
            flit_index = 0;
          end else begin
            check(vc_open[flit.vc], $sformatf("cfg %0d body without header", c));
            for (int b = 0; b < F; b++) begin
              int pos = flit_index * F + b;
              check(flit.be[b] == expected.be[pos] && flit.data[8*b+:8] == expected.data[pos],
                    $sformatf(
                    "cfg %0d %s payload byte %0d of packet %0d",
                    c,
                    response ? "rsp" : "req",
                    pos,
                    received
                    ));
            end
            flit_index++;
          end
          vc_open[flit.vc] = !flit.tail;
          if (flit.tail) begin
            check(flit_index == expected.data.size() / F, $sformatf(
                  "cfg %0d flit count %0d", c, flit_index));
            received++;
            if (received == NumPackets) done_paths++;
          end
        end
      end
    endtask

    initial consume_inj(1'b0);
    initial consume_inj(1'b1);

    // ------------------------------------------------------------------------
    // Network-side producers: the router's local output
    // ------------------------------------------------------------------------

    packet_c req_ej_sent[$];
    packet_c rsp_ej_sent[$];

    task automatic produce_ej(input bit response);
      int credits;
      int depth;
      depth   = eject_depth(Cfg);
      credits = depth;
      wait (!rst_noc_n);
      wait (rst_noc_n && rst_tile_n);

      // A request that arrives before the guard sees the tile up is answered
      // with an error, which this test does not expect
      repeat (8) @(posedge clk_noc);
      for (int i = 0; i < NumPackets; i++) begin
        packet_c pkt;
        int      len;
        pkt = make_packet(response);
        len = pkt.hdr.hdr.len;
        if (!response) pkt.hdr.hdr.tag = 8'(i);
        while (response && rsp_expect == 0) begin
          @(posedge clk_noc);
          credits += rsp_ej_credit.valid;
          rsp_ej_flit <= '0;
        end
        if (response) rsp_expect--;
        if (response) rsp_ej_sent.push_back(pkt);
        else req_ej_sent.push_back(pkt);
        for (int k = 0; k < len; k++) begin
          flit_t flit;
          flit = '0;
          do begin
            @(posedge clk_noc);
            if (response) begin
              check(credits + rsp_ej_flit.valid + rsp_ej_occupancy == depth, $sformatf(
                    "cfg %0d rsp ejection credit sum", c));
              credits += rsp_ej_credit.valid;
              rsp_ej_flit <= '0;
            end else begin
              check(credits + req_ej_flit.valid + req_ej_occupancy == depth, $sformatf(
                    "cfg %0d req ejection credit sum", c));
              credits += req_ej_credit.valid;
              req_ej_flit <= '0;
            end
          end while (credits == 0 || $urandom_range(
              0, 4
          ) == 0);
          flit.valid = 1'b1;
          flit.head  = (k == 0);
          flit.tail  = (k == len - 1);
          if (k == 0) begin
            {flit.be, flit.data} = ImageBits'(PktHdrBits'(pkt.hdr));
          end else begin
            for (int b = 0; b < F; b++) begin
              flit.data[8*b+:8] = pkt.data[(k-1)*F+b];
              flit.be[b]        = pkt.be[(k-1)*F+b];
            end
          end
          credits--;
          if (k == 0) pkt.mark = noc_cycle;
          if (response) rsp_ej_flit <= flit;
          else req_ej_flit <= flit;
        end
      end
      forever begin
        @(posedge clk_noc);
        if (response) rsp_ej_flit <= '0;
        else req_ej_flit <= '0;
      end
    endtask

    initial produce_ej(1'b0);
    initial produce_ej(1'b1);

    // ------------------------------------------------------------------------
    // Tile-side consumers
    // ------------------------------------------------------------------------

    task automatic consume_ej(input bit response);
      int      received;
      int      word_index;
      bit      in_packet;
      packet_c expected;
      received   = 0;
      word_index = 0;
      in_packet  = 1'b0;
      wait (!rst_tile_n);
      wait (rst_tile_n);
      while (received < NumPackets) begin
        logic                                 hdr_valid;
        logic                                 data_valid;
        wn_pkt_hdr_t                          hdr;
        logic        [Cfg.axi_data_width-1:0] data;
        logic        [                 W-1:0] be;
        logic                                 last;
        logic                                 hdr_take;
        logic                                 data_take;
        @(posedge clk_tile);
        hdr_valid  = response ? ini_rsp_hdr_valid : targ_req_hdr_valid;
        data_valid = response ? ini_rsp_data_valid : targ_req_data_valid;
        hdr        = response ? ini_rsp_hdr : targ_req_hdr;
        data       = response ? ini_rsp_data : targ_req_data;
        be         = response ? ini_rsp_be : targ_req_be;
        last       = response ? ini_rsp_last : targ_req_last;
        hdr_take   = response ? ini_rsp_hdr_ready : targ_req_hdr_ready;
        data_take  = response ? ini_rsp_data_ready : targ_req_data_ready;
        if (hdr_valid && !in_packet && ej_latency_min > noc_cycle - (response ?
            rsp_ej_sent[0].mark : req_ej_sent[0].mark)) begin
          ej_latency_min = noc_cycle - (response ? rsp_ej_sent[0].mark : req_ej_sent[0].mark);
        end
        if (hdr_valid && hdr_take) begin
          check(!in_packet, $sformatf("cfg %0d header inside a packet", c));
          if (response) expected = rsp_ej_sent.pop_front();
          else expected = req_ej_sent.pop_front();
          check(hdr == carried(expected.hdr), $sformatf(
                "cfg %0d %s ejected header %0d", c, response ? "rsp" : "req", received));
          if (!response) begin
            packet_c answer;
            answer               = make_packet(1'b1);
            answer.hdr.hdr.dst_x = hdr.hdr.src_x;
            answer.hdr.hdr.dst_y = hdr.hdr.src_y;
            answer.hdr.hdr.tag   = hdr.hdr.tag;
            targ_answer.push_back(answer);
          end
          word_index = 0;
          if (expected.data.size() == 0) received++;
          else in_packet = 1'b1;
        end
        if (data_valid && data_take) begin
          check(in_packet, $sformatf("cfg %0d data word before its header", c));
          for (int b = 0; b < W; b++) begin
            int pos = word_index * W + b;
            if (pos < expected.data.size()) begin
              check(be[b] == expected.be[pos] && data[8*b+:8] == expected.data[pos], $sformatf(
                    "cfg %0d %s ejected byte %0d of packet %0d",
                    c,
                    response ? "rsp" : "req",
                    pos,
                    received
                    ));
            end else begin
              check(be[b] == 1'b0, $sformatf("cfg %0d enable beyond the payload", c));
            end
          end
          word_index++;
          check(last == (word_index == num_words(expected)), $sformatf(
                "cfg %0d last flag at word %0d", c, word_index));
          if (last) begin
            in_packet = 1'b0;
            received++;
          end
        end
        if (response) begin
          ini_rsp_hdr_ready  <= ($urandom_range(0, 3) != 0);
          ini_rsp_data_ready <= ($urandom_range(0, 3) != 0);
        end else begin
          targ_req_hdr_ready  <= ($urandom_range(0, 3) != 0);
          targ_req_data_ready <= ($urandom_range(0, 3) != 0);
        end
      end
      done_paths++;
    endtask

    initial consume_ej(1'b0);
    initial consume_ej(1'b1);

    initial begin
      wait (done_paths == 4);
      $display("cfg %0d (flit %0d, axi %0d, tile_sync %0d) finished at %0t", c, Cfg.flit_width,
               Cfg.axi_data_width, Cfg.tile_sync, $time);
      $display("cfg %0d least latency in network cycles: injection %0d, ejection %0d", c,
               inj_latency_min, ej_latency_min);

      // With one clock, a header handshake reaches the router's input
      // register on the next edge, and a flit from the router's output
      // register is offered to the tile two edges after it was loaded.
      $display("cfg %0d least latency from a request's first word: %0d", c, data_latency_min);
      if (Cfg.tile_sync) begin
        check(inj_latency_min == 1, $sformatf("cfg %0d injection latency %0d", c, inj_latency_min));
        if (CutThrough) begin
          check(data_latency_min == 1, $sformatf(
                "cfg %0d cut-through latency %0d", c, data_latency_min));
        end
        check(ej_latency_min == 2, $sformatf("cfg %0d ejection latency %0d", c, ej_latency_min));
      end
      cfgs_done++;
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------

  initial begin
    fork
      wait (cfgs_done == NumCfgs);
      #(2ms);
    join_any
    if (cfgs_done != NumCfgs) begin
      failed++;
      $display("FAIL: timeout with %0d of %0d configurations done", cfgs_done, NumCfgs);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cdc failed");
    $finish;
  end

endmodule
