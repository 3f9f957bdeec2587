// ============================================================================
// tb_ni_targ_netrst.sv : target port bursts finished across a network reset
// ============================================================================

`include "wn_typedef.svh"

module tb_ni_targ_netrst #(
    parameter bit TileSync = 1'b0
);
  import wn_pkg::*;

  function automatic wn_cfg_t make_cfg();
    wn_cfg_t cfg;
    cfg           = WnCfgDefault;
    cfg.tile_sync = TileSync;
    return cfg;
  endfunction

  localparam wn_cfg_t Cfg = make_cfg();
  localparam int W = Cfg.axi_data_width / 8;
  localparam int Beats = 256 / W;

  `WN_TYPEDEF_ALL(Cfg)

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // Device
  // --------------------------------------------------------------------------

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b1;
  logic                                 net_up = 1'b0;
  targ_req_t                            axi_req;
  targ_resp_t                           axi_resp;
  logic                                 req_hdr_valid = 1'b0;
  logic                                 req_hdr_ready;
  wn_pkt_hdr_t                          req_hdr = '0;
  logic                                 req_data_valid = 1'b0;
  logic                                 req_data_ready;
  logic        [Cfg.axi_data_width-1:0] req_data = '0;
  logic        [                 W-1:0] req_be = '0;
  logic                                 req_last = 1'b0;
  logic                                 rsp_hdr_valid;
  logic                                 rsp_hdr_ready = 1'b1;
  wn_pkt_hdr_t                          rsp_hdr;
  logic                                 rsp_data_valid;
  // Response payloads are only counted
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [Cfg.axi_data_width-1:0] rsp_data;
  logic        [                 W-1:0] rsp_be;
  logic                                 rsp_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always #5 clk = !clk;

  wn_ni_targ #(
      .Cfg        (Cfg),
      .targ_req_t (targ_req_t),
      .targ_resp_t(targ_resp_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tile_x_i        (4'd1),
      .tile_y_i        (4'd1),
      .harvest_i       (harvest_map(Cfg, '0, '0)),
      .net_up_i        (net_up),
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
      .rsp_data_ready_i(1'b1),
      .rsp_data_o      (rsp_data),
      .rsp_be_o        (rsp_be),
      .rsp_last_o      (rsp_last)
  );

  // --------------------------------------------------------------------------
  // SRAM: always ready, one B per AW after its last W, R beats per AR
  // --------------------------------------------------------------------------

  int w_beats = 0;
  int w_zero = 0;
  int w_last = 0;
  int aw_count = 0;
  int ar_count = 0;
  int b_due          [$];
  int r_due          [$];
  int r_left = 0;
  int rsp_count = 0;
  bit r_stall = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_resp <= '0;
    end else begin
      axi_resp.aw_ready <= 1'b1;
      axi_resp.w_ready  <= 1'b1;
      axi_resp.ar_ready <= 1'b1;
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        aw_count++;
        b_due.push_back(axi_req.aw.id);
      end
      if (axi_req.w_valid && axi_resp.w_ready) begin
        w_beats++;
        if (axi_req.w.strb == '0) w_zero++;
        if (axi_req.w.last) w_last++;
      end
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        ar_count++;
        r_due.push_back(axi_req.ar.id);
      end

      // B once every W beat of that write has gone
      if (axi_resp.b_valid && axi_req.b_ready) axi_resp.b_valid <= 1'b0;
      else if (!axi_resp.b_valid && b_due.size() != 0 && w_last >= aw_count - b_due.size() + 1) begin
        axi_resp.b_valid <= 1'b1;
        axi_resp.b.id    <= 5'(b_due.pop_front());
        axi_resp.b.resp  <= '0;
      end

      // R beats of one read at a time
      if (axi_resp.r_valid && axi_req.r_ready) begin
        if (axi_resp.r.last) axi_resp.r_valid <= 1'b0;
        else begin
          r_left--;
          axi_resp.r.last <= (r_left == 1);
        end
      end else if (!axi_resp.r_valid && r_due.size() != 0 && !r_stall) begin
        axi_resp.r_valid <= 1'b1;
        axi_resp.r.id    <= 5'(r_due.pop_front());
        axi_resp.r.data  <= '0;
        axi_resp.r.resp  <= '0;
        axi_resp.r.last  <= (Beats == 1);
        r_left = Beats - 1;
      end
    end
  end

  always @(posedge clk) if (rst_n && rsp_hdr_valid && rsp_hdr_ready) rsp_count++;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function automatic wn_pkt_hdr_t make_hdr(input bit write, input logic [7:0] tag);
    wn_pkt_hdr_t hdr;
    hdr                = '0;
    hdr.hdr.ptype      = write ? WnPktWriteReq : WnPktReadReq;
    hdr.hdr.src_x      = 4'd6;
    hdr.hdr.src_y      = 4'd2;
    hdr.hdr.dst_x      = 4'd1;
    hdr.hdr.dst_y      = 4'd1;
    hdr.hdr.tag        = wn_tag_t'(tag);
    hdr.hdr.addr       = 32'h400 + (write ? 32'h0 : 32'h100);
    hdr.hdr.beats      = 8'(Beats - 1);
    hdr.hdr.size       = 3'($clog2(W));
    hdr.hdr.burst      = WnBurstIncr;
    hdr.hdr.bytes      = 9'd256;
    hdr.hdr.resp_count = 9'd1;
    hdr.hdr.len        = write ? WnLenBits'(1 + 256 * 8 / Cfg.flit_width) : WnLenBits'(1);
    return hdr;
  endfunction

  task automatic offer_header(input wn_pkt_hdr_t hdr);
    req_hdr_valid <= 1'b1;
    req_hdr       <= hdr;
    do @(posedge clk); while (!req_hdr_ready);
    req_hdr_valid <= 1'b0;
  endtask

  initial begin
    int waited;

    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    net_up <= 1'b1;
    repeat (4) @(posedge clk);

    // A read and a write whose payload is cut after its first word
    offer_header(make_hdr(1'b0, 8'h11));
    offer_header(make_hdr(1'b1, 8'h12));
    req_data_valid <= 1'b1;
    req_data       <= {(Cfg.axi_data_width / 8) {8'h5a}};
    req_be         <= '1;
    req_last       <= (Beats == 1);
    do @(posedge clk); while (!req_data_ready);
    req_data_valid <= 1'b0;
    net_up         <= 1'b0;
    repeat (6) @(posedge clk);
    net_up        <= 1'b1;

    // A new request waits until both bursts are complete
    req_hdr_valid <= 1'b1;
    req_hdr       <= make_hdr(1'b0, 8'h13);
    waited = 0;
    @(posedge clk);
    while (!req_hdr_ready && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    req_hdr_valid <= 1'b0;
    check(req_hdr_ready, "new request taken after the bursts");
    check(aw_count == 1 && ar_count == 1, $sformatf("AW %0d and AR %0d issued", aw_count, ar_count
          ));
    check(w_beats == Beats && w_last == 1, $sformatf(
          "cut write finished with %0d beats, %0d last", w_beats, w_last));
    check(w_zero == Beats - 1, $sformatf("%0d beats with zero strobes", w_zero));
    check(rsp_count == 0, "responses of the lost requests dropped");

    // The new read is answered normally
    waited = 0;
    while (rsp_count == 0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    check(rsp_count == 1 && rsp_hdr.hdr.tag == 8'h13, "new read answered");

    // A read finished by the SRAM long after a short network reset, then a
    // read with the same source and tag: only the new one is answered
    rsp_count = 0;
    ar_count  = 0;
    r_stall   = 1'b1;
    offer_header(make_hdr(1'b0, 8'h21));
    repeat (8) @(posedge clk);
    check(ar_count == 1, "stalled read issued");
    net_up <= 1'b0;
    repeat (3) @(posedge clk);
    net_up <= 1'b1;
    repeat (4) @(posedge clk);
    fork
      offer_header(make_hdr(1'b0, 8'h21));
      begin
        repeat (40) @(posedge clk);
        check(ar_count == 1, "same tag waits for the stale read");
        r_stall = 1'b0;
      end
    join
    waited = 0;
    while (rsp_count == 0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    check(ar_count == 2, $sformatf("%0d reads issued", ar_count));
    check(rsp_count == 1 && rsp_hdr.hdr.tag == 8'h21, $sformatf(
          "one response for the reused tag, %0d seen", rsp_count));

    // A response header held back by the network leaves once it is taken
    rsp_count = 0;
    rsp_hdr_ready <= 1'b0;
    offer_header(make_hdr(1'b0, 8'h31));
    waited = 0;
    while (!rsp_hdr_valid && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    repeat (5) @(posedge clk);
    check(rsp_hdr_valid && rsp_count == 0, "held response header stays offered");
    rsp_hdr_ready <= 1'b1;
    waited = 0;
    while (rsp_count == 0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    check(rsp_count == 1 && rsp_hdr.hdr.tag == 8'h31, $sformatf(
          "held response sent once, %0d seen", rsp_count));

    $display("tile_sync %0d: %0d passed, %0d failed", TileSync, passed, failed);
    if (failed != 0) $fatal(1, "tb_ni_targ_netrst failed");
    $finish;
  end

endmodule
