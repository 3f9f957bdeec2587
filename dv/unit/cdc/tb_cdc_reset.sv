// ============================================================================
// tb_cdc_reset.sv : single-domain resets at the crossings and guards
// ============================================================================

`include "wn_typedef.svh"

module tb_cdc_reset;
  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Configurations and results
  // --------------------------------------------------------------------------

  localparam int NumCfgs = 3;
  localparam bit TileSyncs[NumCfgs] = '{1'b0, 1'b1, 1'b0};
  localparam bit Narrow[NumCfgs] = '{1'b0, 1'b0, 1'b1};

  int passed = 0;
  int failed = 0;
  int cfgs_done = 0;
  bit cut_stalled = 1'b0;

  initial cut_stalled = $test$plusargs("cut_stalled");

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic wn_cfg_t make_cfg(input int c);
    wn_cfg_t cfg;
    cfg           = WnCfgDefault;
    cfg.tile_sync = TileSyncs[c];

    // Two tile words to a flit, so the tile half packs
    if (Narrow[c]) begin
      cfg.flit_width     = 128;
      cfg.axi_data_width = 64;
      cfg.buf_packets    = 3;
      cfg.link_stages    = 1;
    end
    return cfg;
  endfunction

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam wn_cfg_t Cfg = make_cfg(c);
    localparam int F = Cfg.flit_width / 8;
    localparam int W = Cfg.axi_data_width / 8;
    localparam int DataBits = Cfg.axi_data_width;
    localparam int ImageBits = Cfg.flit_width + F;
    localparam int PktHdrBits = $bits(wn_pkt_hdr_t);
    localparam int FullLen = max_pkt(Cfg);
    localparam int FullWords = (FullLen - 1) * F / W;

    `WN_TYPEDEF_FLIT(flit_t, Cfg.flit_width)

    // ------------------------------------------------------------------------
    // Clocks and resets
    // ------------------------------------------------------------------------

    logic clk_noc = 1'b0;
    logic clk_tile_free = 1'b0;
    logic clk_tile;
    logic rst_noc_n = 1'b1;
    logic rst_tile_n = 1'b1;

    always #(1111ps) clk_noc = !clk_noc;
    always #(1667ps) clk_tile_free = !clk_tile_free;
    assign clk_tile = Cfg.tile_sync ? clk_noc : clk_tile_free;

    // ------------------------------------------------------------------------
    // Device
    // ------------------------------------------------------------------------

    logic                        net_up;
    logic                        net_ready;
    logic                        mc_room;
    logic                        ini_req_hdr_valid = 1'b0;
    logic                        ini_req_hdr_ready;
    wn_pkt_hdr_t                 ini_req_hdr = '0;
    logic                        ini_req_data_valid = 1'b0;
    logic                        ini_req_data_ready;
    logic        [ DataBits-1:0] ini_req_data = '0;
    logic        [        W-1:0] ini_req_be = '0;
    logic                        ini_req_last = 1'b0;
    logic                        ini_rsp_hdr_valid;
    wn_pkt_hdr_t                 ini_rsp_hdr;
    logic                        ini_rsp_data_valid;
    logic        [ DataBits-1:0] ini_rsp_data;
    logic        [        W-1:0] ini_rsp_be;
    logic                        ini_rsp_last;
    logic                        targ_req_hdr_valid;
    wn_pkt_hdr_t                 targ_req_hdr;
    logic                        targ_req_data_valid;
    logic        [ DataBits-1:0] targ_req_data;
    logic        [        W-1:0] targ_req_be;
    logic                        targ_req_last;
    logic                        targ_rsp_hdr_valid = 1'b0;
    logic                        targ_rsp_hdr_ready;
    wn_pkt_hdr_t                 targ_rsp_hdr = '0;
    logic                        targ_rsp_data_valid = 1'b0;
    logic                        targ_rsp_data_ready;
    logic        [ DataBits-1:0] targ_rsp_data = '0;
    logic        [        W-1:0] targ_rsp_be = '0;
    logic                        targ_rsp_last = 1'b0;
    flit_t                       req_inj_flit;
    wn_credit_t                  req_inj_credit = '0;
    flit_t                       req_ej_flit = '0;
    wn_credit_t                  req_ej_credit;
    flit_t                       rsp_inj_flit;
    wn_credit_t                  rsp_inj_credit = '0;
    flit_t                       rsp_ej_flit = '0;
    wn_credit_t                  rsp_ej_credit;
    wn_qos_cfg_t                 qos_off;
    // Credit counts are checked by the crossing test
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [WnCntBits-1:0] req_inj_credits;
    logic        [WnCntBits-1:0] rsp_inj_credits;
    logic        [WnCntBits-1:0] req_ej_occupancy;
    logic        [WnCntBits-1:0] rsp_ej_occupancy;
    /* verilator lint_on UNUSEDSIGNAL */

    assign qos_off = '{en: 1'b0, rate: 9'd256, depth: 8'd32};

    wn_cdc #(
        .Cfg   (Cfg),
        .flit_t(flit_t)
    ) u_dut (
        .clk_tile_i           (clk_tile),
        .rst_tile_ni          (rst_tile_n),
        .clk_noc_i            (clk_noc),
        .rst_noc_ni           (rst_noc_n),
        .tile_x_i             (4'd3),
        .tile_y_i             (4'd2),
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
        .ini_rsp_hdr_ready_i  (1'b1),
        .ini_rsp_hdr_o        (ini_rsp_hdr),
        .ini_rsp_data_valid_o (ini_rsp_data_valid),
        .ini_rsp_data_ready_i (1'b1),
        .ini_rsp_data_o       (ini_rsp_data),
        .ini_rsp_be_o         (ini_rsp_be),
        .ini_rsp_last_o       (ini_rsp_last),
        .targ_req_hdr_valid_o (targ_req_hdr_valid),
        .targ_req_hdr_ready_i (1'b1),
        .targ_req_hdr_o       (targ_req_hdr),
        .targ_req_data_valid_o(targ_req_data_valid),
        .targ_req_data_ready_i(1'b1),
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
    // Network side: injection logs with one credit back per flit
    // ------------------------------------------------------------------------

    flit_t      req_inj_log            [$];
    flit_t      rsp_inj_log            [$];
    wn_credit_t req_owed               [$];
    wn_credit_t req_mc_owed            [$];
    wn_credit_t rsp_owed               [$];
    bit         req_credit_hold = 1'b0;
    bit         req_mc_hold = 1'b0;
    bit         rsp_credit_hold = 1'b0;

    // Request credits can be held back to model a congested local input. The
    // holds are written with nonblocking assignments, so that this process
    // sees each change at a known edge whatever the order of processes.
    always @(posedge clk_noc) begin
      if (req_inj_flit.valid && req_mc_hold && req_inj_flit.vc >= vc_mcast_id(Cfg, 0, 0)) begin
        req_mc_owed.push_back('{valid: 1'b1, vc: req_inj_flit.vc});
      end else if (req_inj_flit.valid) begin
        req_owed.push_back('{valid: 1'b1, vc: req_inj_flit.vc});
      end
      if (rsp_inj_flit.valid) rsp_owed.push_back('{valid: 1'b1, vc: rsp_inj_flit.vc});
      if (!rst_noc_n) begin
        req_owed.delete();
        req_mc_owed.delete();
        rsp_owed.delete();
      end
      if (!req_credit_hold && req_owed.size() != 0) req_inj_credit <= req_owed.pop_front();
      else if (!req_mc_hold && req_mc_owed.size() != 0) req_inj_credit <= req_mc_owed.pop_front();
      else req_inj_credit <= '0;
      if (!rsp_credit_hold && rsp_owed.size() != 0) rsp_inj_credit <= rsp_owed.pop_front();
      else rsp_inj_credit <= '0;
      if (rst_noc_n && req_inj_flit.valid) req_inj_log.push_back(req_inj_flit);
      if (rst_noc_n && rsp_inj_flit.valid) rsp_inj_log.push_back(rsp_inj_flit);
    end

    // ------------------------------------------------------------------------
    // Tile side: ejection logs, always ready
    // ------------------------------------------------------------------------

    wn_pkt_hdr_t targ_hdr_log        [$];
    int          targ_word_count = 0;
    wn_pkt_hdr_t ini_hdr_log         [$];
    int          ini_word_count = 0;

    always @(posedge clk_tile) begin
      if (targ_req_hdr_valid) targ_hdr_log.push_back(targ_req_hdr);
      if (targ_req_data_valid) targ_word_count++;
      if (ini_rsp_hdr_valid) ini_hdr_log.push_back(ini_rsp_hdr);
      if (ini_rsp_data_valid) ini_word_count++;
    end

    // ------------------------------------------------------------------------
    // Target guard ports: error responses ahead of the first new request
    // ------------------------------------------------------------------------

    int guard_errors = 0;
    int errors_at_pass = -1;
    bit watch_pass = 1'b0;

    // The pass is sampled ahead of the count, so an error response leaving in
    // the same cycle as the request is not counted before it.
    always @(posedge clk_noc) begin
      if (watch_pass && errors_at_pass < 0 && u_dut.u_targ_guard.req_valid_o &&
          u_dut.u_targ_guard.req_ready_i && u_dut.u_targ_guard.req_head_o) begin
        errors_at_pass = guard_errors;
      end
      if (u_dut.u_targ_guard.rsp_valid_o && u_dut.u_targ_guard.rsp_ready_i &&
          u_dut.u_targ_guard.rsp_head_o &&
          hdr_of(u_dut.u_targ_guard.rsp_data_o[WnHdrBits-1:0]).resp == WnRespSlverr) begin
        guard_errors++;
      end
    end

    // ------------------------------------------------------------------------
    // Headers and packets
    // ------------------------------------------------------------------------

    function automatic wn_pkt_hdr_t make_hdr(input wn_pkt_type_e ptype, input int len,
                                             input int resp_count, input logic [7:0] tag);
      wn_pkt_hdr_t hdr;
      hdr                = '0;
      hdr.hdr.ptype      = ptype;
      hdr.hdr.len        = WnLenBits'(len);
      hdr.hdr.resp_count = WnRespCntBits'(resp_count);
      hdr.hdr.tag        = wn_tag_t'(tag);
      hdr.hdr.dst_x      = 4'd3;
      hdr.hdr.dst_y      = 4'd2;
      hdr.hdr.src_x      = 4'd5;
      hdr.hdr.src_y      = 4'd6;
      hdr.hdr.addr       = 32'h100 + 32'(tag);
      hdr.hdr.beats      = 8'(len);
      hdr.hdr.bytes      = 9'(len);
      return hdr;
    endfunction

    function automatic wn_hdr_t flit_hdr(input flit_t flit);
      return hdr_of(flit.data[WnHdrBits-1:0]);
    endfunction

    // Tile-side request: header, then words until the count or a reset. Like
    // the initiator port, it stops offering as the network goes down, also in
    // mid-packet.
    task automatic send_request(input wn_pkt_hdr_t hdr, input int words);
      ini_req_hdr_valid <= 1'b1;
      ini_req_hdr       <= hdr;
      do @(posedge clk_tile); while (!ini_req_hdr_ready && rst_tile_n && net_ready);
      ini_req_hdr_valid <= 1'b0;
      for (int m = 0; m < words && rst_tile_n && net_ready; m++) begin
        ini_req_data_valid <= 1'b1;
        ini_req_data       <= {(DataBits / 8) {8'(m + 1)}};
        ini_req_be         <= '1;
        ini_req_last       <= (m == words - 1);
        do @(posedge clk_tile); while (!ini_req_data_ready && rst_tile_n && net_ready);
      end
      ini_req_data_valid <= 1'b0;
    endtask

    // Tile-side response: header, then words until the count or a reset
    task automatic send_response(input wn_pkt_hdr_t hdr, input int words);
      targ_rsp_hdr_valid <= 1'b1;
      targ_rsp_hdr       <= hdr;
      do @(posedge clk_tile); while (!targ_rsp_hdr_ready && rst_tile_n);
      targ_rsp_hdr_valid <= 1'b0;
      for (int m = 0; m < words && rst_tile_n; m++) begin
        targ_rsp_data_valid <= 1'b1;
        targ_rsp_data       <= {(DataBits / 8) {8'(m + 1)}};
        targ_rsp_be         <= '1;
        targ_rsp_last       <= (m == words - 1);
        do @(posedge clk_tile); while (!targ_rsp_data_ready && rst_tile_n);
      end
      targ_rsp_data_valid <= 1'b0;
    endtask

    // Network-side ejection of one packet, flit by flit, with credits
    int req_ej_credits = eject_depth(Cfg);
    int rsp_ej_credits = eject_depth(Cfg);

    always @(posedge clk_noc) begin
      if (req_ej_credit.valid) req_ej_credits++;
      if (rsp_ej_credit.valid) rsp_ej_credits++;
    end

    // Flits are driven with blocking writes at the falling edge, where the
    // credit count is also stable. A nonblocking clear followed by the next
    // flit in the same time step loses the flit in Verilator 5.052.
    task automatic eject(input bit response, input wn_pkt_hdr_t hdr, input int stop_after);
      int len;
      len = hdr.hdr.len;
      for (int k = 0; k < len && k < stop_after; k++) begin
        flit_t flit;
        flit       = '0;
        flit.valid = 1'b1;
        flit.head  = (k == 0);
        flit.tail  = (k == len - 1);
        if (k == 0) {flit.be, flit.data} = ImageBits'(PktHdrBits'(hdr));
        else begin
          flit.be   = '1;
          flit.data = {(Cfg.flit_width / 8) {8'(k)}};
        end

        @(negedge clk_noc);
        if (response) rsp_ej_flit = '0;
        else req_ej_flit = '0;
        while ((response ? rsp_ej_credits : req_ej_credits) == 0) @(negedge clk_noc);

        if (response) begin
          rsp_ej_credits--;
          rsp_ej_flit = flit;
        end else begin
          req_ej_credits--;
          req_ej_flit = flit;
        end
      end

      @(negedge clk_noc);
      if (response) rsp_ej_flit = '0;
      else req_ej_flit = '0;
    endtask


    task automatic noc_cycles(input int n);
      repeat (n) @(posedge clk_noc);
    endtask

    task automatic tile_reset(input int cycles);
      @(negedge clk_tile);
      #(137ps);
      rst_tile_n = 1'b0;
      repeat (cycles) @(posedge clk_tile);
      #(211ps);
      rst_tile_n = 1'b1;
    endtask

    task automatic noc_reset(input int cycles);
      @(negedge clk_noc);
      #(173ps);
      rst_noc_n = 1'b0;
      repeat (cycles) @(posedge clk_noc);
      #(97ps);
      rst_noc_n      = 1'b1;
      // The ejection models start again with full credits
      req_ej_credits = eject_depth(Cfg);
      rsp_ej_credits = eject_depth(Cfg);
    endtask

    // Wait for the port to open, then check that an access in the first cycle
    // after it opens is taken
    task automatic first_access(input string what);
      int          waited;
      wn_pkt_hdr_t hdr;
      waited = 0;
      while (!net_ready && waited < 200) begin
        @(posedge clk_tile);
        waited++;
      end
      check(net_ready, $sformatf("cfg %0d %s: port opens", c, what));
      hdr = make_hdr(WnPktReadReq, 1, 1, 8'h3c);
      ini_req_hdr_valid <= 1'b1;
      ini_req_hdr       <= hdr;
      @(posedge clk_tile);
      check(ini_req_hdr_ready, $sformatf("cfg %0d %s: request taken in the first cycle", c, what));
      ini_req_hdr_valid <= 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Scenarios
    // ------------------------------------------------------------------------

    initial begin
      wn_pkt_hdr_t hdr;
      wn_hdr_t     seen;
      int          count;
      int          seen_before;
      int          old_writes;
      int          waited;

      #1ps;
      rst_noc_n  = 1'b0;
      rst_tile_n = 1'b0;
      repeat (8) @(posedge clk_tile);
      rst_noc_n  = 1'b1;
      rst_tile_n = 1'b1;
      wait (net_ready);
      noc_cycles(10);

      // ----------------------------------------------------------------------
      // Multicast copies held at the router take every credit of the
      // multicast queue, and a unicast read still passes
      // ----------------------------------------------------------------------

      req_inj_log.delete();
      req_mc_hold <= 1'b1;
      count = 0;
      forever begin
        waited = 0;
        do begin
          @(posedge clk_tile);
          waited++;
        end while (!mc_room && waited < 40);
        if (!mc_room || count == 12) break;
        send_request(make_hdr(WnPktMcastWrite, FullLen, 1, 8'(8'h40 + count)), FullWords);
        count++;
      end
      check(count == 2 * Cfg.vc_mcast + 2, $sformatf(
            "cfg %0d %0d copies sent before the multicast credits ran out", c, count));
      seen_before = 0;
      foreach (req_inj_log[k]) if (req_inj_log[k].head) seen_before++;
      check(seen_before == 2 * Cfg.vc_mcast, $sformatf(
            "cfg %0d %0d copies admitted, one to each multicast VC", c, seen_before));
      send_request(make_hdr(WnPktReadReq, 1, 1, 8'h4f), 0);
      noc_cycles(20);
      check(req_inj_log.size() != 0 && req_inj_log[$].head && req_inj_log[$].tail && flit_hdr(
            req_inj_log[$]).ptype == WnPktReadReq, $sformatf(
            "cfg %0d read passes the held copies", c));
      req_mc_hold <= 1'b0;
      noc_cycles(40 + 4 * FullLen);
      seen_before = 0;
      foreach (req_inj_log[k]) if (req_inj_log[k].head) seen_before++;
      check(seen_before == count + 1, $sformatf("cfg %0d held copies injected", c));
      check(mc_room, $sformatf("cfg %0d multicast credits returned", c));

      // Answer them all, so that no count is left in this epoch
      foreach (req_inj_log[k]) begin
        if (req_inj_log[k].head) begin
          seen = flit_hdr(req_inj_log[k]);
          hdr = make_hdr(seen.ptype == WnPktReadReq ? WnPktReadResp : WnPktWriteAck, 1, 0, 8'h00);
          hdr.hdr.tag = seen.tag;
          eject(1'b1, hdr, 99);
        end
      end
      noc_cycles(20);
      req_inj_log.delete();
      ini_hdr_log.delete();

      // ----------------------------------------------------------------------
      // Old writes queued at a congested input drain after a tile reset, and
      // only the new write is held for their acks
      // ----------------------------------------------------------------------

      req_inj_log.delete();
      req_credit_hold <= 1'b1;
      old_writes      = 0;
      while (old_writes < 16 && req_inj_log.size() == old_writes * FullLen) begin
        send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'(8'h60 + old_writes)), FullWords);
        old_writes++;
        noc_cycles(20 + FullLen);
      end
      check(req_inj_log.size() < old_writes * FullLen, $sformatf(
            "cfg %0d old writes queued behind held credits", c));
      tile_reset(4);
      wait (net_ready);
      fork
        send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'h75), FullWords);
      join_none
      noc_cycles(20);
      req_credit_hold <= 1'b0;
      noc_cycles(100 + 4 * FullLen);
      count       = 0;
      seen_before = 0;
      foreach (req_inj_log[k]) begin
        if (req_inj_log[k].head) begin
          seen = flit_hdr(req_inj_log[k]);
          if (seen.tag.epoch == 2'd0) count++;
          else seen_before++;
        end
      end
      check(count == old_writes, $sformatf(
            "cfg %0d %0d of %0d old writes drained", c, count, old_writes));
      check(seen_before == 0, $sformatf("cfg %0d new write held for the old acks", c));
      for (int k = 0; k < old_writes; k++) begin
        hdr               = make_hdr(WnPktWriteAck, 1, 0, 8'(8'h60 + k));
        hdr.hdr.tag.epoch = 2'd0;
        eject(1'b1, hdr, 99);
      end
      wait fork;
      noc_cycles(40 + FullLen);
      seen_before = 0;
      foreach (req_inj_log[k]) begin
        if (req_inj_log[k].head && flit_hdr(req_inj_log[k]).tag.epoch == 2'd1) seen_before++;
      end
      check(seen_before == 1, $sformatf("cfg %0d new write released after the old acks", c));
      hdr               = make_hdr(WnPktWriteAck, 1, 0, 8'h75);
      hdr.hdr.tag.epoch = 2'd1;
      eject(1'b1, hdr, 99);
      noc_cycles(20);
      ini_hdr_log.delete();

      // ----------------------------------------------------------------------
      // Network reset with a word packed ahead of a header never offered
      // ----------------------------------------------------------------------

      req_inj_log.delete();
      ini_req_data_valid <= 1'b1;
      ini_req_data       <= {(DataBits / 8) {8'hee}};
      ini_req_be         <= '1;
      ini_req_last       <= 1'b0;
      repeat (3) @(posedge clk_tile);
      fork
        noc_reset(4);
        begin
          wait (!net_up);
          ini_req_data_valid <= 1'b0;
        end
      join
      wait (net_ready);
      noc_cycles(10);
      send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'h2e), FullWords);
      noc_cycles(40);
      check(req_inj_log.size() == FullLen, $sformatf(
            "cfg %0d write after the orphan word has %0d flits", c, req_inj_log.size()));
      if (req_inj_log.size() > 1) begin
        check(req_inj_log[1].data[7:0] == 8'h01, $sformatf(
              "cfg %0d first payload byte is the new write's", c));
        count = 0;
        foreach (req_inj_log[k]) begin
          for (int b = 0; b < F; b++) if (k != 0 && req_inj_log[k].data[b*8+:8] == 8'hee) count++;
        end
        check(count == 0, $sformatf("cfg %0d no orphan byte in the new write", c));
      end

      // Its ack leaves the counts as they were
      if (req_inj_log.size() != 0) begin
        hdr         = make_hdr(WnPktWriteAck, 1, 0, 8'h2e);
        hdr.hdr.tag = flit_hdr(req_inj_log[0]).tag;
        eject(1'b1, hdr, 99);
        noc_cycles(20);
      end
      req_inj_log.delete();
      ini_hdr_log.delete();

      // ----------------------------------------------------------------------
      // Initiator: tile reset in mid-packet, epoch discard and write hold
      // ----------------------------------------------------------------------

      send_request(make_hdr(WnPktReadReq, 1, 1, 8'h01), 0);
      noc_cycles(20);
      check(req_inj_log.size() == 1, $sformatf("cfg %0d read injected", c));
      if (req_inj_log.size() != 0) begin
        seen = flit_hdr(req_inj_log[0]);
        check(seen.tag.epoch == 2'd0, $sformatf("cfg %0d first epoch is 0", c));
      end
      req_inj_log.delete();

      // A full write cut off by a tile reset after two of its words
      fork
        send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'h22), FullWords);
        begin
          repeat (3) @(posedge clk_tile);
          tile_reset(6);
        end
      join
      noc_cycles(40);
      count = 0;
      foreach (req_inj_log[i]) begin
        if (req_inj_log[i].head) begin
          seen = flit_hdr(req_inj_log[i]);
          check(seen.ptype == WnPktWriteReq && seen.tag.epoch == 2'd0, $sformatf(
                "cfg %0d cut write keeps its epoch", c));
        end
        count++;
      end
      check(count == FullLen, $sformatf(
            "cfg %0d cut write completed to %0d flits, saw %0d", c, FullLen, count));
      if (req_inj_log.size() == FullLen) begin
        check(req_inj_log[FullLen-1].be == '0 && req_inj_log[FullLen-1].tail, $sformatf(
              "cfg %0d cut write ends with zero enables", c));
      end
      req_inj_log.delete();

      // An access in the first cycle after the tile reset, with the new epoch
      first_access("tile reset");
      noc_cycles(20);
      check(req_inj_log.size() == 1, $sformatf("cfg %0d read after tile reset injected", c));
      if (req_inj_log.size() != 0) begin
        seen = flit_hdr(req_inj_log[0]);
        check(seen.tag.epoch == 2'd1, $sformatf("cfg %0d epoch after one tile reset", c));
      end
      req_inj_log.delete();

      // A new write waits for the old write's ack
      fork
        send_request(make_hdr(WnPktWriteReq, 2, 1, 8'h23), 1);
      join_none
      noc_cycles(60);
      check(req_inj_log.size() == 0, $sformatf("cfg %0d new write held behind old ack", c));

      // The old read response and the old write ack are discarded
      seen_before = ini_hdr_log.size();
      eject(1'b1, make_hdr(WnPktReadResp, 1, 0, 8'h01), 99);
      eject(1'b1, make_hdr(WnPktWriteAck, 1, 0, 8'h22), 99);
      noc_cycles(30);
      check(ini_hdr_log.size() == seen_before, $sformatf("cfg %0d old-epoch responses discarded", c
            ));
      check(req_inj_log.size() == 2, $sformatf(
            "cfg %0d held write released, %0d flits", c, req_inj_log.size()));
      if (req_inj_log.size() != 0) begin
        seen = flit_hdr(req_inj_log[0]);
        check(seen.tag.epoch == 2'd1, $sformatf("cfg %0d released write epoch", c));
      end
      req_inj_log.delete();

      // Responses of the current epoch are delivered
      hdr               = make_hdr(WnPktReadResp, 1, 0, 8'h3c);
      hdr.hdr.tag.epoch = 2'd1;
      eject(1'b1, hdr, 99);
      hdr               = make_hdr(WnPktWriteAck, 1, 0, 8'h23);
      hdr.hdr.tag.epoch = 2'd1;
      eject(1'b1, hdr, 99);
      noc_cycles(30);
      check(ini_hdr_log.size() == seen_before + 2, $sformatf(
            "cfg %0d current responses delivered", c));

      // A response arriving while the tile is held in reset is discarded and
      // counted, and a response cut off on ejection is dropped to its end
      send_request(make_hdr(WnPktReadReq, 1, 1, 8'h05), 0);
      noc_cycles(20);
      req_inj_log.delete();
      seen_before = ini_hdr_log.size();
      fork
        tile_reset(40);
        begin
          noc_cycles(8);
          hdr               = make_hdr(WnPktReadResp, FullLen, 0, 8'h05);
          hdr.hdr.tag.epoch = 2'd1;
          eject(1'b1, hdr, 99);
        end
      join
      wait (net_ready);
      noc_cycles(10);
      check(ini_hdr_log.size() == seen_before, $sformatf(
            "cfg %0d response in tile reset discarded", c));
      check(rsp_ej_credits == eject_depth(Cfg), $sformatf(
            "cfg %0d ejection drained during tile reset", c));

      // Epoch 2 now, and a write passes at once because nothing old is due
      send_request(make_hdr(WnPktWriteReq, 2, 1, 8'h26), 1);
      noc_cycles(30);
      check(req_inj_log.size() == 2, $sformatf("cfg %0d write with nothing old due", c));
      if (req_inj_log.size() != 0) begin
        seen = flit_hdr(req_inj_log[0]);
        check(seen.tag.epoch == 2'd2, $sformatf("cfg %0d epoch after two tile resets", c));
      end
      req_inj_log.delete();
      hdr               = make_hdr(WnPktWriteAck, 1, 0, 8'h26);
      hdr.hdr.tag.epoch = 2'd2;
      eject(1'b1, hdr, 99);
      noc_cycles(20);
      ini_hdr_log.delete();

      // ----------------------------------------------------------------------
      // Target: kept headers, error responses and requests in reset
      // ----------------------------------------------------------------------

      targ_hdr_log.delete();
      rsp_inj_log.delete();
      eject(1'b0, make_hdr(WnPktReadReq, 1, 1, 8'h41), 99);
      eject(1'b0, make_hdr(WnPktWriteReq, FullLen, 1, 8'h42), 99);
      hdr = make_hdr(WnPktMcastWrite, 2, 3, 8'h43);
      eject(1'b0, hdr, 99);
      eject(1'b0, make_hdr(WnPktReadReq, 1, 1, 8'h44), 99);
      noc_cycles(30 + 2 * FullWords);
      check(targ_hdr_log.size() == 4, $sformatf("cfg %0d four requests reach the tile", c));

      // The tile answers the last read whole, and is reset in the middle of
      // its answer to the first one
      hdr           = make_hdr(WnPktReadResp, 1, 0, 8'h44);
      hdr.hdr.dst_x = 4'd5;
      hdr.hdr.dst_y = 4'd6;
      send_response(hdr, 0);
      noc_cycles(20);
      check(rsp_inj_log.size() == 1, $sformatf("cfg %0d whole response injected", c));
      rsp_inj_log.delete();
      fork
        begin
          hdr           = make_hdr(WnPktReadResp, FullLen, 0, 8'h41);
          hdr.hdr.dst_x = 4'd5;
          hdr.hdr.dst_y = 4'd6;
          send_response(hdr, FullWords);
        end
        begin
          repeat (3) @(posedge clk_tile);
          tile_reset(30);
        end
        begin
          // A request arriving during the reset is answered with an error
          noc_cycles(12);
          eject(1'b0, make_hdr(WnPktWriteReq, FullLen, 1, 8'h45), 99);
        end
      join
      noc_cycles(40);
      count = 0;
      foreach (rsp_inj_log[i]) begin
        seen = flit_hdr(rsp_inj_log[i]);
        check(rsp_inj_log[i].head && rsp_inj_log[i].tail, $sformatf(
              "cfg %0d only header-only responses after the reset", c));
        check(
            seen.resp == WnRespSlverr && seen.dst_x == 4'd5 && seen.dst_y == 4'd6 &&
              seen.src_x == 4'd3 && seen.src_y == 4'd2,
            $sformatf("cfg %0d error response fields", c));
        if (seen.tag == 8'h43 || seen.tag == 8'h42 || seen.tag == 8'h45) begin
          check(seen.ptype == WnPktWriteAck, $sformatf("cfg %0d error ack for a write", c));
        end else begin
          check(seen.ptype == WnPktReadResp && seen.tag == 8'h41, $sformatf(
                "cfg %0d error read response, tag %0h", c, seen.tag));
        end
        count++;
      end
      check(count == 4, $sformatf("cfg %0d four error responses, saw %0d", c, count));
      check(targ_hdr_log.size() == 4, $sformatf("cfg %0d request in reset kept from the tile", c));
      rsp_inj_log.delete();

      // Requests reach the tile again once the errors are out
      noc_cycles(10);
      eject(1'b0, make_hdr(WnPktReadReq, 1, 1, 8'h46), 99);
      noc_cycles(30);
      check(targ_hdr_log.size() == 5, $sformatf("cfg %0d request after tile reset", c));
      hdr           = make_hdr(WnPktReadResp, 1, 0, 8'h46);
      hdr.hdr.dst_x = 4'd5;
      hdr.hdr.dst_y = 4'd6;
      send_response(hdr, 0);
      noc_cycles(20);
      check(rsp_inj_log.size() == 1 && rsp_inj_log[0].head, $sformatf(
            "cfg %0d answer after tile reset", c));
      rsp_inj_log.delete();
      targ_hdr_log.delete();

      // ----------------------------------------------------------------------
      // Network reset alone in mid-packet on all four crossings
      // ----------------------------------------------------------------------

      eject(1'b0, make_hdr(WnPktReadReq, 1, 1, 8'h62), 99);
      send_request(make_hdr(WnPktReadReq, 1, 1, 8'h68), 0);
      noc_cycles(20);
      check(targ_hdr_log.size() == 1, $sformatf("cfg %0d read seen_before network reset", c));
      hdr           = make_hdr(WnPktReadResp, FullLen, 0, 8'h62);
      hdr.hdr.dst_x = 4'd5;
      hdr.hdr.dst_y = 4'd6;
      fork
        send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'h61), FullWords);
        send_response(hdr, FullWords);
        eject(1'b0, make_hdr(WnPktWriteReq, FullLen, 1, 8'h63), 3);
        eject(1'b1, make_hdr(WnPktReadResp, FullLen, 0, 8'he8), 3);
        begin
          noc_cycles(2);
          noc_reset(10);
        end
      join
      req_inj_log.delete();
      rsp_inj_log.delete();
      targ_hdr_log.delete();
      ini_hdr_log.delete();

      // Every stream is empty after the reset, and the next packets whole
      first_access("network reset");
      noc_cycles(20);
      check(req_inj_log.size() == 1 && req_inj_log[0].head && req_inj_log[0].tail, $sformatf(
            "cfg %0d first request after network reset", c));
      req_inj_log.delete();
      send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'h65), FullWords);
      noc_cycles(40);
      check(req_inj_log.size() == FullLen && req_inj_log[0].head, $sformatf(
            "cfg %0d whole write after network reset, %0d flits", c, req_inj_log.size()));
      check(rsp_inj_log.size() == 0 && ini_hdr_log.size() == 0, $sformatf(
            "cfg %0d nothing left over from seen_before the network reset", c));
      targ_word_count = 0;
      eject(1'b0, make_hdr(WnPktWriteReq, FullLen, 1, 8'h67), 99);
      noc_cycles(30 + 2 * FullWords);
      check(targ_hdr_log.size() == 1 && targ_word_count == FullWords, $sformatf(
            "cfg %0d whole request ejected after network reset", c));
      hdr           = make_hdr(WnPktWriteAck, 1, 0, 8'h67);
      hdr.hdr.dst_x = 4'd5;
      hdr.hdr.dst_y = 4'd6;
      send_response(hdr, 0);
      noc_cycles(20);
      check(rsp_inj_log.size() == 1, $sformatf("cfg %0d answer after network reset", c));

      // ----------------------------------------------------------------------
      // Network reset while a request word waits at the full crossing
      // ----------------------------------------------------------------------

      req_inj_log.delete();
      req_credit_hold <= 1'b1;
      fork
        // Enough packets to fill the router's input buffer behind the held
        // credits and then the crossing
        for (int k = 0; k < int'(buf_depth(Cfg) / FullLen) + 8 && net_ready; k++) begin
          send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'(8'h70 + k)), FullWords);
        end
        begin
          waited = 0;
          do begin
            @(posedge clk_tile);
            waited++;
          end while (!(ini_req_data_valid && !ini_req_data_ready) && waited < 2000);
          check(waited < 2000, $sformatf("cfg %0d request stream stalls in mid-packet", c));
          repeat (2) @(posedge clk_tile);
          noc_reset(6);
        end
      join
      req_credit_hold <= 1'b0;
      req_inj_log.delete();

      // The cut packet is forgotten, so the next ones are taken and stay whole
      first_access("network reset in mid-packet");
      noc_cycles(20);
      check(req_inj_log.size() == 1 && req_inj_log[0].head && req_inj_log[0].tail, $sformatf(
            "cfg %0d read after the cut packet", c));
      req_inj_log.delete();
      send_request(make_hdr(WnPktWriteReq, FullLen, 1, 8'h78), FullWords);
      noc_cycles(40 + 2 * FullLen);
      check(req_inj_log.size() == FullLen && req_inj_log[0].head && req_inj_log[FullLen-1].tail,
            $sformatf("cfg %0d write after the cut packet has %0d flits", c, req_inj_log.size()));
      if (req_inj_log.size() > 1) begin
        seen = flit_hdr(req_inj_log[0]);
        check(seen.addr[7:0] == 8'h78 && req_inj_log[1].data[7:0] == 8'h01, $sformatf(
              "cfg %0d write after the cut packet carries its own payload", c));
      end
      req_inj_log.delete();

      // ----------------------------------------------------------------------
      // Four tile resets with a read still out: the epoch comes round again
      // ----------------------------------------------------------------------

      req_inj_log.delete();
      send_request(make_hdr(WnPktReadReq, 1, 1, 8'h09), 0);
      noc_cycles(20);
      check(req_inj_log.size() == 1, $sformatf("cfg %0d read before four resets", c));
      if (req_inj_log.size() != 0) begin
        seen = flit_hdr(req_inj_log[0]);
        check(seen.tag.epoch == 2'd0, $sformatf("cfg %0d epoch after network reset", c));
      end
      for (int k = 0; k < 4; k++) begin
        tile_reset(4);
        noc_cycles(20);
      end
      noc_cycles(100);
      check(!net_ready, $sformatf("cfg %0d port stays closed for the old read", c));
      ini_hdr_log.delete();

      // The read, and the two requests sent since the network reset, are
      // still owed in this epoch
      eject(1'b1, make_hdr(WnPktReadResp, 1, 0, 8'h3c), 99);
      eject(1'b1, make_hdr(WnPktWriteAck, 1, 0, 8'h38), 99);
      noc_cycles(20);
      check(!net_ready, $sformatf("cfg %0d port closed while one is owed", c));
      eject(1'b1, make_hdr(WnPktReadResp, 1, 0, 8'h09), 99);
      noc_cycles(20);
      check(ini_hdr_log.size() == 0, $sformatf("cfg %0d responses of four resets earlier dropped", c
            ));
      first_access("fourth tile reset");

      // ----------------------------------------------------------------------
      // Target: the last error response waits for room while a new request
      // waits behind it
      // ----------------------------------------------------------------------

      // With response credits held, the tile answers reads until the
      // injection queue is full and its answer stalls. Header-only answers
      // stall whole. Full answers (+cut_stalled) stall in mid-packet, so the
      // reset below also cuts a packet behind complete ones.
      rsp_credit_hold <= 1'b1;
      count           = 0;
      waited          = 0;
      while (waited < 300 && count < 400) begin
        seen_before = targ_hdr_log.size();
        eject(1'b0, make_hdr(WnPktReadReq, 1, 1, 8'h80 + 8'(count % 64)), 99);
        while (targ_hdr_log.size() == seen_before) noc_cycles(1);
        hdr           = make_hdr(WnPktReadResp, cut_stalled ? FullLen : 1, 0, 8'h80 + 8'(count % 64));
        hdr.hdr.dst_x = 4'd5;
        hdr.hdr.dst_y = 4'd6;
        waited        = 0;
        fork
          send_response(hdr, cut_stalled ? FullWords : 0);
        join_none

        // The count is raised in a statement of its own, because Verilator
        // 5.052 mishandles the temporary of an increment inside an expression
        // in a generate loop. Here it came out one or two bits wide, so the
        // stall was never seen, or the build stopped with an internal error.
        while (targ_rsp_hdr_valid || targ_rsp_data_valid || waited == 0) begin
          noc_cycles(1);
          waited++;
          if (waited >= 300) break;
        end
        count++;
      end
      check(waited >= 300, $sformatf("cfg %0d response stream stalls without credits", c));

      // The stalled answer is cut by a tile reset, and a new request arrives
      // once the tile is up
      rsp_inj_log.delete();
      targ_hdr_log.delete();
      guard_errors   = 0;
      errors_at_pass = -1;
      watch_pass     = 1'b0;
      tile_reset(30);
      noc_cycles(40);
      watch_pass <= 1'b1;
      eject(1'b0, make_hdr(WnPktReadReq, 1, 1, 8'hd0), 99);
      noc_cycles(40);

      // One credit at a time, so that each error response waits for room
      waited = 0;
      while (targ_hdr_log.size() == 0 && waited < 600) begin
        rsp_credit_hold <= 1'b0;
        noc_cycles(1);
        rsp_credit_hold <= 1'b1;
        noc_cycles(19);
        waited++;
      end
      rsp_credit_hold <= 1'b0;
      noc_cycles(100);
      count = 0;
      // Body flits of the drained answers are payload, and their bytes can
      // decode as a status field, so only headers are counted
      foreach (rsp_inj_log[i]) begin
        if (rsp_inj_log[i].head && flit_hdr(rsp_inj_log[i]).resp == WnRespSlverr) count++;
      end
      check(targ_hdr_log.size() == 1 && targ_hdr_log[0].hdr.tag == 8'hd0, $sformatf(
            "cfg %0d request after stalled error responses", c));
      check(count != 0 && errors_at_pass == count && guard_errors == count, $sformatf(
            "cfg %0d request passed after %0d of %0d error responses, %0d built", c, errors_at_pass,
            count, guard_errors));
      hdr           = make_hdr(WnPktReadResp, 1, 0, 8'hd0);
      hdr.hdr.dst_x = 4'd5;
      hdr.hdr.dst_y = 4'd6;
      send_response(hdr, 0);
      noc_cycles(20);
      watch_pass <= 1'b0;
      rsp_inj_log.delete();
      targ_hdr_log.delete();
      ini_hdr_log.delete();

      $display("cfg %0d (tile_sync %0d) finished at %0t", c, Cfg.tile_sync, $time);
      cfgs_done++;
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------

  initial begin
    fork
      wait (cfgs_done == NumCfgs);
      #(200us);
    join_any
    if (cfgs_done != NumCfgs) begin
      failed++;
      $display("FAIL: timeout with %0d of %0d configurations done", cfgs_done, NumCfgs);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cdc_reset failed");
    $finish;
  end

endmodule
