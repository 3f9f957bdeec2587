// ============================================================================
// wn_ni_init_wr.sv : AW decode, W packing and write packet issue
// ============================================================================

module wn_ni_init_wr
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned IdBits    = Cfg.axi_id_width,
    localparam int unsigned AddrBits  = Cfg.axi_addr_width,
    localparam int unsigned LocalBits = Cfg.local_addr_width,
    localparam int unsigned DataBits  = Cfg.axi_data_width,
    localparam int unsigned StrbBits  = DataBits / 8
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic           [WnCoordBits-1:0]                   tile_x_i,
    input  logic           [WnCoordBits-1:0]                   tile_y_i,
    input  wn_harvest_t                                        harvest_i,
    input  logic                                               net_ready_i,
    input  logic                                               net_up_i,
    input  logic                                               mc_room_i,
    input  logic                                               aw_valid_i,
    output logic                                               aw_ready_o,
    input  logic           [     IdBits-1:0]                   aw_id_i,
    input  logic           [   AddrBits-1:0]                   aw_addr_i,
    input  logic           [            7:0]                   aw_len_i,
    input  logic           [            2:0]                   aw_size_i,
    input  logic           [            1:0]                   aw_burst_i,
    input  logic           [            2:0]                   aw_prot_i,
    input  logic           [            3:0]                   aw_qos_i,
    input  logic                                               w_valid_i,
    output logic                                               w_ready_o,
    input  logic           [   DataBits-1:0]                   w_data_i,
    input  logic           [   StrbBits-1:0]                   w_strb_i,
    input  logic                                               w_last_i,
    input  wn_mc_entry_t   [WnMcEntries-1:0]                   mc_table_i,
    input  wn_red_window_t [WnRedGroups-1:0]                   red_window_i,
    input  logic           [WnRedGroups-1:0][WnRedSeqBits-1:0] red_seq_i,
    input  logic           [WnRedGroups-1:0][WnRedSeqBits-1:0] red_done_i,
    input  logic           [            3:0]                   qos_thresh_i,
    output logic                                               pkt_valid_o,
    input  logic                                               pkt_ready_i,
    output wn_hdr_t                                            hdr_o,
    output logic           [WnMcMapBits-1:0]                   mc_map_o,
    output logic                                               data_valid_o,
    input  logic                                               data_ready_i,
    output logic           [   DataBits-1:0]                   data_o,
    output logic           [   StrbBits-1:0]                   be_o,
    output logic                                               last_o,
    output logic                                               alloc_valid_o,
    input  logic                                               alloc_ready_i,
    input  logic           [ WnSlotBits-1:0]                   alloc_slot_i,
    output logic           [     IdBits-1:0]                   alloc_id_o,
    output rob_alloc_t                                         alloc_o,
    input  logic                                               hazard_i,
    output wn_err_event_t                                      event_o,
    output wn_red_event_t                                      red_event_o,
    output logic                                               cut_o
);

  localparam int unsigned WordBytes = StrbBits;
  localparam int unsigned LaneBits = $clog2(WordBytes);
  localparam int unsigned SlotWords = WnPktBytes / WordBytes;
  localparam int unsigned WordBits = $clog2(SlotWords);
  localparam int unsigned NumBufs = 2;
  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned CopyBits = $clog2(WnMaxDim + 1);
  localparam int unsigned SizeX = Cfg.num_x;
  localparam int unsigned SizeY = Cfg.num_y;
  localparam bit HasMcast = (Cfg.vc_mcast != 0);
  localparam bit HasRed = (Cfg.red_slots != 0);

  function automatic logic [DataBits-1:0] rotate_data(input logic [DataBits-1:0] word,
                                                      input logic [LaneBits-1:0] lanes);
    return DataBits'({word, word} >> (32'(lanes) * 8));
  endfunction

  function automatic logic [StrbBits-1:0] rotate_strb(input logic [StrbBits-1:0] strb,
                                                      input logic [LaneBits-1:0] lanes);
    return StrbBits'({strb, strb} >> lanes);
  endfunction

  // --------------------------------------------------------------------------
  // AW queue
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [IdBits-1:0]   id;
    logic [AddrBits-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } aw_t;

  aw_t  aw_in;
  aw_t  aw_head;
  logic aw_fifo_ready;
  logic aw_head_valid;
  logic aw_pop;
  logic aw_bypass;
  logic aw_load;
  aw_t  aw_next;

  assign aw_in = '{
          id: aw_id_i,
          addr: aw_addr_i,
          len: aw_len_i,
          size: aw_size_i,
          burst: aw_burst_i,
          prot: aw_prot_i,
          qos: aw_qos_i
      };
  logic       open;
  logic [1:0] aw_count;

  assign open       = net_ready_i && net_up_i;
  assign aw_ready_o = open && aw_fifo_ready;

  // The queue input closes with the port, which can drop a waiting AW
  // from it, so the hold rule is checked on the port instead
  wn_fifo #(
      .Depth    (2),
      .data_t   (aw_t),
      .HoldCheck(1'b0)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_valid_i && open && !aw_bypass),
      .in_ready_o (aw_fifo_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic                   decode_mcast;
  logic                   decode_red;
  logic [WnRedGroups-1:0] decode_red_first;
  // Bits of tiles past the torus are zero, and only the others are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ WnMaxTiles-1:0] decode_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   decode_empty;
  logic                   decode_error;
  logic [WnCoordBits-1:0] decode_x;
  logic [WnCoordBits-1:0] decode_y;
  logic [  LocalBits-1:0] decode_local;

  wn_ni_init_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .addr_i      (aw_next.addr),
      .harvest_i   (harvest_i),
      .mc_table_i  (mc_table_i),
      .red_window_i(red_window_i),
      .red_o       (decode_red),
      .red_first_o (decode_red_first),
      .mcast_o     (decode_mcast),
      .set_o       (decode_set),
      .empty_o     (decode_empty),
      .error_o     (decode_error),
      .x_o         (decode_x),
      .y_o         (decode_y),
      .local_o     (decode_local)
  );

  // A build without an engine answers a write to a reduction window as a
  // write to an empty multicast set, which is also how the decoder reports
  // every multicast window of a build without multicast VCs
  logic decode_contrib;
  logic decode_void;

  assign decode_contrib = HasRed && decode_red;
  assign decode_void    = (decode_empty && !decode_red) || (!HasRed && decode_red);

  // --------------------------------------------------------------------------
  // Burst in progress
  // --------------------------------------------------------------------------

  logic                           active_q;
  logic                           local_q;
  logic                           mcast_q;
  logic                           red_q;
  logic      [WnRedGroupBits-1:0] red_group_q;
  logic      [  WnRedGenBits-1:0] red_gen_q;
  logic      [  WnRedSeqBits-1:0] red_seq_q;
  logic      [      NumTiles-1:0] set_q;
  wn_resp_e                       status_q;
  logic      [        IdBits-1:0] id_q;
  logic      [   WnCoordBits-1:0] x_q;
  logic      [   WnCoordBits-1:0] y_q;
  logic      [     LocalBits-1:0] addr_q;
  logic      [               2:0] size_q;
  wn_burst_e                      burst_q;
  logic      [               7:0] len_q;
  logic      [               8:0] left_q;
  logic                           qos_high_q;
  logic      [               2:0] prot_q;

  logic      [               8:0] pkt_beats;
  wn_burst_e                      pkt_burst;
  logic      [               8:0] pkt_bytes;
  logic      [               7:0] pkt_base;
  logic      [     WnLenBits-1:0] pkt_flits;
  logic      [               5:0] pkt_words;
  logic      [               7:0] pkt_window;
  logic      [              11:0] next_addr;
  logic                           pkt_last;

  wn_ni_init_geom #(
      .Cfg(Cfg)
  ) u_geom (
      .addr_i     (addr_q[11:0]),
      .size_i     (size_q),
      .burst_i    (burst_q),
      .len_i      (len_q),
      .left_i     (left_q),
      .local_i    (local_q),
      .beats_o    (pkt_beats),
      .burst_o    (pkt_burst),
      .bytes_o    (pkt_bytes),
      .base_o     (pkt_base),
      .flits_o    (pkt_flits),
      .words_o    (pkt_words),
      .window_o   (pkt_window),
      .next_addr_o(next_addr)
  );

  assign pkt_last = (pkt_beats == left_q);

  // --------------------------------------------------------------------------
  // Beat placement
  // --------------------------------------------------------------------------

  logic [          8:0]               beat_count_q;
  logic [          7:0]               beat_offset_q;
  logic [          7:0]               fixed_pos_q;
  logic [  NumBufs-1:0]               full_q;
  logic                               fill_buf_q;

  logic                               w_fire;
  logic                               beat_last;
  logic [          7:0]               step;
  logic [          7:0]               container_end;
  logic [          7:0]               first_byte;
  logic [          8:0]               byte_count;
  logic [ LaneBits-1:0]               first_lane;
  logic [ LaneBits-1:0]               shift;
  logic [   WordBits:0]               first_word;
  logic [          7:0]               next_offset;
  logic [ DataBits-1:0]               placed_data;
  logic [ StrbBits-1:0]               placed_strb;
  logic [ StrbBits-1:0]               lane_on;
  logic [ StrbBits-1:0]               lane_next;
  logic [SlotWords-1:0][StrbBits-1:0] lane_we;

  assign w_ready_o     = open && active_q && !full_q[fill_buf_q];
  assign w_fire        = w_valid_i && w_ready_o;
  assign beat_last     = (beat_count_q == pkt_beats - 9'd1);
  assign step          = 8'((9'd1 << size_q) - 9'd1);
  assign container_end = beat_offset_q | step;

  // Payload offset of the beat's first valid byte. INCR and WRAP payloads are
  // the block image from the packet's first flit; FIXED payloads pack beats.
  always_comb begin
    if (pkt_burst == WnBurstFixed) begin
      first_byte = fixed_pos_q + (beat_offset_q & step);
      byte_count = {1'b0, step} + 9'd1 - {1'b0, beat_offset_q & step};
    end else begin
      first_byte = beat_offset_q - pkt_base;
      byte_count = {1'b0, container_end} - {1'b0, beat_offset_q} + 9'd1;
    end
    first_lane = first_byte[LaneBits-1:0];
    first_word = (WordBits + 1)'(first_byte >> LaneBits);
    shift      = LaneBits'(beat_offset_q - first_byte);
  end

  always_comb begin
    if (pkt_burst == WnBurstFixed) next_offset = beat_offset_q;
    else if (pkt_burst == WnBurstWrap)
      next_offset = (beat_offset_q & ~pkt_window) | ((container_end + 8'd1) & pkt_window);
    else next_offset = container_end + 8'd1;
  end

  assign placed_data = rotate_data(w_data_i, shift);
  assign placed_strb = rotate_strb(w_strb_i, shift);

  // A beat covers at most one word of bytes, so it lands in its first word
  // and possibly, wrapped to the low lanes, in the next one.
  always_comb begin
    for (int lane = 0; lane < WordBytes; lane++) begin
      lane_on[lane]   = (9'(LaneBits'(LaneBits'(lane) - first_lane)) < byte_count) &&
          placed_strb[lane];
      lane_next[lane] = (LaneBits'(lane) < first_lane);
    end
    for (int word = 0; word < SlotWords; word++) begin
      for (int lane = 0; lane < WordBytes; lane++) begin
        lane_we[word][lane] = w_fire && !local_q && lane_on[lane] &&
            ((WordBits + 1)'(word) == first_word + (WordBits + 1)'(lane_next[lane]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Logical set to physical tiles
  // --------------------------------------------------------------------------

  // Logical row l is physical row (start + l) mod Y, which is a rotation of
  // the rows by start, and likewise for the columns. The logical rows and
  // columns past the grid are empty and land on the disabled ones. The
  // amounts come from the straps, so the set only passes two rotators.
  typedef logic [SizeX-1:0] row_t;

  function automatic logic [WnCoordBits-1:0] turn(input logic [WnCoordBits-1:0] start,
                                                  input int unsigned size);
    return (start == '0) ? '0 : WnCoordBits'(size - 32'(start));
  endfunction

  logic [WnCoordBits-1:0] turn_x;
  logic [WnCoordBits-1:0] turn_y;
  row_t [      SizeY-1:0] logical_rows;
  row_t [      SizeY-1:0] moved_rows;
  logic [   NumTiles-1:0] physical_set;

  assign turn_x       = turn(harvest_i.x.start, SizeX);
  assign turn_y       = turn(harvest_i.y.start, SizeY);
  assign logical_rows = set_q;

  // Stage b moves index i to the content of index (i + 2^b) mod size
  always_comb begin
    row_t [SizeY-1:0] rows;
    rows = logical_rows;
    for (int b = 0; b < int'(WnCoordBits); b++) begin
      row_t [SizeY-1:0] step_rows;
      for (int y = 0; y < int'(SizeY); y++) step_rows[y] = rows[(y+(1<<b))%int'(SizeY)];
      if (turn_y[b]) rows = step_rows;
    end

    for (int y = 0; y < int'(SizeY); y++) begin
      row_t row;
      row = rows[y];
      for (int b = 0; b < int'(WnCoordBits); b++) begin
        row_t step_row;
        for (int x = 0; x < int'(SizeX); x++) step_row[x] = row[(x+(1<<b))%int'(SizeX)];
        if (turn_x[b]) row = step_row;
      end
      moved_rows[y] = row & harvest_i.x.enabled[SizeX-1:0] & {SizeX{harvest_i.y.enabled[y]}};
    end
  end

  assign physical_set = moved_rows;

  // --------------------------------------------------------------------------
  // Packet buffers
  // --------------------------------------------------------------------------

  typedef struct packed {
    wn_hdr_t                   hdr;
    logic [IdBits-1:0]         id;
    rob_alloc_t                alloc;
    logic [5:0]                words;
    logic                      mcast;
    logic                      red;
    logic [WnRedGroupBits-1:0] group;
    logic [WnRedSeqBits-1:0]   seq;
    logic [NumTiles-1:0]       set;
  } meta_t;

  logic  [DataBits-1:0] buf_data_q   [NumBufs] [SlotWords];
  logic  [StrbBits-1:0] buf_strb_q   [NumBufs] [SlotWords];
  meta_t                meta_q       [NumBufs];
  meta_t                meta_next;
  logic                 pkt_mcast;
  logic                 pkt_red;
  logic  [ NumBufs-1:0] sent_q;
  logic  [ NumBufs-1:0] drained_q;
  logic  [ NumBufs-1:0] dead_q;
  logic  [CopyBits-1:0] copies_q     [NumBufs];
  logic  [ NumBufs-1:0] sent_now;
  logic  [ NumBufs-1:0] release_bufs;
  logic                 send_buf_q;
  logic                 drain_buf_q;
  logic  [         5:0] word_q;
  logic  [CopyBits-1:0] replay_q;

  // A multicast burst cut short by a network reset finishes as a local answer
  assign pkt_mcast = mcast_q && !local_q;
  assign pkt_red   = red_q && !local_q;

  always_comb begin
    meta_next           = '0;
    meta_next.hdr.ptype = pkt_mcast ? WnPktMcastWrite : WnPktWriteReq;
    meta_next.hdr.dst_x = x_q;
    meta_next.hdr.dst_y = y_q;
    // A contribution names its group and generation in place of a tile
    if (pkt_red) begin
      meta_next.hdr.ptype = WnPktRedContrib;
      meta_next.hdr.dst_x = WnCoordBits'(red_group_q);
      meta_next.hdr.dst_y = WnCoordBits'(red_gen_q);
    end
    meta_next.hdr.qos_high = qos_high_q;
    meta_next.hdr.len = pkt_flits + WnLenBits'(1);
    meta_next.hdr.resp_count = WnRespCntBits'(1);
    meta_next.hdr.last = pkt_last;
    meta_next.hdr.addr = WnLocalAddrMax'(addr_q);
    meta_next.hdr.beats = 8'(pkt_beats - 9'd1);
    meta_next.hdr.size = size_q;
    meta_next.hdr.burst = pkt_burst;
    meta_next.hdr.bytes = pkt_bytes;
    meta_next.hdr.prot = prot_q;
    meta_next.hdr.resp = WnRespOkay;
    meta_next.id = id_q;
    meta_next.alloc.place = '{
        all_tiles: pkt_mcast,
        x: x_q,
        y: y_q,
        block: RobBlockBits'(addr_q >> 8)
    };
    meta_next.alloc.local_resp = local_q;
    meta_next.alloc.status = status_q;
    meta_next.alloc.last = pkt_last;
    meta_next.alloc.offset = addr_q[7:0];
    meta_next.alloc.size = size_q;
    meta_next.alloc.beats = 8'(pkt_beats - 9'd1);
    meta_next.alloc.burst = pkt_burst;
    meta_next.alloc.expected = WnRespCntBits'(1);
    meta_next.words = local_q ? 6'd0 : pkt_words;
    meta_next.mcast = pkt_mcast;
    meta_next.red = pkt_red;
    meta_next.group = red_group_q;
    meta_next.seq = red_seq_q;
    meta_next.set = physical_set;
  end

  always_ff @(posedge clk_i) begin
    if (w_fire && beat_last) meta_q[fill_buf_q] <= meta_next;
    for (int word = 0; word < SlotWords; word++) begin
      for (int lane = 0; lane < WordBytes; lane++) begin
        if (lane_we[word][lane]) buf_data_q[fill_buf_q][word][lane*8+:8] <= placed_data[lane*8+:8];
      end
    end
  end

  // Strobes mark the bytes written so far, so they are cleared with the
  // buffer when its packet has left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NumBufs; index++) begin
        for (int word = 0; word < SlotWords; word++) buf_strb_q[index][word] <= '0;
      end
    end else begin
      for (int index = 0; index < NumBufs; index++) begin
        if (release_bufs[index]) begin
          for (int word = 0; word < SlotWords; word++) buf_strb_q[index][word] <= '0;
        end
      end
      for (int word = 0; word < SlotWords; word++) begin
        for (int lane = 0; lane < WordBytes; lane++) begin
          if (lane_we[word][lane]) buf_strb_q[fill_buf_q][word][lane] <= 1'b1;
        end
      end
    end
  end

  // A contribution lane is present when all four of its strobes are set and
  // absent when none is. A buffer whose packet has a lane in between sends
  // it marked SLVERR. A contribution's header is offered only once its
  // buffer is full, so the check reads the strobes from flops.
  localparam int unsigned WordLanes = StrbBits / 4;

  logic [NumBufs-1:0] lane_bad;

  always_comb begin
    for (int index = 0; index < NumBufs; index++) begin
      lane_bad[index] = 1'b0;
      for (int word = 0; word < SlotWords; word++) begin
        for (int lane = 0; lane < WordLanes; lane++) begin
          if (buf_strb_q[index][word][lane*4+:4] != 4'h0 &&
              buf_strb_q[index][word][lane*4+:4] != 4'hF) begin
            lane_bad[index] = 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst and beat state
  // --------------------------------------------------------------------------

  // Every burst accepted before a network reset ends as a local SLVERR
  // answer from the packet it had reached, and sends nothing into the new
  // network. Queue entries are counted, because the queue cannot mark them,
  // and wait in the queue until the network is back.
  logic [1:0] stale_q;
  logic       kill;
  logic       cut_burst;

  assign kill      = aw_head_valid && stale_q != '0;
  assign cut_burst = !net_up_i && active_q && !local_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (!net_up_i) begin
      stale_q <= aw_count;
    end else if (aw_pop && stale_q != '0) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  // An AW that finds the queue empty goes straight to the burst register
  assign aw_next = aw_head_valid ? aw_head : aw_in;
  assign aw_load   = ((aw_head_valid && net_up_i) || (aw_valid_i && open)) &&
      (!active_q || (w_fire && beat_last && pkt_last));
  assign aw_pop = aw_load && aw_head_valid;
  assign aw_bypass = aw_load && !aw_head_valid;

  // --------------------------------------------------------------------------
  // Reduction windows
  // --------------------------------------------------------------------------

  // A burst to a reduction window is admitted whole when its group is active,
  // its type is INCR or WRAP and the window has room for all its packets.
  // Each group counts the contribution packets it has admitted, modulo 256,
  // and the room is V less those whose results have not yet arrived. The
  // count follows the stamped count of the network half while the port is
  // closed and while the group is not active. The rooms come from registers
  // and the packet count from the AW, in parallel with the window compare.
  // A contribution cut by a tile reset can be stamped after the port has
  // reopened, so the count is also raised at once to a stamped count ahead
  // of it, taken within half the sequence range.
  localparam int unsigned RedV = red_window(Cfg);
  localparam int unsigned RedCountBits = 5;

  logic [   WnRedGroups-1:0][WnRedSeqBits-1:0] red_issued_q;
  logic [   WnRedGroups-1:0][WnRedSeqBits-1:0] red_ahead;
  logic [   WnRedGroups-1:0][WnRedSeqBits-1:0] red_issued;
  logic [   WnRedGroups-1:0][WnRedSeqBits-1:0] red_room;
  logic [   WnRedGroups-1:0]                   red_fits;
  logic [  RedCountBits-1:0]                   red_count;
  // Only the block of the last byte counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic [              12:0]                   red_incr_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [              12:0]                   red_window_bytes;
  logic                                        red_shape_ok;
  logic                                        red_admit;
  logic                                        red_refuse;
  logic [WnRedGroupBits-1:0]                   red_group;
  logic [  WnRedGenBits-1:0]                   red_gen;
  logic [  WnRedSeqBits-1:0]                   red_seq_first;

  // Packets of the burst, cut at 256-byte edges as wn_ni_init_geom cuts
  // them: an INCR burst one per block it touches, a WRAP window of at most
  // 256 bytes one, and a larger window one per block and one more when it
  // starts inside a block
  assign red_incr_end = {1'b0, aw_next.addr[11:0] & ~12'((13'd1 << aw_next.size) - 13'd1)} +
      13'((14'(aw_next.len) + 14'd1) << aw_next.size) - 13'd1;
  assign red_window_bytes = 13'((14'(aw_next.len) + 14'd1) << aw_next.size);

  always_comb begin
    if (aw_next.burst == WnBurstWrap) begin
      if (red_window_bytes <= 13'd256) red_count = RedCountBits'(1);
      else
        red_count = RedCountBits'(red_window_bytes >> 8) + RedCountBits'(aw_next.addr[7:0] != '0);
    end else begin
      red_count = RedCountBits'(red_incr_end[12:8]) - RedCountBits'(aw_next.addr[11:8]) +
          RedCountBits'(1);
    end
  end

  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      red_ahead[g] = red_seq_i[g] - red_issued_q[g];
      red_issued[g] = (red_ahead[g] != '0 && !red_ahead[g][WnRedSeqBits-1]) ? red_seq_i[g] :
          red_issued_q[g];
      red_room[g] = WnRedSeqBits'(RedV) - red_issued[g] + red_done_i[g];
      red_fits[g] = red_window_i[g].active && ({3'd0, red_count} <= red_room[g]);
    end
  end

  assign red_shape_ok = (aw_next.burst == WnBurstIncr) || (aw_next.burst == WnBurstWrap);

  // An address refused by the decoder, or a burst queued across a network
  // reset, is neither admitted nor refused by a window
  assign red_admit  = aw_load && decode_contrib && !decode_error && !kill && red_shape_ok &&
      ((decode_red_first & red_fits) != '0);
  assign red_refuse = aw_load && decode_contrib && !decode_error && !kill && !red_admit;

  always_comb begin
    red_group     = '0;
    red_gen       = '0;
    red_seq_first = '0;
    for (int g = 0; g < WnRedGroups; g++) begin
      if (decode_red_first[g]) begin
        red_group     = WnRedGroupBits'(g);
        red_gen       = red_window_i[g].gen;
        red_seq_first = red_issued[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_issued_q <= '0;
    end else begin
      for (int g = 0; g < WnRedGroups; g++) begin
        if (!open || !red_window_i[g].active) begin
          red_issued_q[g] <= red_seq_i[g];
        end else if (red_admit && decode_red_first[g]) begin
          red_issued_q[g] <= red_issued[g] + WnRedSeqBits'(red_count);
        end else begin
          red_issued_q[g] <= red_issued[g];
        end
      end
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      local_q      <= 1'b0;
      mcast_q      <= 1'b0;
      red_q        <= 1'b0;
      left_q       <= '0;
      beat_count_q <= '0;
      fill_buf_q   <= 1'b0;
    end else begin
      if (aw_load) begin
        active_q     <= 1'b1;
        // A reduction window comes before the multicast windows, and a
        // refused burst is answered as a write to an empty set
        local_q      <= decode_error || decode_void || kill || red_refuse;
        mcast_q      <= HasMcast && decode_mcast && !decode_red;
        red_q        <= decode_contrib;
        left_q       <= {1'b0, aw_next.len} + 9'd1;
        beat_count_q <= '0;
      end else if (w_fire && beat_last) begin
        if (pkt_last) active_q <= 1'b0;
        left_q       <= left_q - pkt_beats;
        beat_count_q <= '0;
      end else if (w_fire) begin
        beat_count_q <= beat_count_q + 1'b1;
      end

      // The rest of the burst becomes one packet that takes its W beats
      if (cut_burst) local_q <= 1'b1;

      if (w_fire && beat_last) fill_buf_q <= !fill_buf_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      status_q      <= decode_error ? WnRespDecerr : WnRespSlverr;
      set_q         <= NumTiles'(decode_set);
      id_q          <= aw_next.id;
      // A contribution is held against writes to this tile's own address
      x_q           <= decode_contrib ? tile_x_i : decode_x;
      y_q           <= decode_contrib ? tile_y_i : decode_y;
      red_group_q   <= red_group;
      red_gen_q     <= red_gen;
      red_seq_q     <= red_seq_first;
      addr_q        <= decode_local;
      size_q        <= aw_next.size;
      burst_q       <= wn_burst_e'(aw_next.burst);
      len_q         <= aw_next.len;
      qos_high_q    <= (aw_next.qos >= qos_thresh_i);
      prot_q        <= aw_next.prot;
      beat_offset_q <= decode_local[7:0];
      fixed_pos_q   <= '0;
    end else if (w_fire && beat_last) begin
      addr_q[11:0]  <= next_addr;
      beat_offset_q <= next_addr[7:0];
      fixed_pos_q   <= '0;
      red_seq_q     <= red_seq_q + 1'b1;
    end else if (w_fire) begin
      beat_offset_q <= next_offset;
      fixed_pos_q   <= fixed_pos_q + step + 8'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Multicast copies
  // --------------------------------------------------------------------------

  // The send buffer of a multicast packet runs the split once and sends one
  // copy per band, all with the tag of the slot taken by the first copy.
  logic                          split_start;
  logic                          split_busy;
  logic                          split_started_q;
  logic                          split_drop;
  logic                          copy_valid;
  logic                          copy_ready;
  wn_mc_t                        copy_mc;
  logic      [  WnMcMapBits-1:0] copy_map;
  logic      [WnRespCntBits-1:0] copy_count;
  logic      [  WnCoordBits-1:0] copy_dst_x;
  logic      [  WnCoordBits-1:0] copy_dst_y;
  wn_route_t                     copy_route;
  logic                          copy_last;
  logic      [WnRespCntBits-1:0] copy_total;
  logic      [   WnSlotBits-1:0] copy_slot_q;

  wn_mc_split #(
      .Cfg(Cfg)
  ) u_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (split_start),
      .set_i       (WnMaxTiles'(meta_q[send_buf_q].set)),
      .src_x_i     (tile_x_i),
      .src_y_i     (tile_y_i),
      .harvest_i   (harvest_i),
      .busy_o      (split_busy),
      .copy_valid_o(copy_valid),
      .copy_ready_i(copy_ready),
      .copy_mc_o   (copy_mc),
      .copy_map_o  (copy_map),
      .copy_count_o(copy_count),
      .copy_dst_x_o(copy_dst_x),
      .copy_dst_y_o(copy_dst_y),
      .copy_route_o(copy_route),
      .copy_last_o (copy_last),
      .total_o     (copy_total)
  );

  // --------------------------------------------------------------------------
  // Header and slot
  // --------------------------------------------------------------------------

  // Buffers are filled, sent and drained in turn. Header and words of a
  // packet go out independently, and the buffer is freed once both are gone.
  logic                 send_early;
  logic                 send_held;
  logic                 send_pending;
  logic                 send_mcast;
  logic                 send_red;
  logic                 send_dead;
  logic                 send_fire;
  logic                 hdr_fire;
  logic                 first_copy;
  logic                 local_fire;
  logic                 dead_done;
  // Words and set are read straight from the buffer by the drain and split
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                send_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [CopyBits-1:0] send_copies;

  // The crossing takes a header ahead of its words and lets it into the
  // network with the last word, so the header of the buffer being filled is
  // offered with its last W beat. It is not offered earlier, because a manager
  // that held back W would then stall the crossing and every read behind it.
  // A multicast packet starts its split only once the buffer is full.
  assign send_early   = w_fire && beat_last && (send_buf_q == fill_buf_q) && !pkt_mcast && !pkt_red;
  assign send_held    = full_q[send_buf_q];
  assign send_pending = (send_held && !sent_q[send_buf_q]) || send_early;
  assign send_meta    = send_held ? meta_q[send_buf_q] : meta_next;
  assign send_mcast   = send_held && send_meta.mcast;
  assign send_red     = send_held && send_meta.red;
  assign send_dead    = send_held && dead_q[send_buf_q];
  assign send_copies  = copies_q[send_buf_q];
  assign first_copy   = (send_copies == '0);

  // A packet cut off by a network reset before it left becomes a local
  // SLVERR answer. One whose first copy left already only waits for its split.
  always_comb begin
    hdr_o          = send_meta.hdr;
    hdr_o.tag      = '0;
    alloc_id_o     = send_meta.id;
    alloc_o        = send_meta.alloc;
    mc_map_o       = '0;
    hdr_o.tag.slot = alloc_slot_i;
    if (send_mcast) begin
      hdr_o.dst_x      = copy_dst_x;
      hdr_o.dst_y      = copy_dst_y;
      hdr_o.resp_count = copy_count;
      hdr_o.mc         = copy_mc;
      hdr_o.route      = copy_route;
      mc_map_o         = copy_map;
      alloc_o.expected = copy_total;
      if (!first_copy) hdr_o.tag.slot = copy_slot_q;
    end
    if (send_red && lane_bad[send_buf_q]) hdr_o.resp = WnRespSlverr;
    if (send_dead) begin
      alloc_o.local_resp = 1'b1;
      alloc_o.status     = send_meta.alloc.local_resp ? send_meta.alloc.status : WnRespSlverr;
    end
  end

  assign split_start = send_mcast && !send_dead && !sent_q[send_buf_q] && !split_started_q &&
      !split_busy && net_up_i;
  assign split_drop = split_busy && (!net_up_i || send_dead);

  always_comb begin
    pkt_valid_o = 1'b0;
    if (send_pending && net_up_i && !send_dead) begin
      if (send_mcast) begin
        pkt_valid_o = copy_valid && mc_room_i && (!first_copy || (!hazard_i && alloc_ready_i));
      end else pkt_valid_o = !alloc_o.local_resp && !hazard_i && alloc_ready_i;
    end
  end

  assign hdr_fire = pkt_valid_o && pkt_ready_i;
  assign copy_ready = (hdr_fire && send_mcast) || split_drop;
  assign local_fire = send_pending && alloc_o.local_resp && alloc_ready_i &&
      !(send_dead && (!first_copy || split_busy));
  assign dead_done = send_pending && send_dead && !first_copy && !split_busy;
  assign send_fire = (hdr_fire && (!send_mcast || copy_last)) || local_fire || dead_done;
  assign alloc_valid_o = (hdr_fire && (!send_mcast || first_copy)) || local_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_started_q <= 1'b0;
    end else if (send_fire) begin
      split_started_q <= 1'b0;
    end else if (split_start) begin
      split_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_fire && send_mcast && first_copy) copy_slot_q <= alloc_slot_i;
  end

  // --------------------------------------------------------------------------
  // Data words
  // --------------------------------------------------------------------------

  // A multicast payload is replayed from its buffer once per copy. The first
  // replay may go ahead of its header, each further one waits for its copy.
  logic [         5:0] drain_words;
  logic                drain_pending;
  logic                replay_end;
  logic                drain_done;
  logic [CopyBits-1:0] drain_copies;

  assign drain_words = dead_q[drain_buf_q] ? 6'd0 : meta_q[drain_buf_q].words;
  assign drain_pending = full_q[drain_buf_q] && !drained_q[drain_buf_q];
  assign data_valid_o = drain_pending && (drain_words != '0) && net_up_i &&
      (replay_q == '0 || replay_q < copies_q[drain_buf_q]);
  assign data_o = buf_data_q[drain_buf_q][WordBits'(word_q)];
  assign be_o = buf_strb_q[drain_buf_q][WordBits'(word_q)];
  assign last_o = (word_q == drain_words - 6'd1);
  assign replay_end = data_valid_o && data_ready_i && last_o;
  assign drain_copies = copies_q[drain_buf_q] + CopyBits'(hdr_fire && send_buf_q == drain_buf_q);
  assign drain_done = drain_pending && ((drain_words == '0) ||
      (sent_now[drain_buf_q] && replay_q + CopyBits'(replay_end) == drain_copies));

  always_comb begin
    for (int index = 0; index < NumBufs; index++) begin
      sent_now[index] = sent_q[index] || (send_fire && send_buf_q == 1'(index));
      release_bufs[index] = full_q[index] && sent_now[index] &&
          (drained_q[index] || (drain_done && drain_buf_q == 1'(index)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q      <= '0;
      sent_q      <= '0;
      drained_q   <= '0;
      dead_q      <= '0;
      copies_q    <= '{default: '0};
      send_buf_q  <= 1'b0;
      drain_buf_q <= 1'b0;
      word_q      <= '0;
      replay_q    <= '0;
    end else begin
      if (w_fire && beat_last) full_q[fill_buf_q] <= 1'b1;

      if (hdr_fire) copies_q[send_buf_q] <= send_copies + 1'b1;

      if (send_fire) begin
        sent_q[send_buf_q] <= 1'b1;
        send_buf_q         <= !send_buf_q;
      end

      if (drain_done) begin
        drained_q[drain_buf_q] <= 1'b1;
        drain_buf_q            <= !drain_buf_q;
        word_q                 <= '0;
        replay_q               <= '0;
      end else if (replay_end) begin
        word_q   <= '0;
        replay_q <= replay_q + 1'b1;
      end else if (data_valid_o && data_ready_i) begin
        word_q <= word_q + 1'b1;
      end

      for (int index = 0; index < NumBufs; index++) begin
        if (!net_up_i && full_q[index]) dead_q[index] <= 1'b1;
        if (release_bufs[index]) begin
          full_q[index]    <= 1'b0;
          sent_q[index]    <= 1'b0;
          drained_q[index] <= 1'b0;
          dead_q[index]    <= 1'b0;
          copies_q[index]  <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decode errors and network reset
  // --------------------------------------------------------------------------

  logic [NumBufs-1:0] cut_bufs;

  always_comb begin
    for (int index = 0; index < NumBufs; index++) begin
      cut_bufs[index] = full_q[index] && !dead_q[index] && !meta_q[index].alloc.local_resp;
    end
  end

  assign cut_o = !net_up_i && (cut_burst || aw_count != '0 || cut_bufs != '0);

  // An empty multicast set is reported as a refused multicast access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o.valid <= aw_load && (decode_error || decode_void);
      event_o.kind  <= WnErrBits'(1) << (decode_error ? WnErrDecode : WnErrMcastRead);
      event_o.addr  <= 64'(aw_next.addr);
      event_o.id    <= 16'(aw_next.id);
      event_o.write <= 1'b1;
      event_o.resp  <= decode_error ? WnRespDecerr : WnRespSlverr;
    end
  end

  // A refused burst is reported at its decode, and a partly enabled lane
  // once its packet is whole in its buffer, with the packet's sequence. Both
  // kinds are kept when they meet in one cycle, with the fields of the lane.
  logic lane_check_q;
  logic lane_buf_q;
  logic lane_event;

  assign lane_event = lane_check_q && lane_bad[lane_buf_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_check_q <= 1'b0;
      lane_buf_q   <= 1'b0;
      red_event_o  <= '0;
    end else begin
      lane_check_q <= w_fire && beat_last && pkt_red;
      lane_buf_q <= fill_buf_q;
      red_event_o.valid <= red_refuse || lane_event;
      red_event_o.kind  <= (red_refuse ? (WnRedErrBits'(1) << WnRedErrRefused) : '0) |
          (lane_event ? (WnRedErrBits'(1) << WnRedErrLane) : '0);
      red_event_o.group <= lane_event ? meta_q[lane_buf_q].group : red_group;
      red_event_o.seq <= lane_event ? meta_q[lane_buf_q].seq : red_seq_first;
      red_event_o.src_x <= tile_x_i;
      red_event_o.src_y <= tile_y_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Legal AXI bursts only: INCR within 4 KB, WRAP of 2 to 16 aligned beats
  logic [12:0] aw_incr_end;
  logic        aw_hold_q;

  assign aw_incr_end = {1'b0, aw_next.addr[11:0] & ~12'((13'd1 << aw_next.size) - 13'd1)} +
      13'((14'(aw_next.len) + 14'd1) << aw_next.size);

  // Stalled write address of the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_hold_q <= 1'b0;
    else aw_hold_q <= aw_valid_i && !aw_ready_o && net_ready_i;
  end

  a_aw_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!aw_hold_q || aw_valid_i) &&
                   (!aw_load || ((32'd1 << aw_next.size) <= Cfg.axi_data_width / 8 &&
                                 aw_next.burst != 2'b11 &&
                                 (aw_next.burst != WnBurstIncr || aw_incr_end <= 13'd4096) &&
                                 (aw_next.burst != WnBurstWrap ||
                                  (aw_next.len inside {8'd1, 8'd3, 8'd7, 8'd15} &&
                                   (aw_next.addr[6:0] & 7'((8'd1 << aw_next.size) - 8'd1)) == '0)))));

  a_w_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !w_fire || (w_last_i == (beat_last && pkt_last) &&
                               (local_q || (byte_count <= 9'(WordBytes) &&
                                            (32'(first_byte) + 32'(byte_count)) <=
                                            32'(pkt_words) * WordBytes &&
                                            !full_q[fill_buf_q]))));

  // Send and drain pointers never run ahead of the fill pointer, a header leaves
  // only once every beat of its packet is in, and the split only works for the
  // buffer being sent
  a_buffers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (full_q[send_buf_q] || (send_buf_q == fill_buf_q)) &&
                   (full_q[drain_buf_q] || (drain_buf_q == fill_buf_q)) &&
                   (!send_fire || full_q[send_buf_q] || (w_fire && beat_last)) &&
                   (!send_early || (!full_q[send_buf_q] && !sent_q[send_buf_q])) &&
                   (net_up_i || (!pkt_valid_o && !data_valid_o)) &&
                   (!split_busy || (full_q[send_buf_q] && meta_q[send_buf_q].mcast)) &&
                   (!(alloc_valid_o && send_mcast) || first_copy) &&
                   (!drain_pending || replay_q <= copies_q[drain_buf_q] ||
                    replay_q == CopyBits'(1)));

  a_pkt_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !net_up_i)
                   pkt_valid_o && !pkt_ready_i |=> pkt_valid_o && $stable(
      hdr_o
  ) && $stable(
      mc_map_o
  ));
  a_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !net_up_i)
                   data_valid_o && !data_ready_i |=> data_valid_o && $stable(
      data_o
  ) && $stable(
      be_o
  ) && $stable(
      last_o
  ));

  // Tiles of the logical grid and enabled tiles, row by row
  row_t [   SizeY-1:0] grid_rows;
  row_t [   SizeY-1:0] enabled_rows;
  logic [NumTiles-1:0] grid_tiles;
  logic [NumTiles-1:0] enabled_tiles;

  always_comb begin
    for (int y = 0; y < int'(SizeY); y++) begin
      for (int x = 0; x < int'(SizeX); x++) begin
        grid_rows[y][x]    = (32'(x) < 32'(harvest_i.x.count)) && (32'(y) < 32'(harvest_i.y.count));
        enabled_rows[y][x] = harvest_i.x.enabled[x] && harvest_i.y.enabled[y];
      end
    end
  end

  assign grid_tiles    = grid_rows;
  assign enabled_tiles = enabled_rows;

  // No packet leaves on an invalid map, and none for a disabled tile
  a_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!aw_load || harvest_i.valid || decode_error) &&
                   (!pkt_valid_o || harvest_i.valid) &&
                   (!pkt_valid_o || send_mcast || send_red ||
                    (harvest_i.x.enabled[hdr_o.dst_x] && harvest_i.y.enabled[hdr_o.dst_y])));

  // A contribution is admitted only with room for all its packets, and its
  // header leaves from a full buffer
  a_red :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!red_admit || red_count != '0) &&
                   (!(pkt_valid_o && send_red) || (full_q[send_buf_q] &&
                    hdr_o.ptype == WnPktRedContrib && hdr_o.route == '0 && hdr_o.mc == '0)) &&
                   (!(pkt_valid_o && send_red) || (!send_mcast && !send_early)));

  // Nothing that the build has no VC or engine for leaves the port
  a_build_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (HasMcast || (!mcast_q && !split_busy)) &&
                   (HasRed || (!red_q && !(pkt_valid_o && send_red) && !red_event_o.valid)));

  // The translated set keeps every tile and holds enabled tiles only
  int unsigned logical_count;
  int unsigned physical_count;

  assign logical_count  = $countones(set_q);
  assign physical_count = $countones(physical_set);

  a_physical_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(w_fire && beat_last && pkt_mcast) ||
                   ((set_q & ~grid_tiles) == '0 && (physical_set & ~enabled_tiles) == '0 &&
                    physical_count == logical_count));
`endif

endmodule
