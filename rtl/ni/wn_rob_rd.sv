// ============================================================================
// wn_rob_rd.sv : read slots, response data storage and R beats
// ============================================================================

module wn_rob_rd
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    parameter  int unsigned IdBits   = 6,
    localparam int unsigned DataBits = Cfg.axi_data_width
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        alloc_valid_i,
    output logic                        alloc_ready_o,
    output logic       [WnSlotBits-1:0] alloc_slot_o,
    input  logic       [    IdBits-1:0] alloc_id_i,
    // Ack count fields of the shared descriptor are not used by reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  rob_alloc_t                  alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [    IdBits-1:0] query_id_i,
    input  rob_place_t                  query_place_i,
    output logic                        hazard_o,
    input  logic                        hdr_valid_i,
    output logic                        hdr_ready_o,
    input  logic       [WnSlotBits-1:0] hdr_slot_i,
    input  wn_resp_e                    hdr_resp_i,
    input  logic       [ WnLenBits-1:0] hdr_len_i,
    output logic       [    IdBits-1:0] hdr_id_o,
    output rob_place_t                  hdr_place_o,
    output logic       [           7:0] hdr_offset_o,
    input  logic                        data_valid_i,
    output logic                        data_ready_o,
    input  logic       [  DataBits-1:0] data_i,
    input  logic                        data_last_i,
    output logic                        r_valid_o,
    input  logic                        r_ready_i,
    output logic       [    IdBits-1:0] r_id_o,
    output logic       [  DataBits-1:0] r_data_o,
    output wn_resp_e                    r_resp_o,
    output logic                        r_last_o,
    output logic                        cut_o
);

  localparam int unsigned WordBytes = DataBits / 8;
  localparam int unsigned LaneBits = $clog2(WordBytes);
  localparam int unsigned FlitBytes = Cfg.flit_width / 8;
  localparam int unsigned FlitLaneBits = $clog2(FlitBytes);
  localparam int unsigned SlotWords = WnPktBytes / WordBytes;
  localparam int unsigned WordBits = $clog2(SlotWords);
  localparam int unsigned RamDepth = RobSlots * SlotWords;
  localparam int unsigned RamAddrBits = WnSlotBits + WordBits;
  localparam int unsigned CountBits = WordBits + 1;
  localparam int unsigned RDepth = 4;

  function automatic logic [DataBits-1:0] rotate_lanes(input logic [DataBits-1:0] word,
                                                       input logic [LaneBits-1:0] lanes);
    return DataBits'(({word, word} << (32'(lanes) * 8)) >> DataBits);
  endfunction

  // --------------------------------------------------------------------------
  // Slot lists
  // --------------------------------------------------------------------------

  logic       [  RobSlots-1:0]                 valid;
  logic       [  RobSlots-1:0]                 head;
  logic       [  RobSlots-1:0]                 tail;
  logic       [  RobSlots-1:0][    IdBits-1:0] slot_id;
  rob_place_t [  RobSlots-1:0]                 slot_place;
  logic       [  RobSlots-1:0][WnSlotBits-1:0] slot_next;
  logic                                        alloc_fire;
  logic                                        retire;
  logic       [WnSlotBits-1:0]                 retire_slot;
  logic       [  RobSlots-1:0]                 done_q;

  assign alloc_fire = alloc_valid_i && alloc_ready_o;

  wn_rob_list #(
      .IdBits(IdBits)
  ) u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_ready_o (alloc_ready_o),
      .alloc_slot_o  (alloc_slot_o),
      .alloc_id_i    (alloc_id_i),
      .alloc_place_i (alloc_i.place),
      .alloc_local_i (alloc_i.local_resp),
      .retire_valid_i(retire),
      .retire_slot_i (retire_slot),
      .done_i        (done_q),
      .query_id_i    (query_id_i),
      .query_place_i (query_place_i),
      .hazard_o      (hazard_o),
      .valid_o       (valid),
      .head_o        (head),
      .id_o          (slot_id),
      .place_o       (slot_place),
      .next_o        (slot_next),
      .tail_o        (tail)
  );

  // --------------------------------------------------------------------------
  // Slot descriptors
  // --------------------------------------------------------------------------

  logic      [RobSlots-1:0][            7:0] offset_q;
  logic      [RobSlots-1:0][            2:0] size_q;
  logic      [RobSlots-1:0][RobBeatBits-1:0] beats_q;
  wn_burst_e [RobSlots-1:0]                  burst_q;
  logic      [RobSlots-1:0]                  last_q;
  logic      [RobSlots-1:0]                  local_q;
  wn_resp_e  [RobSlots-1:0]                  status_q;
  logic      [RobSlots-1:0]                  complete_q;

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      offset_q[alloc_slot_o] <= alloc_i.offset;
      size_q[alloc_slot_o]   <= alloc_i.size;
      beats_q[alloc_slot_o]  <= alloc_i.beats;
      burst_q[alloc_slot_o]  <= alloc_i.burst;
      last_q[alloc_slot_o]   <= alloc_i.last;
      local_q[alloc_slot_o]  <= alloc_i.local_resp;
    end
  end

  // --------------------------------------------------------------------------
  // Response header
  // --------------------------------------------------------------------------

  logic                 hdr_fire;
  logic                 hdr_data;
  logic [          7:0] hdr_window;
  logic [          7:0] hdr_low;
  logic [          7:0] hdr_base;
  logic [ LaneBits-1:0] hdr_shift;
  logic [          8:0] hdr_bytes;
  logic [CountBits-1:0] hdr_words;
  logic [CountBits-1:0] hdr_block_words;

  typedef struct packed {
    logic                  extra;
    logic [WnSlotBits-1:0] slot;
    logic [CountBits-1:0]  word;
    logic [CountBits-1:0]  left;
    logic [LaneBits-1:0]   shift;
  } context_t;

  context_t                hdr_context;
  context_t                ctx_q;
  context_t                pending_q;
  logic                    ctx_active_q;
  logic                    ctx_flush_q;
  logic                    pending_valid_q;
  logic     [DataBits-1:0] carry_q;
  logic                    ctx_done;

  // One packet can wait behind the one whose words are being stored, so a
  // header (and the acks behind it) is taken while data is still arriving.
  assign hdr_ready_o  = !pending_valid_q;
  assign hdr_fire     = hdr_valid_i && hdr_ready_o;
  assign hdr_id_o     = slot_id[hdr_slot_i];
  assign hdr_place_o  = slot_place[hdr_slot_i];
  assign hdr_offset_o = offset_q[hdr_slot_i];

  // The payload starts at the flit that holds the packet's lowest byte (the
  // window start of a WRAP sent whole). When a word is wider than a flit the
  // payload is shifted against the word grid, so each incoming word is split
  // over two stored words and a last partial word may have to be flushed.
  always_comb begin
    hdr_window = 8'((({1'b0, beats_q[hdr_slot_i]} + 9'd1) << size_q[hdr_slot_i]) - 9'd1);
    hdr_low    = (burst_q[hdr_slot_i] == WnBurstWrap) ?
        (offset_q[hdr_slot_i] & ~hdr_window) : offset_q[hdr_slot_i];
    hdr_base = (burst_q[hdr_slot_i] == WnBurstFixed) ? 8'd0 : (hdr_low & ~8'(FlitBytes - 1));
    hdr_shift = hdr_base[LaneBits-1:0];
    hdr_bytes = 9'(hdr_len_i - 1'b1) << FlitLaneBits;
    hdr_words = CountBits'((10'(hdr_bytes) + 10'(WordBytes - 1)) >> LaneBits);
    hdr_block_words = CountBits'((10'(hdr_shift) + 10'(hdr_bytes) + 10'(WordBytes - 1))
                                 >> LaneBits);
  end

  assign hdr_data = (resp_clean(hdr_resp_i) == WnRespOkay) && (hdr_len_i > WnLenBits'(1));

  assign hdr_context = '{
          extra: (hdr_block_words != hdr_words),
          slot: hdr_slot_i,
          word: CountBits'(hdr_base >> LaneBits),
          left: hdr_words,
          shift: hdr_shift
      };

  // --------------------------------------------------------------------------
  // Response data into the slot storage
  // --------------------------------------------------------------------------

  logic                   data_fire;
  logic [   DataBits-1:0] data_rotated;
  logic [   DataBits-1:0] data_merged;
  logic [  WordBytes-1:0] low_lanes;
  logic                   ram_we;
  logic [RamAddrBits-1:0] ram_waddr;
  logic [   DataBits-1:0] ram_wdata;

  assign data_ready_o = ctx_active_q && !ctx_flush_q;
  assign data_fire    = data_valid_i && data_ready_o;
  assign data_rotated = rotate_lanes(data_i, ctx_q.shift);

  always_comb begin
    for (int lane = 0; lane < WordBytes; lane++) begin
      low_lanes[lane]        = (LaneBits'(lane) < ctx_q.shift);
      data_merged[lane*8+:8] = low_lanes[lane] ? carry_q[lane*8+:8] : data_rotated[lane*8+:8];
    end
  end

  assign ram_we    = data_fire || ctx_flush_q;
  assign ram_waddr = {ctx_q.slot, ctx_q.word[WordBits-1:0]};
  assign ram_wdata = ctx_flush_q ? carry_q : data_merged;
  assign ctx_done  = ctx_flush_q || (data_fire && ctx_q.left == CountBits'(1) && !ctx_q.extra);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_active_q    <= 1'b0;
      ctx_flush_q     <= 1'b0;
      pending_valid_q <= 1'b0;
      ctx_q           <= '0;
      pending_q       <= '0;
    end else begin
      if (ctx_done) begin
        ctx_active_q    <= pending_valid_q;
        ctx_flush_q     <= 1'b0;
        ctx_q           <= pending_q;
        pending_valid_q <= 1'b0;
      end else if (data_fire) begin
        ctx_q.word <= ctx_q.word + 1'b1;
        ctx_q.left <= ctx_q.left - 1'b1;
        if (ctx_q.left == CountBits'(1)) ctx_flush_q <= 1'b1;
      end

      if (hdr_fire && hdr_data) begin
        if (!ctx_active_q || ctx_done) begin
          ctx_active_q <= 1'b1;
          ctx_q        <= hdr_context;
        end else begin
          pending_valid_q <= 1'b1;
          pending_q       <= hdr_context;
        end
      end

      if (flush_i) begin
        ctx_active_q    <= 1'b0;
        ctx_flush_q     <= 1'b0;
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_fire) carry_q <= data_rotated;
  end

  // --------------------------------------------------------------------------
  // Slot status
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q   <= {RobSlots{WnRespOkay}};
      done_q     <= '0;
      complete_q <= '0;
    end else begin
      if (retire) begin
        done_q[retire_slot]     <= 1'b0;
        complete_q[retire_slot] <= 1'b0;
      end

      if (ctx_done) complete_q[ctx_q.slot] <= 1'b1;

      // Packets that the network still owes end with SLVERR and no data
      for (int s = 0; s < RobSlots; s++) begin
        if (flush_i && valid[s] && !complete_q[s]) begin
          status_q[s]   <= WnRespSlverr;
          done_q[s]     <= 1'b1;
          complete_q[s] <= 1'b1;
        end
      end

      if (hdr_fire) begin
        status_q[hdr_slot_i] <= resp_clean(hdr_resp_i);
        done_q[hdr_slot_i]   <= 1'b1;
        if (!hdr_data) complete_q[hdr_slot_i] <= 1'b1;
      end

      if (alloc_fire) begin
        status_q[alloc_slot_o]   <= alloc_i.local_resp ? alloc_i.status : WnRespOkay;
        done_q[alloc_slot_o]     <= 1'b0;
        complete_q[alloc_slot_o] <= alloc_i.local_resp;
      end
    end
  end

  assign cut_o = flush_i && |(valid & ~complete_q);

  // --------------------------------------------------------------------------
  // Next slot
  // --------------------------------------------------------------------------

  // The next slot and its descriptor are registered a cycle ahead, so the
  // slot arbiter never shares a cycle with the beat counters
  typedef struct packed {
    logic [IdBits-1:0]      id;
    logic [7:0]             offset;
    logic [2:0]             size;
    logic [RobBeatBits-1:0] beats;
    wn_burst_e              burst;
    logic                   last;
    logic                   zero;
    wn_resp_e               resp;
  } desc_t;

  desc_t [  RobSlots-1:0] slot_desc;
  desc_t                  pick;
  logic                   pick_valid;
  logic  [  RobSlots-1:0] pick_hot;
  logic  [WnSlotBits-1:0] pick_slot;
  logic  [  RobSlots-1:0] stream_hot_q;
  logic                   load;
  logic                   issue;
  logic                   issue_last;
  logic                   credit;

  always_comb begin
    for (int s = 0; s < RobSlots; s++) begin
      slot_desc[s] = '{
          id: slot_id[s],
          offset: offset_q[s],
          size: size_q[s],
          beats: beats_q[s],
          burst: burst_q[s],
          last: last_q[s],
          zero: local_q[s] || (status_q[s] != WnRespOkay),
          resp: status_q[s]
      };
    end
  end

  wn_rob_pick #(
      .desc_t(desc_t)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid),
      .head_i      (head),
      .tail_i      (tail),
      .complete_i  (complete_q),
      .next_i      (slot_next),
      .desc_i      (slot_desc),
      .stream_hot_i(stream_hot_q),
      .take_i      (load),
      .pick_valid_o(pick_valid),
      .pick_hot_o  (pick_hot),
      .pick_slot_o (pick_slot),
      .pick_o      (pick)
  );

  // --------------------------------------------------------------------------
  // Beat streamer
  // --------------------------------------------------------------------------

  logic                       stream_active_q;
  logic     [ WnSlotBits-1:0] stream_slot_q;
  logic     [RobBeatBits-1:0] stream_beat_q;
  logic     [RobBeatBits-1:0] stream_beats_q;
  logic     [            7:0] stream_addr_q;
  logic     [            7:0] stream_pos_q;
  logic     [            7:0] stream_step_q;
  logic     [            7:0] stream_wrap_q;
  logic                       stream_fixed_q;
  logic     [   LaneBits-1:0] stream_lane_q;
  logic                       stream_last_q;
  logic                       stream_zero_q;
  wn_resp_e                   stream_resp_q;
  logic     [     IdBits-1:0] stream_id_q;

  logic     [            7:0] load_step;
  logic     [            7:0] load_window;
  logic     [            7:0] next_addr;

  logic                       pipe_valid_q;
  logic                       pipe_zero_q;
  logic     [   LaneBits-1:0] pipe_lanes_q;

  typedef struct packed {
    logic [IdBits-1:0]   id;
    logic [DataBits-1:0] data;
    wn_resp_e            resp;
    logic                last;
  } r_beat_t;

  logic     [          IdBits-1:0] pipe_id_q;
  wn_resp_e                        pipe_resp_q;
  logic                            pipe_last_q;
  r_beat_t                         push_beat;
  r_beat_t                         out_beat;
  logic                            fifo_ready;
  logic     [$clog2(RDepth+1)-1:0] fifo_count;
  logic     [        DataBits-1:0] ram_rdata;

  // Room for the beat in flight from the RAM and the one being issued
  assign credit = (32'(fifo_count) + 32'(pipe_valid_q)) < RDepth;
  assign issue = stream_active_q && credit;
  assign issue_last = issue && (stream_beat_q == stream_beats_q);
  assign load = pick_valid && (!stream_active_q || issue_last);
  assign retire = issue_last;
  assign retire_slot = stream_slot_q;

  assign load_step = 8'((9'd1 << pick.size) - 9'd1);
  assign load_window = 8'((({1'b0, pick.beats} + 9'd1) << pick.size) - 9'd1);

  // INCR steps through the block; a WRAP sent whole wraps in its window
  assign next_addr = (stream_addr_q & ~stream_wrap_q) | (((stream_addr_q | stream_step_q) + 8'd1) & stream_wrap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_hot_q    <= '0;
      stream_slot_q   <= '0;
      stream_beat_q   <= '0;
    end else if (load) begin
      stream_active_q <= 1'b1;
      stream_hot_q    <= pick_hot;
      stream_slot_q   <= pick_slot;
      stream_beat_q   <= '0;
    end else if (issue_last) begin
      stream_active_q <= 1'b0;
      stream_hot_q    <= '0;
    end else if (issue) begin
      stream_beat_q <= stream_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      stream_beats_q <= pick.beats;
      stream_addr_q  <= pick.offset;
      stream_pos_q   <= '0;
      stream_step_q  <= load_step;
      stream_wrap_q  <= (pick.burst == WnBurstWrap) ? load_window : 8'hff;
      stream_fixed_q <= (pick.burst == WnBurstFixed);
      stream_lane_q  <= LaneBits'(pick.offset & ~load_step);
      stream_last_q  <= pick.last;
      stream_zero_q  <= pick.zero;
      stream_resp_q  <= pick.resp;
      stream_id_q    <= pick.id;
    end else if (issue) begin
      stream_addr_q <= next_addr;
      stream_pos_q  <= stream_pos_q + stream_step_q + 8'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  logic                   ram_re;
  logic [RamAddrBits-1:0] ram_raddr;
  logic [   WordBits-1:0] read_word;

  assign read_word = stream_fixed_q ? WordBits'(stream_pos_q >> LaneBits) :
      WordBits'(stream_addr_q >> LaneBits);
  assign ram_re = issue && !stream_zero_q;
  assign ram_raddr = {stream_slot_q, read_word};

  wn_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DataBits)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // R beat assembly
  // --------------------------------------------------------------------------

  // A FIXED payload packs its beats one after another, so each beat is moved
  // back to the byte lanes of its address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pipe_valid_q <= 1'b0;
    else pipe_valid_q <= issue;
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      pipe_zero_q  <= stream_zero_q;
      pipe_lanes_q <= stream_fixed_q ? (stream_lane_q - LaneBits'(stream_pos_q)) : '0;
      pipe_id_q    <= stream_id_q;
      pipe_resp_q  <= stream_resp_q;
      pipe_last_q  <= stream_last_q && (stream_beat_q == stream_beats_q);
    end
  end

  assign push_beat.id   = pipe_id_q;
  assign push_beat.data = pipe_zero_q ? '0 : rotate_lanes(ram_rdata, pipe_lanes_q);
  assign push_beat.resp = pipe_resp_q;
  assign push_beat.last = pipe_last_q;

  wn_fifo #(
      .Depth (RDepth),
      .data_t(r_beat_t)
  ) u_r_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pipe_valid_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_beat),
      .out_valid_o(r_valid_o),
      .out_ready_i(r_ready_i),
      .out_data_o (out_beat),
      .count_o    (fifo_count)
  );

  assign r_id_o   = out_beat.id;
  assign r_data_o = out_beat.data;
  assign r_resp_o = out_beat.resp;
  assign r_last_o = out_beat.last;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic hdr_okay;

  assign hdr_okay = resp_clean(hdr_resp_i) == WnRespOkay;

  a_hdr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !hdr_fire || (valid[hdr_slot_i] && !done_q[hdr_slot_i] && !local_q[hdr_slot_i] &&
                                 (!hdr_okay || hdr_len_i > WnLenBits'(1)) &&
                                 (!hdr_data || 32'(hdr_base >> LaneBits) +
                                  32'(hdr_block_words) <= SlotWords)));

  a_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!data_fire || data_last_i == (ctx_q.left == CountBits'(1))) &&
                   (!pipe_valid_q || fifo_ready) &&
                   (!stream_active_q || (valid[stream_slot_q] && head[stream_slot_q] &&
                                         complete_q[stream_slot_q])) &&
                   (!r_valid_o || r_resp_o != WnRespExokay));

  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      out_beat
  ));
`endif

endmodule
