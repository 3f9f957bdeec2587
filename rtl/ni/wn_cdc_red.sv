// ============================================================================
// wn_cdc_red.sv : reduction half of the clock crossing (network domain)
// ============================================================================

module wn_cdc_red
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic          [   WnCoordBits-1:0]                   tile_x_i,
    input  logic          [   WnCoordBits-1:0]                   tile_y_i,
    input  logic                                                 tile_up_i,
    input  wn_red_group_t [   WnRedGroups-1:0]                   group_i,
    // Contribution packets from the initiator guard
    input  logic                                                 in_valid_i,
    output logic                                                 in_ready_o,
    input  logic                                                 in_head_i,
    input  logic                                                 in_last_i,
    input  logic          [    EntryBytes-1:0]                   in_be_i,
    input  logic          [  EntryBytes*8-1:0]                   in_data_i,
    // Contribution flits to the engine
    output logic                                                 loc_valid_o,
    input  logic                                                 loc_ready_i,
    output logic                                                 loc_head_o,
    output logic                                                 loc_tail_o,
    output logic          [     FlitBytes-1:0]                   loc_be_o,
    output logic          [Cfg.flit_width-1:0]                   loc_data_o,
    // Request ejection stream, from wn_cdc_ej to the target guard
    input  logic                                                 ej_valid_i,
    output logic                                                 ej_ready_o,
    input  logic                                                 ej_head_i,
    input  logic                                                 ej_last_i,
    input  logic          [    EntryBytes-1:0]                   ej_be_i,
    input  logic          [  EntryBytes*8-1:0]                   ej_data_i,
    output logic                                                 ej_valid_o,
    input  logic                                                 ej_ready_i,
    output logic                                                 ej_head_o,
    output logic                                                 ej_last_o,
    output logic          [    EntryBytes-1:0]                   ej_be_o,
    output logic          [  EntryBytes*8-1:0]                   ej_data_o,
    // Counts and faults (network clock), crossed by wn_cdc_red_cross
    // Only the kinds of the engine's faults are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_red_event_t                                        engine_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [   WnRedGroups-1:0][  WnRedGenBits:0] state_o,
    output logic          [   WnRedGroups-1:0][WnRedSeqBits-1:0] seq_o,
    output logic          [   WnRedGroups-1:0][WnRedSeqBits-1:0] done_o,
    output logic          [              15:0]                   drops_o,
    output wn_red_event_t                                        event_o
);

  localparam int unsigned V = red_window(Cfg);
  localparam int unsigned IdxBits = (V <= 2) ? 1 : $clog2(V);
  localparam int unsigned MaxPkt = max_pkt(Cfg);
  localparam int unsigned PtrBits = WnLenBits + 1;
  localparam int unsigned MemBits = $clog2(MaxPkt);
  localparam int unsigned ImageBits = Cfg.flit_width + FlitBytes;
  localparam int unsigned Pieces = EntryBytes / FlitBytes;
  localparam int unsigned PieceShift = $clog2(Pieces);
  localparam int unsigned G = WnRedGroups;

  // Record of one outstanding contribution
  typedef struct packed {
    wn_tag_t                   tag;
    logic                      last;
    logic [WnLocalAddrMax-1:0] addr;
    logic [8:0]                bytes;
    logic [7:0]                beats;
    logic [2:0]                size;
    wn_burst_e                 burst;
    logic [2:0]                prot;
    logic                      qos_high;
    logic [WnLenBits-1:0]      len;
  } rec_t;

  typedef enum logic [2:0] {
    SlotFree   = 3'd0,
    SlotOut    = 3'd1,
    SlotArr    = 3'd2,
    SlotAnswer = 3'd3,
    SlotReply  = 3'd4
  } slot_e;

  typedef enum logic [1:0] {
    CbFill   = 2'd0,
    CbHeld   = 2'd1,
    CbEngine = 2'd2,
    CbAnswer = 2'd3
  } cb_e;

  // The routing and count fields of a contribution are not recorded
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rec_t rec_of(input wn_hdr_t hdr);
    rec_t rec;
    rec.tag      = hdr.tag;
    rec.last     = hdr.last;
    rec.addr     = hdr.addr;
    rec.bytes    = hdr.bytes;
    rec.beats    = hdr.beats;
    rec.size     = hdr.size;
    rec.burst    = hdr.burst;
    rec.prot     = hdr.prot;
    rec.qos_high = hdr.qos_high;
    rec.len      = hdr.len;
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A write request from and to this tile of a record's shape
  function automatic wn_hdr_t write_of(input rec_t rec, input wn_resp_e resp,
                                       input logic [WnCoordBits-1:0] x,
                                       input logic [WnCoordBits-1:0] y);
    wn_hdr_t hdr;
    hdr            = '0;
    hdr.ptype      = WnPktWriteReq;
    hdr.dst_x      = x;
    hdr.dst_y      = y;
    hdr.src_x      = x;
    hdr.src_y      = y;
    hdr.tag        = rec.tag;
    hdr.qos_high   = rec.qos_high;
    hdr.len        = rec.len;
    hdr.resp_count = WnRespCntBits'(1);
    hdr.last       = rec.last;
    hdr.addr       = rec.addr;
    hdr.beats      = rec.beats;
    hdr.size       = rec.size;
    hdr.burst      = rec.burst;
    hdr.bytes      = rec.bytes;
    hdr.prot       = rec.prot;
    hdr.resp       = resp;
    return hdr;
  endfunction

  // --------------------------------------------------------------------------
  // Group state and abort
  // --------------------------------------------------------------------------

  logic  [G-1:0]                   en_q;
  logic  [G-1:0][WnRedGenBits-1:0] gen_q;
  logic  [G-1:0]                   abort;
  slot_e [G-1:0][           V-1:0] slot_q;
  rec_t  [G-1:0][           V-1:0] rec_q;
  logic  [G-1:0][WnRedSeqBits-1:0] stamped_q;
  logic  [G-1:0][WnRedSeqBits-1:0] done_q;
  logic  [G-1:0]                   ans_busy;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      abort[g]    = en_q[g] && (!group_i[g].enable || group_i[g].gen != gen_q[g]);
      ans_busy[g] = 1'b0;
      for (int i = 0; i < V; i++) begin
        if (slot_q[g][i] == SlotAnswer) ans_busy[g] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q  <= '0;
      gen_q <= '0;
    end else begin
      for (int g = 0; g < G; g++) begin
        en_q[g]  <= group_i[g].enable;
        gen_q[g] <= group_i[g].gen;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Contribution buffer
  // --------------------------------------------------------------------------

  cb_e                     cb_q;
  logic    [ImageBits-1:0] cb_mem_q  [MaxPkt];
  wn_hdr_t                 cb_hdr_q;
  logic    [  PtrBits-1:0] cb_wr_q;
  logic    [  PtrBits-1:0] cb_rd_q;
  logic                    cb_cut_q;
  logic                    cb_open_q;
  logic                    in_fire;
  wn_hdr_t                 in_hdr;

  assign in_hdr     = hdr_of(in_data_i[WnHdrBits-1:0]);
  assign in_ready_o = (cb_q == CbFill);
  assign in_fire    = in_valid_i && in_ready_o;

  // Decision on a whole packet
  logic [WnRedGroupBits-1:0] cb_group;
  logic [  WnRedGenBits-1:0] cb_gen;
  logic [       IdxBits-1:0] cb_slot;
  logic                      cb_gen_ok;
  logic                      cb_slot_ok;
  logic                      cb_stamp;
  logic                      cb_drop;
  logic                      cb_err_slot;

  assign cb_group = cb_hdr_q.dst_x[WnRedGroupBits-1:0];
  assign cb_gen = cb_hdr_q.dst_y[WnRedGenBits-1:0];
  assign cb_slot = stamped_q[cb_group][IdxBits-1:0];
  assign cb_gen_ok = group_i[cb_group].enable && (group_i[cb_group].gen == cb_gen);
  // A tile that is no member of the group has no input of its own in the tree
  assign cb_slot_ok = (slot_q[cb_group][cb_slot] == SlotFree) && group_i[cb_group].member;
  // A group that aborts, or still answers an abort, stamps nothing
  assign cb_stamp    = (cb_q == CbHeld) && cb_gen_ok && !abort[cb_group] &&
                       !ans_busy[cb_group] && cb_slot_ok;
  assign cb_err_slot = (cb_q == CbHeld) && cb_gen_ok && !abort[cb_group] &&
                       !ans_busy[cb_group] && !cb_slot_ok;
  assign cb_drop = ((cb_q == CbHeld) && !cb_gen_ok) || cb_err_slot;

  // Engine view of the stamped packet
  wn_red_hdr_t loc_hdr_q;
  logic        loc_fire;

  assign loc_valid_o = (cb_q == CbEngine);
  assign loc_head_o  = (cb_rd_q == '0);
  assign loc_tail_o  = (cb_rd_q == PtrBits'(cb_hdr_q.len) - 1'b1);
  assign loc_fire    = loc_valid_o && loc_ready_i;

  always_comb begin
    logic [ImageBits-1:0] image;
    logic [  MemBits-1:0] index;
    // The index is clamped, so the read never passes the end of the buffer
    index = (cb_rd_q < PtrBits'(MaxPkt)) ? MemBits'(cb_rd_q) : '0;
    image = cb_mem_q[index];
    if (cb_rd_q == '0) begin
      image                = '0;
      image[WnHdrBits-1:0] = loc_hdr_q;
    end
    loc_be_o   = image[ImageBits-1:Cfg.flit_width];
    loc_data_o = image[Cfg.flit_width-1:0];
  end

  logic ans_take_cb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_q      <= CbFill;
      cb_hdr_q  <= '0;
      cb_wr_q   <= '0;
      cb_rd_q   <= '0;
      cb_cut_q  <= 1'b0;
      cb_open_q <= 1'b0;
      loc_hdr_q <= '0;
    end else begin
      case (cb_q)
        CbFill: begin
          if (cb_open_q && !tile_up_i) cb_cut_q <= 1'b1;
          if (in_fire) begin
            if (in_head_i) begin
              cb_hdr_q  <= in_hdr;
              cb_wr_q   <= PtrBits'(1);
              cb_cut_q  <= !tile_up_i;
              cb_open_q <= !in_last_i;
            end else begin
              cb_wr_q   <= cb_wr_q + PtrBits'(Pieces);
              cb_open_q <= !in_last_i;
              if (!tile_up_i) cb_cut_q <= 1'b1;
            end
            if (in_last_i) cb_q <= CbHeld;
          end
        end
        CbHeld: begin
          if (cb_stamp) begin
            wn_red_hdr_t red;
            red          = '0;
            red.ptype    = WnPktRedContrib;
            red.src_x    = tile_x_i;
            red.src_y    = tile_y_i;
            red.seq      = stamped_q[cb_group];
            red.qos_high = cb_hdr_q.qos_high;
            red.len      = cb_hdr_q.len;
            red.group    = cb_group;
            red.gen      = cb_gen;
            red.last     = cb_hdr_q.last;
            red.addr     = cb_hdr_q.addr;
            red.root_x   = group_i[cb_group].root_x;
            red.root_y   = group_i[cb_group].root_y;
            red.bytes    = cb_hdr_q.bytes;
            red.resp     = cb_cut_q ? WnRespSlverr : cb_hdr_q.resp;
            loc_hdr_q <= red;
            cb_rd_q   <= '0;
            cb_q      <= CbEngine;
          end else if (cb_drop) begin
            cb_q <= CbAnswer;
          end
        end
        CbEngine: begin
          if (loc_fire) begin
            cb_rd_q <= cb_rd_q + 1'b1;
            if (loc_tail_o) cb_q <= CbFill;
          end
        end
        default: begin
          if (ans_take_cb) cb_q <= CbFill;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      if (in_head_i) begin
        cb_mem_q[0] <= {in_be_i[FlitBytes-1:0], in_data_i[Cfg.flit_width-1:0]};
      end else begin
        for (int p = 0; p < Pieces; p++) begin
          logic [PtrBits-1:0] index;
          index = cb_wr_q + PtrBits'(p);
          if (index < PtrBits'(MaxPkt)) begin
            cb_mem_q[MemBits'(index)] <= {
              in_be_i[p*FlitBytes+:FlitBytes], in_data_i[p*Cfg.flit_width+:Cfg.flit_width]
            };
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Answers
  // --------------------------------------------------------------------------

  // An answer is a zero-enable SLVERR write of the record's shape, merged
  // into the ejection stream between packets. Records of the table go first.
  logic                      ans_avail;
  logic                      ans_from_table;
  logic [WnRedGroupBits-1:0] ans_g;
  logic [       IdxBits-1:0] ans_i;
  rec_t                      ans_rec;

  always_comb begin
    ans_from_table = 1'b0;
    ans_g          = '0;
    ans_i          = '0;
    for (int g = G - 1; g >= 0; g--) begin
      for (int i = V - 1; i >= 0; i--) begin
        if (slot_q[g][i] == SlotAnswer || slot_q[g][i] == SlotReply) begin
          ans_from_table = 1'b1;
          ans_g          = WnRedGroupBits'(g);
          ans_i          = IdxBits'(i);
        end
      end
    end
    ans_avail = ans_from_table || (cb_q == CbAnswer);
    ans_rec   = ans_from_table ? rec_q[ans_g][ans_i] : rec_of(cb_hdr_q);
  end

  // --------------------------------------------------------------------------
  // Request ejection rewrite
  // --------------------------------------------------------------------------

  logic                           ej_open_q;
  logic                           ej_drop_q;
  logic                           ans_active_q;
  wn_hdr_t                        ans_hdr_q;
  logic        [   WnLenBits-1:0] ans_left_q;
  logic                           ans_start;
  logic                           ans_sent_hdr_q;
  logic        [   WnLenBits-1:0] ans_entries;
  logic                           ej_wait_q;
  logic                           res_held_q;
  wn_hdr_t                        res_hdr_q;

  // Only the type and the reduction fields of an ejected header are read
  /* verilator lint_off UNUSEDSIGNAL */
  wn_hdr_t                        ej_hdr;
  wn_red_hdr_t                    ej_red;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ej_is_res;
  logic        [     IdxBits-1:0] ej_slot;
  logic        [WnRedSeqBits-1:0] ej_dist;
  logic                           ej_gen_ok;
  logic                           ej_res_ok;
  logic                           ej_res_whole;
  logic                           ej_drop_now;
  logic                           ej_res_take;
  logic                           ej_res_reply;
  logic                           ej_res_drop;
  logic                           ej_fire;
  rec_t                           ej_rec;
  wn_hdr_t                        ej_write;

  assign ej_hdr = hdr_of(ej_data_i[WnHdrBits-1:0]);
  assign ej_red = wn_red_hdr_t'(ej_data_i[WnHdrBits-1:0]);
  assign ej_is_res = ej_head_i && (ej_hdr.ptype == WnPktRedResult);
  assign ej_slot = ej_red.seq[IdxBits-1:0];
  assign ej_dist = ej_red.seq - done_q[ej_red.group];
  assign ej_gen_ok = group_i[ej_red.group].enable && (group_i[ej_red.group].gen == ej_red.gen) &&
                     !abort[ej_red.group];
  assign ej_res_ok = ej_gen_ok && (slot_q[ej_red.group][ej_slot] == SlotOut) && (32'(ej_dist) < V);
  assign ej_rec = rec_q[ej_red.group][ej_slot];

  // A result that would reach the target short of its record's W data is
  // consumed here instead, and its record is answered with an SLVERR write
  // of the record's own length
  assign ej_res_whole = (ej_red.resp == WnRespOkay) && (ej_red.len == ej_rec.len);

  // A header offered and not yet taken keeps the path, so an answer never
  // replaces it
  assign ans_start = !ej_open_q && !ej_wait_q && !res_held_q && !ans_active_q && ans_avail;
  assign ej_drop_now = ej_head_i ? (ej_is_res && !res_held_q && !(ej_res_ok && ej_res_whole)) :
      ej_drop_q;
  assign ans_entries = WnLenBits'((ans_rec.len - 1'b1 + WnLenBits'(Pieces - 1)) >> PieceShift);
  assign ej_write = write_of(ej_rec, WnRespOkay, tile_x_i, tile_y_i);

  always_comb begin
    ej_valid_o = 1'b0;
    ej_ready_o = 1'b0;
    ej_head_o  = 1'b0;
    ej_last_o  = 1'b0;
    ej_be_o    = '0;
    ej_data_o  = '0;
    if (ans_active_q) begin
      ej_valid_o = 1'b1;
      ej_head_o  = !ans_sent_hdr_q;
      ej_last_o  = ans_sent_hdr_q ? (ans_left_q == WnLenBits'(1)) : (ans_left_q == '0);
      if (!ans_sent_hdr_q) ej_data_o[WnHdrBits-1:0] = ans_hdr_q;
    end else if (!ans_start) begin
      // A result taken is decided in its arrival cycle and offered from a
      // register from the next, so an abort that clears its record while
      // the target guard holds it changes nothing downstream
      ej_valid_o = ej_valid_i && !ej_drop_now && !(ej_is_res && !res_held_q);
      ej_ready_o = ej_drop_now ? 1'b1 : (ej_ready_i && !(ej_is_res && !res_held_q));
      ej_head_o  = ej_head_i;
      ej_last_o  = ej_last_i;
      ej_be_o    = ej_be_i;
      ej_data_o  = ej_data_i;
      if (ej_is_res) begin
        ej_be_o                  = '0;
        ej_data_o                = '0;
        ej_data_o[WnHdrBits-1:0] = res_hdr_q;
      end
    end
  end

  assign ej_fire = ej_valid_i && ej_ready_o;
  assign ej_res_take  = ej_valid_i && ej_is_res && !res_held_q && !ans_active_q && !ans_start &&
      ej_res_ok && ej_res_whole;
  assign ej_res_reply = ej_fire && ej_is_res && !res_held_q && ej_res_ok && !ej_res_whole;
  assign ej_res_drop = ej_fire && ej_is_res && !res_held_q && !ej_res_ok;
  assign ans_take_cb = ans_start && !ans_from_table;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ej_open_q      <= 1'b0;
      ej_drop_q      <= 1'b0;
      ans_active_q   <= 1'b0;
      ans_sent_hdr_q <= 1'b0;
      ans_hdr_q      <= '0;
      ans_left_q     <= '0;
      ej_wait_q      <= 1'b0;
      res_held_q     <= 1'b0;
      res_hdr_q      <= '0;
    end else begin
      ej_wait_q <= ej_valid_o && ej_head_o && !ej_ready_i && !ans_active_q;
      if (ej_res_take) begin
        res_held_q <= 1'b1;
        res_hdr_q  <= ej_write;
      end else if (ej_fire && ej_is_res) begin
        res_held_q <= 1'b0;
      end
      if (ej_fire) begin
        ej_open_q <= !ej_last_i;
        if (ej_head_i) ej_drop_q <= ej_drop_now;
      end
      if (ans_start) begin
        ans_active_q   <= 1'b1;
        ans_sent_hdr_q <= 1'b0;
        ans_hdr_q      <= write_of(ans_rec, WnRespSlverr, tile_x_i, tile_y_i);
        ans_left_q     <= ans_entries;
      end else if (ans_active_q && ej_ready_i) begin
        if (ej_last_o) begin
          ans_active_q <= 1'b0;
        end else if (!ans_sent_hdr_q) begin
          ans_sent_hdr_q <= 1'b1;
        end else begin
          ans_left_q <= ans_left_q - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Record table and counts
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < G; g++) begin
        for (int i = 0; i < V; i++) slot_q[g][i] <= SlotFree;
      end
      stamped_q <= '0;
      done_q    <= '0;
    end else begin
      for (int g = 0; g < G; g++) begin
        if (abort[g]) begin
          for (int i = 0; i < V; i++) begin
            if (slot_q[g][i] inside {SlotOut, SlotAnswer, SlotReply}) slot_q[g][i] <= SlotAnswer;
            else slot_q[g][i] <= SlotFree;
          end
          stamped_q[g] <= '0;
          done_q[g]    <= '0;
        end else begin
          // The done count advances over arrived records in sequence order
          if (slot_q[g][done_q[g][IdxBits-1:0]] == SlotArr) begin
            slot_q[g][done_q[g][IdxBits-1:0]] <= SlotFree;
            done_q[g]                         <= done_q[g] + 1'b1;
          end
          if (cb_stamp && cb_group == WnRedGroupBits'(g)) begin
            slot_q[g][cb_slot] <= SlotOut;
            stamped_q[g]       <= stamped_q[g] + 1'b1;
          end
          if (ej_res_take && ej_red.group == WnRedGroupBits'(g)) slot_q[g][ej_slot] <= SlotArr;
          if (ej_res_reply && ej_red.group == WnRedGroupBits'(g)) slot_q[g][ej_slot] <= SlotReply;
        end
      end

      // A replied record arrives once its answer has started, unless the
      // group aborts in that cycle and clears its table
      if (ans_start && ans_from_table) begin
        if (slot_q[ans_g][ans_i] == SlotReply && !abort[ans_g]) slot_q[ans_g][ans_i] <= SlotArr;
        else slot_q[ans_g][ans_i] <= SlotFree;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cb_stamp) rec_q[cb_group][cb_slot] <= rec_of(cb_hdr_q);
  end

  // --------------------------------------------------------------------------
  // Faults and drops
  // --------------------------------------------------------------------------

  wn_red_event_t        res_event;
  wn_red_event_t        cb_event;
  logic          [15:0] drops_q;
  logic                 engine_drop;

  always_comb begin
    res_event                                             = '0;
    res_event.valid                                       = ej_res_drop;
    res_event.kind[ej_gen_ok?WnRedErrSlot : WnRedErrGen]  = ej_res_drop;
    res_event.group                                       = ej_red.group;
    res_event.seq                                         = ej_red.seq;
    res_event.src_x                                       = ej_red.src_x;
    res_event.src_y                                       = ej_red.src_y;

    cb_event                                              = '0;
    cb_event.valid                                        = cb_drop;
    cb_event.kind[cb_err_slot?WnRedErrSlot : WnRedErrGen] = cb_drop;
    cb_event.group                                        = cb_group;
    cb_event.seq                                          = stamped_q[cb_group];
    cb_event.src_x                                        = tile_x_i;
    cb_event.src_y                                        = tile_y_i;

    // Two faults of one cycle: the result's fields, both kinds
    event_o                                               = res_event.valid ? res_event : cb_event;
    if (res_event.valid && cb_event.valid) event_o.kind = res_event.kind | cb_event.kind;
  end

  // The engine's dropped inputs count here too, so RED_DROPS counts every
  // input that this tile dropped
  assign engine_drop = engine_event_i.valid &&
      (engine_event_i.kind[WnRedErrGen] || engine_event_i.kind[WnRedErrRoot] ||
       engine_event_i.kind[WnRedErrSlot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drops_q <= '0;
    else drops_q <= drops_q + 16'(ej_res_drop) + 16'(cb_drop) + 16'(engine_drop);
  end

  assign drops_o = drops_q;
  assign seq_o   = stamped_q;
  assign done_o  = done_q;

  always_comb begin
    for (int g = 0; g < G; g++) state_o[g] = {en_q[g], gen_q[g]};
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (V >= 2 && (V & (V - 1)) == 0 && Pieces >= 1)
    else $fatal(1, "wn_cdc_red: red_slots must be 4, 8 or 16");
  end

  logic [G-1:0] done_ok;
  always_comb begin
    for (int g = 0; g < G; g++) begin
      done_ok[g] = 32'(WnRedSeqBits'(stamped_q[g] - done_q[g])) <= V;
    end
  end

  // Record index in range, no record overwritten while valid, done never
  // passing stamped
  a_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!cb_stamp || (32'(cb_slot) < V && slot_q[cb_group][cb_slot] == SlotFree)) &&
                   (!(ej_res_take || ej_res_reply) || 32'(ej_slot) < V) && &done_ok);

  a_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(in_fire && in_head_i) || (in_hdr.len != '0 &&
                    32'(in_hdr.len) <= MaxPkt)) &&
                   (!(in_fire && !in_head_i) || cb_open_q) &&
                   (cb_q != CbEngine || cb_rd_q < PtrBits'(cb_hdr_q.len)));

  // Handshake stability towards the engine and the target guard
  a_loc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   loc_valid_o && !loc_ready_i |=> loc_valid_o && $stable(
      loc_data_o
  ) && $stable(
      loc_head_o
  ));
  a_loc_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loc_fire && !loc_tail_o |=> loc_valid_o);
  a_ans_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ans_active_q && ej_valid_o && !ej_ready_i |=> ej_valid_o && $stable(
      ej_data_o
  ));
`endif

endmodule
