// ============================================================================
// tb_targ_ack.sv : write ack status of the target port
// ============================================================================

module tb_targ_ack;
  import wn_pkg::*;
  import wn_build_pkg::*;

  localparam int DataBits = Cfg.axi_data_width;
  localparam int StrbBits = DataBits / 8;
  localparam int WordBytes = StrbBits;
  localparam int FlitBytes = Cfg.flit_width / 8;
  localparam int Size = $clog2(WordBytes);
  localparam int Flits = (WordBytes + FlitBytes - 1) / FlitBytes;
  localparam int Words = (Flits * FlitBytes + WordBytes - 1) / WordBytes;
  localparam int Directed = 8;
  localparam int Random = 400;

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  function automatic wn_resp_e worse(input wn_resp_e a, input wn_resp_e b);
    if (a == WnRespDecerr || b == WnRespDecerr) return WnRespDecerr;
    if (a == WnRespSlverr || b == WnRespSlverr) return WnRespSlverr;
    return WnRespOkay;
  endfunction

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  targ_req_t         axi_req;
  targ_resp_t        axi_resp;
  logic              req_hdr_valid = 1'b0;
  logic              req_hdr_ready;
  wn_pkt_hdr_t       req_hdr = '0;
  logic              req_data_valid = 1'b0;
  logic              req_data_ready;
  logic [DataBits-1:0] req_data = '0;
  logic [StrbBits-1:0] req_be = '0;
  logic              req_last = 1'b0;
  logic              rsp_hdr_valid;
  logic              rsp_hdr_ready = 1'b0;
  wn_pkt_hdr_t       rsp_hdr;
  logic              rsp_data_valid;
  logic              rsp_data_ready;
  // The response crossing takes a packet's words after its header
  bit                data_open = 1'b0;

  assign rsp_data_ready = data_open;
  logic [DataBits-1:0] rsp_data;
  logic [StrbBits-1:0] rsp_be;
  logic              rsp_last;

  always #5 clk = !clk;

  wn_ni_targ #(
      .Cfg        (Cfg),
      .targ_req_t (targ_req_t),
      .targ_resp_t(targ_resp_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tile_x_i        (4'd1),
      .tile_y_i        (4'd0),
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

  // --------------------------------------------------------------------------
  // Requests: one full-width beat each, writes and reads
  // --------------------------------------------------------------------------

  typedef struct {
    bit       write;
    wn_resp_e hdr_resp;
    wn_resp_e b_resp;
  } req_t;

  req_t     reqs     [$];
  req_t     by_tag   [int];
  int       next_tag = 0;
  int       acks = 0;
  int       reads = 0;
  wn_resp_e b_of_addr[longint];

  function automatic wn_hdr_t make_hdr(input int tag, input req_t req);
    wn_hdr_t hdr;
    hdr            = '0;
    hdr.ptype      = req.write ? WnPktWriteReq : WnPktReadReq;
    hdr.dst_x      = 4'd1;
    hdr.dst_y      = 4'd0;
    hdr.src_x      = 4'd0;
    hdr.src_y      = 4'd0;
    hdr.tag        = '{epoch: '0, is_write: req.write, slot: WnSlotBits'(tag)};
    hdr.len        = req.write ? WnLenBits'(Flits + 1) : WnLenBits'(1);
    hdr.resp_count = WnRespCntBits'(1);
    hdr.last       = 1'b1;
    hdr.addr       = WnLocalAddrMax'(tag * 256);
    hdr.beats      = 8'd0;
    hdr.size       = 3'(Size);
    hdr.burst      = WnBurstIncr;
    hdr.bytes      = 9'(WordBytes);
    hdr.resp       = req.hdr_resp;
    return hdr;
  endfunction

  initial begin
    wn_resp_e resps[4];
    resps = '{WnRespOkay, WnRespExokay, WnRespSlverr, WnRespDecerr};
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < 4; b++) begin
        reqs.push_back('{write: 1'b1, hdr_resp: h ? WnRespSlverr : WnRespOkay, b_resp: resps[b]});
      end
    end
    for (int n = 0; n < Random; n++) begin
      req_t req;
      req.write    = ($urandom_range(0, 3) != 0);
      req.hdr_resp = (req.write && $urandom_range(0, 2) == 0) ? WnRespSlverr : WnRespOkay;
      req.b_resp   = resps[$urandom_range(0, 3)];
      reqs.push_back(req);
    end
  end

  // Header first, then the payload word of a write, which the port takes
  // once it has the header
  int data_owed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_hdr_valid && req_hdr_ready) begin
        req_hdr_valid <= 1'b0;
        if (req_hdr.hdr.tag.is_write) data_owed++;
      end
      if (req_data_valid && req_data_ready) begin
        req_data_valid <= 1'b0;
        data_owed--;
      end
      if ((!req_hdr_valid || req_hdr_ready) && reqs.size() != 0 && $urandom_range(0, 3) != 0 &&
          next_tag < 32) begin
        req_t req;
        req = reqs.pop_front();
        by_tag[next_tag] = req;
        b_of_addr[longint'(next_tag) * 256] = req.b_resp;
        req_hdr_valid <= 1'b1;
        req_hdr       <= '{mc_map: '0, hdr: make_hdr(next_tag, req)};
        next_tag++;
      end
      if ((!req_data_valid || req_data_ready) && data_owed > 0) begin
        req_data_valid <= 1'b1;
        req_data       <= {(DataBits / 32) {$urandom}};
        req_be         <= '1;
        req_last       <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // SRAM: B and R in any order, with the status chosen per request
  // --------------------------------------------------------------------------

  typedef struct {
    int       id;
    wn_resp_e resp;
  } pend_t;

  pend_t aw_pend[$];
  pend_t b_pend [$];
  pend_t r_pend [$];
  bit    b_busy = 0;
  bit    r_busy = 0;

  initial axi_resp = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      axi_resp.aw_ready <= ($urandom_range(0, 3) != 0);
      axi_resp.ar_ready <= ($urandom_range(0, 3) != 0);
      axi_resp.w_ready  <= ($urandom_range(0, 3) != 0);
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        aw_pend.push_back('{id: int'(axi_req.aw.id),
                            resp: b_of_addr[longint'(axi_req.aw.addr)]});
      end
      if (axi_req.w_valid && axi_resp.w_ready && axi_req.w.last) begin
        check(aw_pend.size() != 0, "W before its AW");
        if (aw_pend.size() != 0) b_pend.push_back(aw_pend.pop_front());
      end
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        r_pend.push_back('{id: int'(axi_req.ar.id), resp: b_of_addr[longint'(axi_req.ar.addr)]});
      end
      if (axi_resp.b_valid && axi_req.b_ready) begin
        axi_resp.b_valid <= 1'b0;
        b_busy = 0;
      end
      if (!b_busy && b_pend.size() != 0 && $urandom_range(0, 2) == 0) begin
        int pick;
        pick = $urandom_range(0, b_pend.size() - 1);
        axi_resp.b_valid <= 1'b1;
        axi_resp.b.id    <= $bits(axi_resp.b.id)'(b_pend[pick].id);
        axi_resp.b.resp  <= b_pend[pick].resp;
        b_pend.delete(pick);
        b_busy = 1;
      end
      if (axi_resp.r_valid && axi_req.r_ready) begin
        axi_resp.r_valid <= 1'b0;
        r_busy = 0;
      end
      if (!r_busy && r_pend.size() != 0 && $urandom_range(0, 2) == 0) begin
        int pick;
        pick = $urandom_range(0, r_pend.size() - 1);
        axi_resp.r_valid <= 1'b1;
        axi_resp.r.id    <= $bits(axi_resp.r.id)'(r_pend[pick].id);
        axi_resp.r.data  <= '0;
        axi_resp.r.resp  <= r_pend[pick].resp;
        axi_resp.r.last  <= 1'b1;
        r_pend.delete(pick);
        r_busy = 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_data_valid && rsp_data_ready && rsp_last) data_open = 1'b0;
      if (rsp_hdr_valid && rsp_hdr_ready) begin
        int   tag;
        req_t req;
        if (rsp_hdr.hdr.len > 1) data_open = 1'b1;
        tag = int'(rsp_hdr.hdr.tag.slot);
        if (!by_tag.exists(tag)) begin
          check(1'b0, $sformatf("response for tag %0d with nothing outstanding", tag));
        end else begin
          req = by_tag[tag];
          by_tag.delete(tag);
          if (req.write) begin
            acks++;
            check(rsp_hdr.hdr.ptype == WnPktWriteAck &&
                  rsp_hdr.hdr.resp == worse(req.hdr_resp, req.b_resp), $sformatf(
                  "write ack of tag %0d: ptype %0d resp %0d, request %0d and B %0d", tag,
                  rsp_hdr.hdr.ptype, rsp_hdr.hdr.resp, req.hdr_resp, req.b_resp));
          end else begin
            reads++;
            check(rsp_hdr.hdr.ptype == WnPktReadResp &&
                  rsp_hdr.hdr.resp == worse(WnRespOkay, req.b_resp), $sformatf(
                  "read response of tag %0d: resp %0d, R %0d", tag, rsp_hdr.hdr.resp,
                  req.b_resp));
          end
        end
      end
      rsp_hdr_ready <= ($urandom_range(0, 3) != 0) && !data_open &&
          !(rsp_hdr_valid && rsp_hdr_ready);
    end
  end

  // Tags are reused once their response is back
  always @(posedge clk) begin
    if (rst_n && next_tag == 32 && by_tag.size() == 0 && !req_hdr_valid) next_tag = 0;
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        wait (reqs.size() == 0 && by_tag.size() == 0 && !req_hdr_valid);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (200000) @(posedge clk);
        check(1'b0, $sformatf("timeout: %0d queued, %0d outstanding, %0d words owed, %0d AW %0d B %0d R pending, next tag %0d",
                              reqs.size(), by_tag.size(), data_owed, aw_pend.size(), b_pend.size(),
                              r_pend.size(), next_tag));
        foreach (by_tag[t]) $display("outstanding tag %0d write %0d", t, by_tag[t].write);
        $display("busy %b aw_valid %0d w_valid %0d state %0d wr_done_valid %0d rd_done_valid %0d hdr_valid %0d ready %0d",
                 u_dut.busy_q, u_dut.aw_valid, u_dut.w_valid, u_dut.state_q, u_dut.wr_done_valid,
                 u_dut.rd_done_valid, req_hdr_valid, req_hdr_ready);
        $display("rdata active %0d words %0d fetch %0d front %0d count %0d inflight %0d rot %0d prev %0d chunk %0d rsp_data_valid %0d discard %0d",
                 u_dut.u_rdata.e_active_q, u_dut.u_rdata.e_words_q, u_dut.u_rdata.e_fetch_q,
                 u_dut.u_rdata.e_front_valid, u_dut.u_rdata.e_count, u_dut.u_rdata.e_inflight_q,
                 u_dut.u_rdata.e_rot_q, u_dut.u_rdata.e_prev_valid_q, u_dut.u_rdata.e_chunk_q,
                 rsp_data_valid, u_dut.discard_q);
      end
    join_any
    check(reqs.size() == 0 && by_tag.size() == 0, "every request answered");
    check(acks >= Directed, "directed writes answered");
    $display("tb_targ_ack: %0d write acks, %0d read responses", acks, reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_targ_ack failed");
    $finish;
  end

endmodule
