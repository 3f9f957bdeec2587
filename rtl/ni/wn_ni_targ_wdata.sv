// ============================================================================
// wn_ni_targ_wdata.sv : target port write payload store and W beats
// ============================================================================

module wn_ni_targ_wdata
  import wn_pkg::*;
  import wn_ni_targ_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned WordBytes = Cfg.axi_data_width / 8,
    localparam int unsigned WordBits  = Cfg.axi_data_width
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    alloc_i,
    input  wn_hdr_t                 alloc_hdr_i,
    output logic                    slot_free_o,
    input  logic                    aw_done_i,
    input  logic                    data_valid_i,
    output logic                    data_ready_o,
    input  logic    [ WordBits-1:0] data_i,
    input  logic    [WordBytes-1:0] be_i,
    input  logic                    last_i,
    output logic                    fill_open_o,
    output logic                    fill_last_o,
    output logic                    w_valid_o,
    input  logic                    w_ready_i,
    output logic    [ WordBits-1:0] w_data_o,
    output logic    [WordBytes-1:0] w_strb_o,
    output logic                    w_last_o
);

  localparam int unsigned FlitBytes = Cfg.flit_width / 8;
  localparam int unsigned FlitShift = $clog2(FlitBytes);
  localparam int unsigned WordShift = $clog2(WordBytes);
  localparam int unsigned Chunks = WnPktBytes / WordBytes;
  localparam int unsigned ChunkBits = (Chunks <= 2) ? 1 : $clog2(Chunks);
  localparam int unsigned LaneBits = (WordBytes <= 2) ? 1 : $clog2(WordBytes);
  localparam int unsigned RowBits = ChunkBits + 1;
  localparam int unsigned NumSlots = 2;
  // Payload words reach the port one every WordRate cycles at zero load
  localparam int unsigned WordRate = (WordBytes > FlitBytes) ? WordBytes / FlitBytes : 1;
  localparam int unsigned RateShift = $clog2(WordRate);

  typedef struct packed {
    logic [WordBytes-1:0] be;
    logic [WordBits-1:0]  data;
  } chunk_t;

  typedef struct packed {
    burst_geom_t        geom;
    logic [OffBits-1:0] base;
    logic [5:0]         words;
    logic               early;
    logic [5:0]         threshold;
  } slot_geom_t;

  // --------------------------------------------------------------------------
  // Byte lanes
  // --------------------------------------------------------------------------

  function automatic chunk_t rotate_up(input chunk_t value, input logic [LaneBits-1:0] amount);
    chunk_t result;
    // Each lane selects its source, so that the rotation is a mux per lane
    // and not a chain of writes to a variable index
    for (int lane = 0; lane < WordBytes; lane++) begin
      logic [LaneBits-1:0] from;
      from                   = LaneBits'(lane) - amount;
      result.be[lane]        = value.be[from];
      result.data[8*lane+:8] = value.data[8*from+:8];
    end
    return result;
  endfunction

  function automatic logic [WordBytes-1:0] lane_range(input logic [LaneBits-1:0] low,
                                                      input logic [LaneBits-1:0] high);
    logic [WordBytes-1:0] mask;
    for (int lane = 0; lane < WordBytes; lane++) begin
      mask[lane] = (LaneBits'(lane) >= low) && (LaneBits'(lane) <= high);
    end
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  slot_geom_t [NumSlots-1:0] slot_q;
  logic       [NumSlots-1:0] full_q;
  logic       [NumSlots-1:0] aw_sent_q;
  logic       [         1:0] used_q;
  logic                      alloc_ptr_q;
  logic                      aw_ptr_q;
  logic                      fill_ptr_q;
  logic                      drain_ptr_q;
  logic                      fill_done;
  logic                      drain_done;

  assign slot_free_o = (used_q != 2'(NumSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q      <= '0;
      aw_sent_q   <= '0;
      used_q      <= '0;
      alloc_ptr_q <= 1'b0;
      aw_ptr_q    <= 1'b0;
      fill_ptr_q  <= 1'b0;
      drain_ptr_q <= 1'b0;
    end else begin
      used_q <= used_q + 2'(alloc_i) - 2'(drain_done);
      if (alloc_i) alloc_ptr_q <= !alloc_ptr_q;
      if (aw_done_i) begin
        aw_ptr_q            <= !aw_ptr_q;
        aw_sent_q[aw_ptr_q] <= 1'b1;
      end
      if (fill_done) begin
        fill_ptr_q         <= !fill_ptr_q;
        full_q[fill_ptr_q] <= 1'b1;
      end
      if (drain_done) begin
        drain_ptr_q            <= !drain_ptr_q;
        full_q[drain_ptr_q]    <= 1'b0;
        aw_sent_q[drain_ptr_q] <= 1'b0;
      end
    end
  end

  slot_geom_t                alloc_slot;
  burst_geom_t               alloc_geom;
  logic        [OffBits-1:0] alloc_base;
  logic        [        5:0] alloc_words;
  logic                      alloc_early;
  logic        [        5:0] alloc_threshold;

  assign alloc_geom = geom_of(alloc_hdr_i);
  assign alloc_base = payload_base(alloc_geom, FlitBytes);
  assign alloc_words = payload_words(alloc_hdr_i.len - 1'b1, FlitShift, WordShift);

  // With one clock the payload rate is known, so an INCR burst of one word
  // per beat may start its W beats once the words still missing, at one per
  // WordRate cycles, cannot fall behind the beats. Other bursts wait for the
  // whole payload.
  assign alloc_early = Cfg.tile_sync && (alloc_geom.burst == WnBurstIncr) &&
      (alloc_geom.size == 3'(WordShift)) && (9'(alloc_geom.beats) + 9'd1 == 9'(alloc_words));
  assign alloc_threshold = alloc_words - (alloc_words >> RateShift);

  // Each field is computed on its own, so that no field of the struct is
  // read back to drive another
  assign alloc_slot = '{
          geom: alloc_geom,
          base: alloc_base,
          words: alloc_words,
          early: alloc_early,
          threshold: alloc_threshold
      };

  always_ff @(posedge clk_i) begin
    if (alloc_i) slot_q[alloc_ptr_q] <= alloc_slot;
  end

  // --------------------------------------------------------------------------
  // Payload words to address-aligned chunks
  // --------------------------------------------------------------------------

  // A payload word starts at a flit boundary, which need not be a word
  // boundary when words are wider than flits. Each word is rotated onto its
  // lanes, and a chunk takes its upper lanes from this word and its lower
  // lanes from the one before. One extra chunk may then follow the last word.

  // The filling side needs only the payload layout of its slot
  /* verilator lint_off UNUSEDSIGNAL */
  slot_geom_t                fill_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      fill_ptr_next;
  logic       [LaneBits-1:0] fill_rot;
  logic       [ ChunkBits:0] fill_first;
  logic       [         5:0] word_q;
  logic       [ ChunkBits:0] chunk_index_q;
  logic       [         5:0] missing_q;
  chunk_t                    prev_q;
  logic                      extra_q;
  chunk_t                    rotated;
  chunk_t                    chunk_wdata;
  logic       [ ChunkBits:0] chunk_index;
  logic                      take;
  logic                      need_extra;
  logic                      ram_we;
  logic       [ RowBits-1:0] ram_waddr;

  assign fill_rot     = LaneBits'(fill_q.base);
  assign fill_first   = (ChunkBits + 1)'(fill_q.base >> WordShift);
  assign data_ready_o = (used_q != 2'(full_q[0]) + 2'(full_q[1])) && !extra_q;
  assign take         = data_valid_i && data_ready_o;
  assign fill_open_o  = (used_q != 2'(full_q[0]) + 2'(full_q[1]));
  assign fill_last_o  = (word_q + 1'b1 == fill_q.words);
  assign rotated      = rotate_up('{be: be_i, data: data_i}, fill_rot);
  assign chunk_index  = chunk_index_q;
  assign need_extra   = (fill_rot != '0) && (chunk_index_q < (ChunkBits + 1)'(Chunks - 1));

  always_comb begin
    for (int lane = 0; lane < WordBytes; lane++) begin
      if (LaneBits'(lane) >= fill_rot) begin
        chunk_wdata.be[lane]        = !extra_q && rotated.be[lane];
        chunk_wdata.data[8*lane+:8] = extra_q ? 8'h00 : rotated.data[8*lane+:8];
      end else begin
        chunk_wdata.be[lane]        = (word_q != '0) && prev_q.be[lane];
        chunk_wdata.data[8*lane+:8] = prev_q.data[8*lane+:8];
      end
    end
  end

  assign ram_we    = take || extra_q;
  assign ram_waddr = {fill_ptr_q, ChunkBits'(chunk_index)};
  assign fill_done = (take && last_i && !need_extra) || extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      extra_q <= 1'b0;
    end else if (extra_q) begin
      extra_q <= 1'b0;
      word_q  <= '0;
    end else if (take) begin
      extra_q <= last_i && need_extra;
      word_q  <= (last_i && !need_extra) ? '0 : word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) prev_q <= rotated;
  end

  // The fill side keeps a copy of its slot, so that the lane rotation takes
  // its amount from a register and not through the slot pointer. The copy
  // loads when the slot is allocated or when the fill moves on to it.
  assign fill_ptr_next = fill_done ? !fill_ptr_q : fill_ptr_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i && alloc_ptr_q == fill_ptr_next) fill_q <= alloc_slot;
    else if (fill_done) fill_q <= slot_q[!fill_ptr_q];
  end

  // Chunk index and words missing before an early start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_index_q <= '0;
      missing_q     <= '0;
    end else if (alloc_i && alloc_ptr_q == fill_ptr_next) begin
      chunk_index_q <= (ChunkBits + 1)'(alloc_slot.base >> WordShift);
      missing_q     <= alloc_slot.threshold;
    end else if (fill_done) begin
      chunk_index_q <= (ChunkBits + 1)'(slot_q[!fill_ptr_q].base >> WordShift);
      missing_q     <= slot_q[!fill_ptr_q].threshold;
    end else if (take) begin
      chunk_index_q <= chunk_index_q + 1'b1;
      if (missing_q != '0) missing_q <= missing_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Chunk store
  // --------------------------------------------------------------------------

  logic                 ram_re;
  logic   [RowBits-1:0] ram_raddr;
  chunk_t               ram_rdata;

  wn_ram_1r1w #(
      .Depth(NumSlots * Chunks),
      .Width($bits(chunk_t))
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(chunk_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // W beats
  // --------------------------------------------------------------------------

  // A beat is read from the store, rotated onto its lanes and queued for W.
  // The queue holds two beats and a read is issued only when it will have
  // room, so W leaves from registers and the store read waits on WREADY
  // alone.
  typedef struct packed {
    logic                 last;
    logic [WordBytes-1:0] strb;
    logic [WordBits-1:0]  data;
  } w_beat_t;

  // The draining side needs only the burst of its slot
  /* verilator lint_off UNUSEDSIGNAL */
  slot_geom_t                 drain;
  logic                       drain_ptr_next;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_pos_t                  beat_q;
  logic       [          7:0] beats_left_q;
  logic                       active_q;
  logic                       read_q;
  logic                       last_pending_q;
  logic       [ LaneBits-1:0] read_rot_q;
  logic       [WordBytes-1:0] read_mask_q;
  logic                       read_last_q;
  logic                       forward_q;
  chunk_t                     forward_word_q;
  beat_pos_t                  beat;
  logic       [          7:0] beats_left;
  logic                       slot_ready;
  logic                       start;
  logic                       issue;
  logic                       direct;
  logic                       w_fire;
  logic       [          2:0] size;
  logic       [ LaneBits-1:0] lane_low;
  logic       [ LaneBits-1:0] lane_base;
  logic       [ LaneBits-1:0] lane_high;
  logic       [WordBytes-1:0] lane_mask;
  logic       [  OffBits-1:0] store_offset;
  logic       [ChunkBits-1:0] chunk;
  logic                       chunk_held;
  logic                       chunk_arriving;
  logic                       fixed;
  chunk_t                     read_word;
  w_beat_t                    w_beat;
  w_beat_t                    w_in;
  w_beat_t                    w_head;
  logic                       w_room;
  logic       [          1:0] w_count;

  // The draining side keeps a copy of its slot in the same way as the fill
  // side, so that the start and store read decisions do not pass through
  // the slot pointer.
  assign drain_ptr_next = drain_done ? !drain_ptr_q : drain_ptr_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i && alloc_ptr_q == drain_ptr_next) drain <= alloc_slot;
    else if (drain_done) drain <= slot_q[!drain_ptr_q];
  end

  assign size = drain.geom.size;
  assign fixed = (drain.geom.burst == WnBurstFixed);
  assign w_fire = w_valid_o && w_ready_i;

  // A slot that is not yet full is the one being filled
  assign slot_ready = full_q[drain_ptr_q] ||
      (drain.early && (missing_q == '0 || (missing_q == 6'd1 && take)));
  assign start = !active_q && slot_ready && aw_sent_q[drain_ptr_q] && !last_pending_q;

  // The first beat issues in the cycle that starts the burst
  assign beat = active_q ? beat_q : first_beat(drain.geom);
  assign beats_left = active_q ? beats_left_q : drain.geom.beats;

  // Lanes of this beat, and where its bytes sit in the store
  assign lane_low = LaneBits'(fixed ? drain.geom.start : beat.addr);
  assign lane_base = lane_low & ~LaneBits'((9'd1 << size) - 9'd1);
  assign lane_high = lane_base + LaneBits'((9'd1 << size) - 9'd1);
  assign lane_mask = lane_range(lane_low, lane_high);
  assign store_offset = fixed ? beat.pos : OffBits'(beat.addr);
  assign chunk = ChunkBits'(store_offset >> WordShift);

  // A burst that starts early reads its chunks in fill order. A chunk
  // written in this cycle is taken from the write port, because the store
  // returns it only from the next cycle.
  assign chunk_held = full_q[drain_ptr_q] || ((ChunkBits + 1)'(chunk) < chunk_index);
  assign chunk_arriving = !full_q[drain_ptr_q] && ((ChunkBits + 1)'(chunk) == chunk_index) &&
      ram_we;
  assign issue = (active_q || start) && (chunk_held || chunk_arriving) &&
      ((w_count + 2'(read_q) != 2'd2) || w_fire);

  // The last beat of a burst goes straight to the W queue when it arrives
  // and no read is in flight. Earlier arriving beats keep the read stage, so
  // that the beats after them follow without a gap.
  assign direct = issue && chunk_arriving && (beats_left == '0) && !read_q && w_room;

  assign ram_re = issue && !chunk_arriving;
  assign ram_raddr = {drain_ptr_q, chunk};
  assign drain_done = w_fire && w_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      beat_q         <= '0;
      beats_left_q   <= '0;
      read_q         <= 1'b0;
      forward_q      <= 1'b0;
      last_pending_q <= 1'b0;
    end else begin
      if (issue) begin
        active_q     <= (beats_left != '0);
        beat_q       <= next_beat(drain.geom, beat);
        beats_left_q <= beats_left - 1'b1;
      end else if (start) begin
        active_q     <= 1'b1;
        beat_q       <= beat;
        beats_left_q <= beats_left;
      end
      read_q    <= issue && !direct;
      forward_q <= issue && chunk_arriving && !direct;
      if (drain_done) last_pending_q <= 1'b0;
      if (issue && beats_left == '0) last_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_rot_q  <= fixed ? (lane_base - LaneBits'(beat.pos)) : '0;
      read_mask_q <= lane_mask;
      read_last_q <= (beats_left == '0);
    end
    if (issue && chunk_arriving) forward_word_q <= chunk_wdata;
  end

  assign read_word = rotate_up(forward_q ? forward_word_q : ram_rdata, read_rot_q);
  assign w_beat    = '{last: read_last_q, strb: read_word.be & read_mask_q, data: read_word.data};

  // Only an INCR beat arrives, so the direct beat needs no rotation
  always_comb begin
    w_in = w_beat;
    if (direct) w_in = '{last: 1'b1, strb: chunk_wdata.be & lane_mask, data: chunk_wdata.data};
  end

  wn_fifo #(
      .Depth (2),
      .data_t(w_beat_t)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_q || direct),
      .in_ready_o (w_room),
      .in_data_i  (w_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_head),
      .count_o    (w_count)
  );

  assign w_data_o = w_head.data;
  assign w_strb_o = w_head.strb;
  assign w_last_o = w_head.last;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!alloc_i || slot_free_o) &&
                   (!take || last_i == (word_q + 1'b1 == fill_q.words)) &&
                   (!(take || extra_q) || fill_q == slot_q[fill_ptr_q]) &&
                   (used_q == '0 || (chunk_index_q == fill_first + (ChunkBits + 1)'(word_q) &&
                                     (missing_q == '0) == (word_q >= fill_q.threshold) &&
                                     drain == slot_q[drain_ptr_q])));

  a_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!read_q || w_room) &&
                   (!aw_done_i || (used_q != '0 && !aw_sent_q[aw_ptr_q])) &&
                   (!(aw_sent_q[drain_ptr_q] && !full_q[drain_ptr_q]) ||
                    fill_ptr_q == drain_ptr_q) &&
                   (!(issue && !full_q[drain_ptr_q]) || drain.early) &&
                   (!direct || (w_room && !read_q)));

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_strb_o
  ));
`endif

endmodule
