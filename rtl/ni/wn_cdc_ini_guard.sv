// ============================================================================
// wn_cdc_ini_guard.sv : initiator reset epochs and response counts
// ============================================================================

module wn_cdc_ini_guard
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    tile_up_i,
    output logic                    open_o,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  logic                    req_head_i,
    input  logic                    req_last_i,
    input  logic [  EntryBytes-1:0] req_be_i,
    input  logic [EntryBytes*8-1:0] req_data_i,
    output logic                    req_valid_o,
    input  logic                    req_ready_i,
    output logic                    req_head_o,
    output logic                    req_last_o,
    output logic [  EntryBytes-1:0] req_be_o,
    output logic [EntryBytes*8-1:0] req_data_o,
    input  logic                    rsp_valid_i,
    output logic                    rsp_ready_o,
    input  logic                    rsp_head_i,
    input  logic                    rsp_last_i,
    input  logic [  EntryBytes-1:0] rsp_be_i,
    input  logic [EntryBytes*8-1:0] rsp_data_i,
    output logic                    rsp_valid_o,
    input  logic                    rsp_ready_i,
    output logic                    rsp_head_o,
    output logic                    rsp_last_o,
    output logic [  EntryBytes-1:0] rsp_be_o,
    output logic [EntryBytes*8-1:0] rsp_data_o
);

  localparam int unsigned NumEpochs = 2 ** WnEpochBits;
  localparam int unsigned CountBits = 16;
  localparam int unsigned Pieces = EntryBytes / FlitBytes;
  localparam int unsigned PieceShift = $clog2(Pieces);
  localparam int unsigned LeftBits = WnLenBits;

  // --------------------------------------------------------------------------
  // Epoch
  // --------------------------------------------------------------------------

  logic [WnEpochBits-1:0]                epoch_q;
  logic [  NumEpochs-1:0][CountBits-1:0] count_q;
  logic [  NumEpochs-1:0][CountBits-1:0] count_d;
  logic                                  tile_up_q;
  logic                                  stale_q;
  logic                                  old_busy_q;
  logic                                  advance;

  assign advance = tile_up_q && !tile_up_i;

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  wn_hdr_t                req_hdr;
  wn_hdr_t                req_hdr_out;
  logic                   req_write;
  logic    [WnRespCntBits-1:0] req_resps;
  logic                   req_hold;
  logic                   req_fire;
  logic                   req_open_q;
  logic    [LeftBits-1:0] req_left_q;
  logic    [LeftBits-1:0] req_entries;
  logic                   pad;

  assign req_hdr     = hdr_of(req_data_i[WnHdrBits-1:0]);
  // A contribution is a write with one response: its B returns once its
  // result, or its answer, has been written into this tile
  assign req_write   = (req_hdr.ptype == WnPktWriteReq) || (req_hdr.ptype == WnPktMcastWrite) ||
                       (req_hdr.ptype == WnPktRedContrib);
  assign req_resps   = (req_hdr.ptype == WnPktRedContrib) ? WnRespCntBits'(1) : req_hdr.resp_count;
  assign req_entries = LeftBits'((req_hdr.len - 1'b1 + LeftBits'(Pieces - 1)) >> PieceShift);

  // Writes of a new epoch wait until no older request is unanswered
  assign req_hold    = req_head_i && req_write && old_busy_q;

  // A packet cut off by a tile reset is completed with zero-enable entries.
  // Padding goes on to the packet's end even when the tile is up again first,
  // because a long packet behind a busy queue can outlast a short reset.
  logic req_cut_q;

  assign pad = req_open_q && (req_cut_q || !tile_up_i);

  always_comb begin
    req_hdr_out           = req_hdr;
    req_hdr_out.tag.epoch = epoch_q;
  end

  always_comb begin
    if (pad) begin
      req_valid_o = 1'b1;
      req_head_o  = 1'b0;
      req_last_o  = (req_left_q == LeftBits'(1));
      req_be_o    = '0;
      req_data_o  = '0;
    end else begin
      req_valid_o = req_valid_i && !req_hold;
      req_head_o  = req_head_i;
      req_last_o  = req_last_i;
      req_be_o    = req_be_i;
      req_data_o  = req_data_i;
      if (req_head_i) req_data_o[WnHdrBits-1:0] = req_hdr_out;
    end
  end

  // The ready is kept out of the block above, because the injection port
  // steers on the head and header type that block drives
  assign req_ready_o = req_ready_i && !req_hold && !pad;

  assign req_fire    = req_valid_o && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_open_q <= 1'b0;
      req_left_q <= '0;
    end else if (req_fire) begin
      if (req_head_o) begin
        req_open_q <= (req_entries != '0);
        req_left_q <= req_entries;
      end else begin
        req_open_q <= (req_left_q != LeftBits'(1));
        req_left_q <= req_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_cut_q <= 1'b0;
    end else if (pad && req_fire && req_last_o) begin
      req_cut_q <= 1'b0;
    end else if (pad) begin
      req_cut_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  // Every response is counted against its epoch. Only a response of the
  // current epoch reaches a tile that is out of reset, and a packet that
  // starts to drop is dropped to its end. While the port waits for responses
  // from four resets earlier, every response of the current epoch is one.
  // Only the tag of a response is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wn_hdr_t rsp_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    rsp_pass;
  logic    rsp_pass_q;
  logic    rsp_body_q;
  logic    rsp_forward;
  logic    rsp_fire;

  assign rsp_hdr     = hdr_of(rsp_data_i[WnHdrBits-1:0]);
  assign rsp_pass    = tile_up_i && !stale_q && (rsp_hdr.tag.epoch == epoch_q);
  assign rsp_forward = tile_up_i && (rsp_head_i ? rsp_pass : rsp_pass_q);

  assign rsp_valid_o = rsp_valid_i && rsp_forward;
  assign rsp_ready_o = rsp_forward ? rsp_ready_i : 1'b1;
  assign rsp_head_o  = rsp_head_i;
  assign rsp_last_o  = rsp_last_i;
  assign rsp_be_o    = rsp_be_i;
  assign rsp_data_o  = rsp_data_i;
  assign rsp_fire    = rsp_valid_i && rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pass_q <= 1'b0;
      rsp_body_q <= 1'b0;
    end else if (rsp_fire) begin
      rsp_body_q <= !rsp_last_i;
      if (rsp_head_i) rsp_pass_q <= rsp_pass;
      else if (!tile_up_i) rsp_pass_q <= 1'b0;
    end else if (!tile_up_i) begin
      rsp_pass_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Expected-response counts
  // --------------------------------------------------------------------------

  logic [WnEpochBits-1:0] epoch_d;

  assign epoch_d = advance ? epoch_q + 1'b1 : epoch_q;

  always_comb begin
    count_d = count_q;
    if (req_fire && req_head_o) begin
      count_d[epoch_q] = count_d[epoch_q] + CountBits'(req_resps);
    end
    if (rsp_fire && rsp_head_i) begin
      count_d[rsp_hdr.tag.epoch] = count_d[rsp_hdr.tag.epoch] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q    <= '0;
      count_q    <= '0;
      tile_up_q  <= 1'b0;
      stale_q    <= 1'b0;
      old_busy_q <= 1'b0;
    end else begin
      epoch_q   <= epoch_d;
      count_q   <= count_d;
      tile_up_q <= tile_up_i;

      // A new epoch that still counts responses from four resets earlier
      // keeps the port closed until they are in
      if (advance) stale_q <= 1'b1;
      else if (count_q[epoch_q] == '0) stale_q <= 1'b0;

      old_busy_q <= 1'b0;
      for (int e = 0; e < NumEpochs; e++) begin
        if (WnEpochBits'(e) != epoch_d && count_d[e] != '0) old_busy_q <= 1'b1;
      end
    end
  end

  assign open_o = tile_up_q && !stale_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NumEpochs-1:0] no_underflow;
  logic [NumEpochs-1:0] no_overflow;

  always_comb begin
    for (int e = 0; e < NumEpochs; e++) begin
      no_underflow[e] = !(rsp_fire && rsp_head_i && rsp_hdr.tag.epoch == WnEpochBits'(e)) ||
          count_q[e] != '0;
      no_overflow[e] = !(req_fire && req_head_o && epoch_q == WnEpochBits'(e)) ||
          {1'b0, count_q[e]} + (CountBits + 1)'(req_resps) <
          (CountBits + 1)'(2 ** CountBits);
    end
  end

  a_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(req_fire && !req_head_o && !pad) ||
                    req_last_i == (req_left_q == LeftBits'(1))) &&
                   (!req_fire || req_head_o != req_open_q) && &no_overflow);

  a_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!rsp_valid_i || rsp_head_i == !rsp_body_q) && &no_underflow);
`endif

endmodule
