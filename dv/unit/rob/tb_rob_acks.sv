// ============================================================================
// tb_rob_acks.sv : write slots with many acks and network resets
// ============================================================================

module tb_rob_acks;
  import wn_pkg::*;
  import wn_rob_pkg::*;
  import wn_build_pkg::*;

  localparam int IdBits = Cfg.axi_id_width;
  localparam int DataBits = Cfg.axi_data_width;
  localparam int NumIds = 4;
  localparam int NumBursts = 600;
  localparam int Timeout = 200000;
  localparam int FlushAt[2] = '{3000, 9000};

  int unsigned seed = 1;
  int          passed = 0;
  int          failed = 0;

  // --------------------------------------------------------------------------
  // Random numbers and checks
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
      if (failed <= 20) $display("FAIL: %s", what);
    end
  endfunction

  function automatic wn_resp_e worse(input wn_resp_e a, input wn_resp_e b);
    if (a == WnRespDecerr || b == WnRespDecerr) return WnRespDecerr;
    if (a == WnRespSlverr || b == WnRespSlverr) return WnRespSlverr;
    return WnRespOkay;
  endfunction

  function automatic wn_resp_e random_resp();
    int pick;
    pick = urange(0, 99);
    if (pick < 6) return WnRespSlverr;
    if (pick < 9) return WnRespDecerr;
    if (pick < 12) return WnRespExokay;
    return WnRespOkay;
  endfunction

  // --------------------------------------------------------------------------
  // Packets to issue and acks still to send
  // --------------------------------------------------------------------------

  localparam int MaxAcks = 300;

  typedef struct {
    int       burst;
    int       id;
    bit       last;
    bit       local_resp;
    wn_resp_e status;
    int       acks;
    wn_resp_e resp[MaxAcks];
  } packet_t;

  typedef struct {
    int       burst;
    int       slot;
    int       sent;
    int       acks;
    wn_resp_e resp[MaxAcks];
  } pending_t;

  packet_t  issue_queue  [        $];
  pending_t pending      [        $];
  int       b_order      [   NumIds] [$];

  // A burst's B carries the worst status of the acks that reached the ROB,
  // of its local answer, and SLVERR when a network reset cut it
  wn_resp_e burst_worst  [NumBursts];
  bit       burst_started[NumBursts];

  function automatic void make_bursts();
    for (int n = 0; n < NumBursts; n++) begin
      int id;
      int packets;
      id             = urange(0, NumIds - 1);
      packets        = urange(1, 4);
      burst_worst[n] = WnRespOkay;
      if (chance(5)) begin
        packet_t item;
        item.burst      = n;
        item.id         = id;
        item.last       = 1'b1;
        item.local_resp = 1'b1;
        item.status     = chance(50) ? WnRespDecerr : WnRespSlverr;
        item.acks       = 0;
        issue_queue.push_back(item);
        burst_worst[n] = item.status;
      end else begin
        for (int p = 0; p < packets; p++) begin
          packet_t item;
          item.burst      = n;
          item.id         = id;
          item.last       = (p == packets - 1);
          item.local_resp = 1'b0;
          item.status     = WnRespOkay;
          item.acks       = chance(30) ? urange(2, MaxAcks) : urange(1, 8);
          for (int a = 0; a < item.acks; a++) item.resp[a] = random_resp();
          issue_queue.push_back(item);
        end
      end
      b_order[id].push_back(n);
    end
  endfunction

  // As the initiator port does, the rest of a started burst becomes one
  // local SLVERR answer and every slot still owed acks ends with SLVERR
  function automatic void cut_outstanding();
    packet_t kept    [$];
    bit      replaced[int];
    foreach (pending[i])
    burst_worst[pending[i].burst] = worse(burst_worst[pending[i].burst], WnRespSlverr);
    pending.delete();
    foreach (issue_queue[i]) begin
      packet_t item;
      item = issue_queue[i];
      if (!burst_started[item.burst]) begin
        kept.push_back(item);
      end else if (!replaced.exists(item.burst)) begin
        replaced[item.burst]    = 1'b1;
        item.last               = 1'b1;
        item.local_resp         = 1'b1;
        item.status             = WnRespSlverr;
        item.acks               = 0;
        burst_worst[item.burst] = worse(burst_worst[item.burst], WnRespSlverr);
        kept.push_back(item);
      end
    end
    issue_queue = kept;
  endfunction

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           flush = 1'b0;
  logic                           cut;
  logic                           alloc_valid = 1'b0;
  logic                           alloc_ready;
  logic          [WnSlotBits-1:0] alloc_slot;
  logic          [    IdBits-1:0] alloc_id = '0;
  rob_alloc_t                     alloc = '0;
  logic                           hazard;
  logic                           rd_alloc_ready;
  logic          [WnSlotBits-1:0] rd_alloc_slot;
  logic                           rd_hazard;
  logic                           rsp_hdr_valid = 1'b0;
  logic                           rsp_hdr_ready;
  wn_hdr_t                        rsp_hdr = '0;
  logic                           rsp_data_ready;
  logic                           b_valid;
  logic                           b_ready = 1'b0;
  logic          [    IdBits-1:0] b_id;
  wn_resp_e                       b_resp;
  logic                           r_valid;
  logic          [    IdBits-1:0] r_id;
  logic          [  DataBits-1:0] r_data;
  wn_resp_e                       r_resp;
  logic                           r_last;
  wn_err_event_t                  err_event;

  always #5 clk = !clk;

  wn_rob #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .rd_alloc_valid_i(1'b0),
      .rd_alloc_ready_o(rd_alloc_ready),
      .rd_alloc_slot_o (rd_alloc_slot),
      .rd_alloc_id_i   ('0),
      .rd_alloc_i      ('0),
      .rd_query_id_i   ('0),
      .rd_query_i      ('0),
      .rd_hazard_o     (rd_hazard),
      .wr_alloc_valid_i(alloc_valid),
      .wr_alloc_ready_o(alloc_ready),
      .wr_alloc_slot_o (alloc_slot),
      .wr_alloc_id_i   (alloc_id),
      .wr_alloc_i      (alloc),
      .wr_query_id_i   (alloc_id),
      .wr_query_i      (alloc.place),
      .wr_hazard_o     (hazard),
      .rsp_hdr_valid_i (rsp_hdr_valid),
      .rsp_hdr_ready_o (rsp_hdr_ready),
      .rsp_hdr_i       (rsp_hdr),
      .rsp_data_valid_i(1'b0),
      .rsp_data_ready_o(rsp_data_ready),
      .rsp_data_i      ('0),
      .rsp_last_i      (1'b0),
      .b_valid_o       (b_valid),
      .b_ready_i       (b_ready),
      .b_id_o          (b_id),
      .b_resp_o        (b_resp),
      .r_valid_o       (r_valid),
      .r_ready_i       (1'b1),
      .r_id_o          (r_id),
      .r_data_o        (r_data),
      .r_resp_o        (r_resp),
      .r_last_o        (r_last),
      .err_event_o     (err_event),
      .cut_o           (cut)
  );

  // --------------------------------------------------------------------------
  // Slot allocation, acks and B
  // --------------------------------------------------------------------------

  int b_count = 0;
  int error_acks = 0;
  int error_events = 0;
  int cut_seen = 0;
  int flush_bursts = 0;
  bit flushed_q = 1'b0;
  int ack_burst = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (alloc_valid && alloc_ready) begin
        packet_t  item;
        pending_t entry;
        item                      = issue_queue.pop_front();
        burst_started[item.burst] = 1'b1;
        if (!item.local_resp) begin
          entry.burst = item.burst;
          entry.slot  = int'(alloc_slot);
          entry.sent  = 0;
          entry.acks  = item.acks;
          entry.resp  = item.resp;
          pending.push_back(entry);
        end
      end

      // Nothing arrives while the network is in reset, and the acks still
      // owed are lost
      if (flush) begin
        if (cut) cut_seen++;
        if (!flushed_q) flush_bursts += pending.size();
        cut_outstanding();
        rsp_hdr_valid <= 1'b0;
      end
      flushed_q = flush;

      alloc_valid <= 1'b0;
      if (issue_queue.size() != 0 && chance(70) && (!flush || issue_queue[0].local_resp)) begin
        packet_t item;
        item = issue_queue[0];
        alloc_valid <= 1'b1;
        alloc_id <= IdBits'(item.id);
        alloc <= '{
            place: '0,
            local_resp: item.local_resp,
            status: item.status,
            last: item.last,
            offset: '0,
            size: '0,
            beats: '0,
            burst: WnBurstIncr,
            expected: WnRespCntBits'(item.acks)
        };
      end

      // Acks arrive in any order across slots; each counts once it is taken
      if (rsp_hdr_valid && rsp_hdr_ready && !flush) begin
        rsp_hdr_valid <= 1'b0;
        burst_worst[ack_burst] = worse(burst_worst[ack_burst], rsp_hdr.resp);
        if (rsp_hdr.resp == WnRespSlverr || rsp_hdr.resp == WnRespDecerr) error_acks++;
      end
      if (!flush && (!rsp_hdr_valid || rsp_hdr_ready) && pending.size() != 0 && chance(80)) begin
        int       pick;
        wn_resp_e resp;
        pick      = urange(0, pending.size() - 1);
        resp      = pending[pick].resp[pending[pick].sent];
        ack_burst = pending[pick].burst;
        pending[pick].sent++;
        rsp_hdr_valid        <= 1'b1;
        rsp_hdr              <= '0;
        rsp_hdr.ptype        <= WnPktWriteAck;
        rsp_hdr.tag.is_write <= 1'b1;
        rsp_hdr.tag.slot     <= WnSlotBits'(pending[pick].slot);
        rsp_hdr.resp         <= resp;
        rsp_hdr.len          <= WnLenBits'(1);
        if (pending[pick].sent == pending[pick].acks) pending.delete(pick);
      end

      if (b_valid && b_ready) begin
        int id;
        id = int'(b_id);
        b_count++;
        if (id >= NumIds || b_order[id].size() == 0) begin
          check(1'b0, $sformatf("B for ID %0d with nothing outstanding", id));
        end else begin
          wn_resp_e want;
          want = burst_worst[b_order[id].pop_front()];
          check(b_resp == want, $sformatf("B ID %0d: resp %0d, expected %0d", id, b_resp, want));
        end
      end
      b_ready <= chance(60);
      if (err_event.valid) error_events++;
      if (r_valid) check(1'b0, "R beat without a read");
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  function automatic bit all_done();
    if (issue_queue.size() != 0 || pending.size() != 0) return 0;
    for (int id = 0; id < NumIds; id++) if (b_order[id].size() != 0) return 0;
    return 1;
  endfunction

  initial begin
    int cycle;
    void'($value$plusargs("seed=%d", seed));
    rng_state = seed * 32'h9E37_79B9 + 32'd1;
    make_bursts();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    cycle = 0;
    while (!all_done() && cycle < Timeout) begin
      @(posedge clk);
      cycle++;
      foreach (FlushAt[k]) begin
        if (cycle == FlushAt[k]) flush <= 1'b1;
        if (cycle == FlushAt[k] + 5 + 7 * k) flush <= 1'b0;
      end
    end
    repeat (10) @(posedge clk);
    check(all_done(), "every burst answered");
    check(error_events == error_acks, $sformatf(
          "%0d error events for %0d error acks", error_events, error_acks));
    check(flush_bursts != 0 && cut_seen != 0, $sformatf(
          "network resets cut %0d slots and were reported in %0d cycles", flush_bursts, cut_seen));
    $display("tb_rob_acks: network resets cut %0d slots", flush_bursts);
    $display("tb_rob_acks: %0d bursts, %0d B, %0d cycles", NumBursts, b_count, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rob_acks failed");
    $finish;
  end

endmodule
