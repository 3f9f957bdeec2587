// ============================================================================
// wn_ni_targ_rdata.sv : target port read data store and response payload
// ============================================================================

module wn_ni_targ_rdata
  import wn_pkg::*;
  import wn_ni_targ_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned WordBytes = Cfg.axi_data_width / 8,
    localparam int unsigned WordBits  = Cfg.axi_data_width,
    localparam int unsigned NumIds    = Cfg.targ_outstanding
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        setup_i,
    // Upper ID bits are unused when targ_outstanding is below 32
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [WnTargIdBits-1:0] setup_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wn_hdr_t                     setup_hdr_i,
    input  logic                        r_valid_i,
    output logic                        r_ready_o,
    input  logic     [WnTargIdBits-1:0] r_id_i,
    input  logic     [    WordBits-1:0] r_data_i,
    input  wn_resp_e                    r_resp_i,
    input  logic                        r_last_i,
    output logic                        done_valid_o,
    input  logic                        done_ready_i,
    output logic     [WnTargIdBits-1:0] done_id_o,
    output wn_resp_e                    done_resp_o,
    input  logic                        emit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [WnTargIdBits-1:0] emit_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        emit_busy_o,
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output logic     [    WordBits-1:0] out_data_o,
    output logic     [   WordBytes-1:0] out_be_o,
    output logic                        out_last_o
);

  localparam int unsigned FlitBytes = Cfg.flit_width / 8;
  localparam int unsigned FlitShift = $clog2(FlitBytes);
  localparam int unsigned WordShift = $clog2(WordBytes);
  localparam int unsigned Chunks = WnPktBytes / WordBytes;
  localparam int unsigned ChunkBits = (Chunks <= 2) ? 1 : $clog2(Chunks);
  localparam int unsigned LaneBits = (WordBytes <= 2) ? 1 : $clog2(WordBytes);
  localparam int unsigned IdBits = (NumIds <= 2) ? 1 : $clog2(NumIds);
  localparam int unsigned RowBits = IdBits + ChunkBits;

  typedef struct packed {
    logic [WordBytes-1:0] be;
    logic [WordBits-1:0]  data;
  } chunk_t;

  typedef enum logic [1:0] {
    BaseZero = 2'd0,
    BaseRam  = 2'd1,
    BaseFwd  = 2'd2
  } base_e;

  typedef struct packed {
    logic [IdBits-1:0] id;
    wn_resp_e          resp;
  } done_t;

  // --------------------------------------------------------------------------
  // Byte lanes
  // --------------------------------------------------------------------------

  function automatic chunk_t rotate_up(input chunk_t value, input logic [LaneBits-1:0] amount);
    chunk_t result;
    for (int lane = 0; lane < WordBytes; lane++) begin
      logic [LaneBits-1:0] to;
      to                   = LaneBits'(lane) + amount;
      result.be[to]        = value.be[lane];
      result.data[8*to+:8] = value.data[8*lane+:8];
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

  function automatic wn_resp_e plain(input wn_resp_e resp);
    return (resp == WnRespExokay) ? WnRespOkay : resp;
  endfunction

  // Lanes, rotation and store chunk of the next beat of a burst
  typedef struct packed {
    beat_pos_t            beat;
    logic [LaneBits-1:0]  low;
    logic [LaneBits-1:0]  high;
    logic [LaneBits-1:0]  rot;
    logic [ChunkBits-1:0] chunk;
  } beat_plan_t;

  // The plan reads only the start, size and type of a burst
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_plan_t plan_of(input burst_geom_t geom, input beat_pos_t beat);
    beat_plan_t                plan;
    logic       [LaneBits-1:0] base;
    logic       [ OffBits-1:0] offset;
    logic                      fixed;
    fixed      = (geom.burst == WnBurstFixed);
    plan.beat  = beat;
    plan.low   = LaneBits'(fixed ? geom.start : beat.addr);
    base       = plan.low & ~LaneBits'((9'd1 << geom.size) - 9'd1);
    plan.high  = base + LaneBits'((9'd1 << geom.size) - 9'd1);

    // FIXED beats are packed one after another in the payload
    plan.rot   = fixed ? (LaneBits'(beat.pos) - base) : '0;
    offset     = fixed ? beat.pos : OffBits'(beat.addr);
    plan.chunk = ChunkBits'(offset >> WordShift);
    return plan;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // R input register
  // --------------------------------------------------------------------------

  // Every beat is taken, so the register needs no skid entry and R is never
  // stalled. The plan of the beat is looked up here and registered with it,
  // so that the lane rotation takes its amount straight from a register.
  burst_geom_t [  NumIds-1:0]             geom_q;
  beat_plan_t  [  NumIds-1:0]             plan_q;
  wn_resp_e    [  NumIds-1:0]             resp_q;
  logic        [  NumIds-1:0][Chunks-1:0] touched_q;

  logic                                   in_valid_q;
  logic        [  IdBits-1:0]             in_id_q;
  logic        [WordBits-1:0]             in_data_q;
  wn_resp_e                               in_resp_q;
  logic                                   in_last_q;
  beat_plan_t                             in_plan_q;
  logic        [  IdBits-1:0]             in_id;
  logic                                   in_follows;

  logic        [  IdBits-1:0]             r_id;
  burst_geom_t                            r_geom;
  beat_plan_t                             r_plan;
  beat_plan_t                             r_plan_next;
  burst_geom_t                            setup_geom;
  logic                                   r_fire;
  logic        [ RowBits-1:0]             r_row;
  logic                                   r_first;
  wn_resp_e                               r_resp_sum;
  chunk_t                                 r_store;

  assign r_ready_o  = 1'b1;
  assign in_id      = IdBits'(r_id_i);

  // A beat that follows one of its own burst takes the plan being written
  assign in_follows = in_valid_q && (in_id_q == in_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_valid_q <= 1'b0;
    else in_valid_q <= r_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      in_id_q   <= in_id;
      in_data_q <= r_data_i;
      in_resp_q <= r_resp_i;
      in_last_q <= r_last_i;
      in_plan_q <= in_follows ? r_plan_next : plan_q[in_id];
    end
  end

  // --------------------------------------------------------------------------
  // Per-ID burst state
  // --------------------------------------------------------------------------

  assign r_fire = in_valid_q;
  assign r_id = in_id_q;
  assign r_geom = geom_q[r_id];
  assign r_plan = in_plan_q;
  assign r_plan_next = plan_of(r_geom, next_beat(r_geom, r_plan.beat));
  assign setup_geom = geom_of(setup_hdr_i);

  assign r_row = {r_id, r_plan.chunk};
  assign r_first = !touched_q[r_id][r_plan.chunk];
  assign r_store = rotate_up(
      '{be: lane_range(r_plan.low, r_plan.high), data: in_data_q}, r_plan.rot
  );
  assign r_resp_sum = resp_worse(plain(in_resp_q), resp_q[r_id]) ? plain(in_resp_q) : resp_q[r_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q <= '0;
      resp_q    <= '0;
      plan_q    <= '0;
    end else begin
      if (setup_i) begin
        touched_q[IdBits'(setup_id_i)] <= '0;
        resp_q[IdBits'(setup_id_i)]    <= WnRespOkay;
        plan_q[IdBits'(setup_id_i)]    <= plan_of(setup_geom, first_beat(setup_geom));
      end
      if (r_fire) begin
        touched_q[r_id][r_plan.chunk] <= 1'b1;
        resp_q[r_id]                  <= r_resp_sum;
        plan_q[r_id]                  <= r_plan_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_i) geom_q[IdBits'(setup_id_i)] <= setup_geom;
  end

  // --------------------------------------------------------------------------
  // Merge into the store
  // --------------------------------------------------------------------------

  // Narrow beats fill a chunk a few lanes at a time. A chunk touched before
  // is read back and merged, or taken from the merge of the previous cycle
  // when that wrote the same row, because the store cannot read a row on
  // the edge that writes it.
  logic                   r2_valid_q;
  logic     [RowBits-1:0] r2_row_q;
  chunk_t                 r2_chunk_q;
  base_e                  r2_base_q;
  logic                   r2_last_q;
  logic     [ IdBits-1:0] r2_id_q;
  wn_resp_e               r2_resp_q;
  chunk_t                 merged_q;
  chunk_t                 base;
  chunk_t                 merged;
  base_e                  r_base;
  logic                   merge_read;

  chunk_t                 ram_rdata;
  logic                   ram_re;
  logic     [RowBits-1:0] ram_raddr;

  always_comb begin
    r_base = BaseZero;
    if (!r_first) r_base = (r2_valid_q && r2_row_q == r_row) ? BaseFwd : BaseRam;
  end

  assign merge_read = r_fire && (r_base == BaseRam);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r2_last_q  <= 1'b0;
    end else begin
      r2_valid_q <= r_fire;
      r2_last_q  <= r_fire && in_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      r2_row_q   <= r_row;
      r2_chunk_q <= r_store;
      r2_base_q  <= r_base;
      r2_id_q    <= r_id;
      r2_resp_q  <= r_resp_sum;
    end
    if (r2_valid_q) merged_q <= merged;
  end

  always_comb begin
    case (r2_base_q)
      BaseRam: base = ram_rdata;
      BaseFwd: base = merged_q;
      default: base = '0;
    endcase
    for (int lane = 0; lane < WordBytes; lane++) begin
      merged.be[lane] = r2_chunk_q.be[lane] || base.be[lane];
      merged.data[8*lane+:8] = r2_chunk_q.be[lane] ? r2_chunk_q.data[8*lane+:8] :
          base.data[8*lane+:8];
    end
  end

  wn_ram_1r1w #(
      .Depth(NumIds * Chunks),
      .Width($bits(chunk_t))
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (r2_valid_q),
      .waddr_i(r2_row_q),
      .wdata_i(merged),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Completed bursts
  // --------------------------------------------------------------------------

  done_t                        done_in;
  done_t                        done_out;
  logic                         done_in_ready;
  // The ID count bounds this queue and its fill level goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [$clog2(NumIds+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_in = '{id: r2_id_q, resp: r2_resp_q};

  wn_fifo #(
      .Depth (NumIds),
      .data_t(done_t)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r2_last_q),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_out),
      .count_o    (done_count)
  );

  assign done_id_o   = WnTargIdBits'(done_out.id);
  assign done_resp_o = done_out.resp;

  // --------------------------------------------------------------------------
  // Response payload
  // --------------------------------------------------------------------------

  // Words leave in payload order, each from two neighbouring chunks when
  // words are wider than flits and the payload starts inside a word.
  burst_geom_t                emit_geom;
  logic        [ OffBits-1:0] emit_base;
  logic        [         5:0] emit_words;

  logic                       e_active_q;
  logic        [  IdBits-1:0] e_id_q;
  logic        [LaneBits-1:0] e_rot_q;
  logic        [ ChunkBits:0] e_chunk_q;
  logic        [         6:0] e_fetch_q;
  logic        [         5:0] e_words_q;
  logic                       e_inflight_q;
  logic                       e_prev_valid_q;
  chunk_t                     e_prev_q;
  logic                       e_in_range;
  logic                       e_touched;
  logic                       e_fetch;
  logic                       e_read;
  logic                       e_zero;
  logic                       e_push;
  chunk_t                     e_push_chunk;
  logic                       e_front_valid;
  logic                       e_front_ready;
  chunk_t                     e_front;
  logic        [         1:0] e_count;
  logic                       e_out_fire;
  logic                       e_prime;
  chunk_t                     e_joined;
  logic                       e_push_ready;

  assign emit_geom    = geom_q[IdBits'(emit_id_i)];
  assign emit_base    = payload_base(emit_geom, FlitBytes);
  assign emit_words   = payload_words(payload_flits(emit_geom, FlitShift), FlitShift, WordShift);

  assign e_in_range   = (e_chunk_q < (ChunkBits + 1)'(Chunks));
  assign e_touched    = e_in_range && touched_q[e_id_q][ChunkBits'(e_chunk_q)];
  assign e_fetch      = e_active_q && (e_fetch_q != '0) && (2'(e_count) + 2'(e_inflight_q) < 2'd2);
  assign e_read       = e_fetch && e_touched && !merge_read;
  assign e_zero       = e_fetch && !e_touched && !e_inflight_q;
  assign e_push       = e_inflight_q || e_zero;
  assign e_push_chunk = e_inflight_q ? ram_rdata : '0;

  assign ram_re       = merge_read || e_read;
  assign ram_raddr    = merge_read ? r_row : {e_id_q, ChunkBits'(e_chunk_q)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_active_q     <= 1'b0;
      e_id_q         <= '0;
      e_rot_q        <= '0;
      e_chunk_q      <= '0;
      e_fetch_q      <= '0;
      e_words_q      <= '0;
      e_inflight_q   <= 1'b0;
      e_prev_valid_q <= 1'b0;
    end else begin
      e_inflight_q <= e_read;
      if (emit_i) begin
        e_active_q     <= 1'b1;
        e_id_q         <= IdBits'(emit_id_i);
        e_rot_q        <= LaneBits'(emit_base);
        e_chunk_q      <= (ChunkBits + 1)'(emit_base >> WordShift);
        e_fetch_q      <= 7'(emit_words) + 7'(LaneBits'(emit_base) != '0);
        e_words_q      <= emit_words;
        e_prev_valid_q <= 1'b0;
      end else begin
        if (e_read || e_zero) begin
          e_chunk_q <= e_chunk_q + 1'b1;
          e_fetch_q <= e_fetch_q - 1'b1;
        end
        if (e_prime) e_prev_valid_q <= 1'b1;
        if (e_out_fire) begin
          e_words_q  <= e_words_q - 1'b1;
          e_active_q <= (e_words_q != 6'd1);
        end
      end
    end
  end

  wn_fifo #(
      .Depth (2),
      .data_t(chunk_t)
  ) u_chunks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (e_push),
      .in_ready_o (e_push_ready),
      .in_data_i  (e_push_chunk),
      .out_valid_o(e_front_valid),
      .out_ready_i(e_front_ready),
      .out_data_o (e_front),
      .count_o    (e_count)
  );

  always_comb begin
    for (int lane = 0; lane < WordBytes; lane++) begin
      if (LaneBits'(lane) >= e_rot_q) begin
        e_joined.be[lane]        = e_prev_q.be[lane];
        e_joined.data[8*lane+:8] = e_prev_q.data[8*lane+:8];
      end else begin
        e_joined.be[lane]        = e_front.be[lane];
        e_joined.data[8*lane+:8] = e_front.data[8*lane+:8];
      end
    end
  end

  chunk_t e_word;

  assign e_prime       = (e_rot_q != '0) && !e_prev_valid_q && e_front_valid && e_active_q;
  assign e_word        = (e_rot_q == '0) ? e_front : rotate_up(e_joined, -e_rot_q);
  assign out_valid_o   = e_active_q && e_front_valid && ((e_rot_q == '0) || e_prev_valid_q);
  assign out_data_o    = e_word.data;
  assign out_be_o      = e_word.be;
  assign out_last_o    = (e_words_q == 6'd1);
  assign e_out_fire    = out_valid_o && out_ready_i;
  assign e_front_ready = e_out_fire || e_prime;
  assign emit_busy_o   = e_active_q;

  always_ff @(posedge clk_i) begin
    if (e_front_ready) e_prev_q <= e_front;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_flow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!r_valid_i || int'(r_id_i) < NumIds) && (!r2_last_q || done_in_ready) &&
                   (!emit_i || (!e_active_q && emit_words != '0)) && (!e_push || e_push_ready));

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
