// ============================================================================
// tb_cdc_red.sv : result rewrite and answers of the reduction half
// ============================================================================

module tb_cdc_red;
  import wn_pkg::*;

  localparam wn_cfg_t Cfg = WnCfgDefault;
  localparam int FlitBytes = Cfg.flit_width / 8;
  localparam int WordBytes = Cfg.axi_data_width / 8;
  localparam int EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes;
  localparam int Pieces = EntryBytes / FlitBytes;
  localparam int V = red_window(Cfg);
  localparam int FullLen = max_pkt(Cfg);

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic int entries_of(input int len);
    return (len - 1 + Pieces - 1) / Pieces;
  endfunction

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  wn_red_group_t [ WnRedGroups-1:0]                   group;
  logic                                               in_valid = 1'b0;
  logic                                               in_ready;
  logic                                               in_head = 1'b0;
  logic                                               in_last = 1'b0;
  logic          [  EntryBytes-1:0]                   in_be = '0;
  logic          [EntryBytes*8-1:0]                   in_data = '0;
  logic                                               loc_valid;
  logic                                               loc_tail;
  logic                                               ej_valid = 1'b0;
  logic                                               ej_ready;
  logic                                               ej_head = 1'b0;
  logic                                               ej_last = 1'b0;
  logic          [  EntryBytes-1:0]                   ej_be = '0;
  logic          [EntryBytes*8-1:0]                   ej_data = '0;
  logic                                               out_valid;
  logic                                               out_ready = 1'b1;
  logic                                               out_head;
  logic                                               out_last;
  logic          [  EntryBytes-1:0]                   out_be;
  logic          [EntryBytes*8-1:0]                   out_data;
  logic          [ WnRedGroups-1:0][  WnRedGenBits:0] state;
  logic          [ WnRedGroups-1:0][WnRedSeqBits-1:0] seq;
  logic          [ WnRedGroups-1:0][WnRedSeqBits-1:0] done;
  logic          [            15:0]                   drops;
  wn_red_event_t                                      event_red;

  wn_cdc_red #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tile_x_i      (WnCoordBits'(1)),
      .tile_y_i      (WnCoordBits'(2)),
      .tile_up_i     (1'b1),
      .group_i       (group),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_head_i     (in_head),
      .in_last_i     (in_last),
      .in_be_i       (in_be),
      .in_data_i     (in_data),
      .loc_valid_o   (loc_valid),
      .loc_ready_i   (1'b1),
      .loc_head_o    (),
      .loc_tail_o    (loc_tail),
      .loc_be_o      (),
      .loc_data_o    (),
      .ej_valid_i    (ej_valid),
      .ej_ready_o    (ej_ready),
      .ej_head_i     (ej_head),
      .ej_last_i     (ej_last),
      .ej_be_i       (ej_be),
      .ej_data_i     (ej_data),
      .ej_valid_o    (out_valid),
      .ej_ready_i    (out_ready),
      .ej_head_o     (out_head),
      .ej_last_o     (out_last),
      .ej_be_o       (out_be),
      .ej_data_o     (out_data),
      .engine_event_i('0),
      .state_o       (state),
      .seq_o         (seq),
      .done_o        (done),
      .drops_o       (drops),
      .event_o       (event_red)
  );

  // --------------------------------------------------------------------------
  // Writes at the target side
  // --------------------------------------------------------------------------

  typedef struct {
    int       tag;
    int       len;
    wn_resp_e resp;
    bit       enabled;
  } write_t;

  write_t expect_q        [$];
  int     writes = 0;
  int     slot_events = 0;
  bit     in_write = 1'b0;
  write_t current;
  int     entries = 0;
  bit     any_be = 1'b0;

  // Back-pressure on the target side in some cycles
  always @(posedge clk) out_ready <= ($urandom % 4) != 0;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (out_head) begin
        wn_hdr_t hdr;
        hdr = hdr_of(out_data[WnHdrBits-1:0]);
        check(!in_write, "header inside a write");
        check(hdr.ptype == WnPktWriteReq && hdr.resp_count == WnRespCntBits'(1), $sformatf(
              "header type %0d", hdr.ptype));
        current.tag  = int'(hdr.tag);
        current.len  = int'(hdr.len);
        current.resp = hdr.resp;
        entries      = 0;
        any_be       = 1'b0;
        in_write     = !out_last;
        check(hdr.len != '0 && (hdr.len != WnLenBits'(1) || out_last), "header framing");
        if (out_last) finish_write();
      end else begin
        check(in_write, "data outside a write");
        entries++;
        if (out_be != '0) any_be = 1'b1;
        if (out_last) begin
          in_write = 1'b0;
          finish_write();
        end
      end
    end
    if (rst_n && event_red.valid && event_red.kind[WnRedErrSlot]) slot_events++;
  end

  task automatic finish_write();
    write_t want;
    writes++;
    check(entries == entries_of(current.len), $sformatf(
          "tag %0d: %0d data entries for len %0d", current.tag, entries, current.len));
    if (expect_q.size() == 0) begin
      check(1'b0, $sformatf("unexpected write of tag %0d", current.tag));
      return;
    end
    want = expect_q.pop_front();
    check(
        current.tag == want.tag && current.len == want.len && current.resp == want.resp &&
          any_be == want.enabled,
        $sformatf(
        "write tag %0d len %0d resp %0d enabled %0d, expected %0d %0d %0d %0d",
        current.tag,
        current.len,
        current.resp,
        any_be,
        want.tag,
        want.len,
        want.resp,
        want.enabled
        ));
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  task automatic send_entry(input bit head, input bit last, input logic [EntryBytes-1:0] be,
                            input logic [EntryBytes*8-1:0] data);
    in_valid <= 1'b1;
    in_head  <= head;
    in_last  <= last;
    in_be    <= be;
    in_data  <= data;
    @(posedge clk iff in_ready);
    in_valid <= 1'b0;
  endtask

  // One contribution of group 0, recorded with its tag and length
  task automatic contribute(input int tag, input int len);
    wn_hdr_t                    hdr;
    logic    [EntryBytes*8-1:0] data;
    int                         count;
    hdr                 = '0;
    hdr.ptype           = WnPktRedContrib;
    hdr.dst_x           = '0;
    hdr.dst_y           = WnCoordBits'(1);
    hdr.tag             = wn_tag_t'(tag);
    hdr.len             = WnLenBits'(len);
    hdr.bytes           = 9'((len - 1) * FlitBytes);
    hdr.beats           = 8'((len - 1) * FlitBytes / WordBytes);
    hdr.addr            = WnLocalAddrMax'(tag * 256);
    hdr.size            = 3'($clog2(WordBytes));
    hdr.burst           = WnBurstIncr;
    data                = '0;
    data[WnHdrBits-1:0] = hdr;
    count               = entries_of(len);
    send_entry(1'b1, count == 0, '0, data);
    for (int e = 0; e < count; e++) send_entry(1'b0, e == count - 1, '1, {EntryBytes{8'(tag)}});
  endtask

  task automatic eject_entry(input bit head, input bit last, input logic [EntryBytes-1:0] be,
                             input logic [EntryBytes*8-1:0] data);
    ej_valid <= 1'b1;
    ej_head  <= head;
    ej_last  <= last;
    ej_be    <= be;
    ej_data  <= data;
    // Taken on the edge where ready is high before the edge
    @(posedge clk iff ej_ready);
    ej_valid <= 1'b0;
  endtask

  // One result of group 0 as it leaves the request ejection path
  task automatic result(input int seq_number, input int len, input wn_resp_e resp);
    wn_red_hdr_t                    hdr;
    logic        [EntryBytes*8-1:0] data;
    int                             count;
    hdr                 = '0;
    hdr.ptype           = WnPktRedResult;
    hdr.seq             = WnRedSeqBits'(seq_number);
    hdr.group           = '0;
    hdr.gen             = WnRedGenBits'(1);
    hdr.len             = WnLenBits'(len);
    hdr.resp            = resp;
    hdr.bytes           = 9'((len - 1) * FlitBytes);
    data                = '0;
    data[WnHdrBits-1:0] = hdr;
    count               = entries_of(len);
    eject_entry(1'b1, count == 0, '0, data);
    for (int e = 0; e < count; e++) eject_entry(1'b0, e == count - 1, '1, {EntryBytes{8'hA5}});
  endtask

  // A plain write passes between the results untouched
  task automatic plain_write(input int tag);
    wn_hdr_t                    hdr;
    logic    [EntryBytes*8-1:0] data;
    hdr                 = '0;
    hdr.ptype           = WnPktWriteReq;
    hdr.tag             = wn_tag_t'(tag);
    hdr.len             = WnLenBits'(3);
    hdr.resp_count      = WnRespCntBits'(1);
    data                = '0;
    data[WnHdrBits-1:0] = hdr;
    eject_entry(1'b1, 1'b0, '0, data);
    eject_entry(1'b0, 1'b1, '1, '1);
  endtask

  task automatic wait_done(input int count);
    int cycles;
    cycles = 0;
    while (int'(done[0]) != count && cycles < 200) begin
      @(posedge clk);
      cycles++;
    end
    check(int'(done[0]) == count, $sformatf("done count %0d, expected %0d", done[0], count));
  endtask

  // Abort answers carry the record's length, SLVERR and no enable
  function automatic void expect_answer(input int tag, input int len);
    expect_q.push_back('{tag: tag, len: len, resp: WnRespSlverr, enabled: 1'b0});
  endfunction

  initial begin
    group            = '0;
    group[0].enable  = 1'b1;
    group[0].gen     = WnRedGenBits'(1);
    group[0].member  = 1'b1;
    group[0].on_tree = 1'b1;
    group[0].is_root = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Records of sequences 0 to 3: full, full, short, full
    contribute(10, FullLen);
    contribute(11, FullLen);
    contribute(12, 3);
    contribute(13, FullLen);
    repeat (30) @(posedge clk);
    check(int'(seq[0]) == 4, $sformatf("stamped count %0d", seq[0]));

    // Sequence 1 fails with the short length of another member's input. It
    // is answered in full and waits for sequence 0 before the count moves.
    expect_answer(11, FullLen);
    result(1, 3, WnRespSlverr);
    repeat (20) @(posedge clk);
    check(int'(done[0]) == 0, "done count moved past a missing sequence");

    expect_q.push_back('{tag: 100, len: 3, resp: WnRespOkay, enabled: 1'b1});
    plain_write(100);
    expect_q.push_back('{tag: 10, len: FullLen, resp: WnRespOkay, enabled: 1'b1});
    result(0, FullLen, WnRespOkay);
    wait_done(2);

    // An OKAY result longer than its record, and an SLVERR one of the
    // record's length
    expect_answer(12, 3);
    result(2, FullLen, WnRespOkay);
    wait_done(3);
    expect_answer(13, FullLen);
    result(3, FullLen, WnRespSlverr);
    wait_done(4);

    // A second result of a sequence already answered is dropped
    result(3, FullLen, WnRespSlverr);
    repeat (20) @(posedge clk);
    check(slot_events == 1 && int'(done[0]) == 4, $sformatf("repeated result not dropped (%0d slot faults, done %0d)", slot_events, done[0]));

    // A replied record whose group aborts is answered once
    contribute(14, FullLen);
    contribute(15, 3);
    repeat (30) @(posedge clk);
    expect_answer(15, 3);
    result(5, FullLen, WnRespSlverr);
    repeat (20) @(posedge clk);
    check(int'(done[0]) == 4, "done count moved past a missing sequence");
    expect_answer(14, FullLen);
    group[0].gen = WnRedGenBits'(2);
    repeat (60) @(posedge clk);
    check(int'(done[0]) == 0 && int'(seq[0]) == 0, "counts not cleared by the abort");

    repeat (20) @(posedge clk);
    check(expect_q.size() == 0, $sformatf("%0d writes never seen", expect_q.size()));
    check(!in_write, "write left open");
    $display("tb_cdc_red: %0d writes, %0d slot events, %0d drops", writes, slot_events, drops);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cdc_red failed");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "tb_cdc_red timed out");
  end

endmodule
