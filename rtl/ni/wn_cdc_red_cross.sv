// ============================================================================
// wn_cdc_red_cross.sv : reduction counts, state and faults to the tile clock
// ============================================================================

module wn_cdc_red_cross
  import wn_pkg::*;
#(
    parameter bit Sync = 1'b0
) (
    input  logic                                              clk_noc_i,
    input  logic                                              rst_noc_ni,
    input  logic                                              link_noc_ni,
    input  logic                                              clk_tile_i,
    input  logic                                              link_tile_ni,
    input  logic          [WnRedGroups-1:0][  WnRedGenBits:0] state_i,
    input  logic          [WnRedGroups-1:0][WnRedSeqBits-1:0] seq_i,
    input  logic          [WnRedGroups-1:0][WnRedSeqBits-1:0] done_i,
    input  logic          [           15:0]                   drops_i,
    input  wn_red_event_t                                     event_a_i,
    input  wn_red_event_t                                     event_b_i,
    output logic          [WnRedGroups-1:0][  WnRedGenBits:0] state_o,
    output logic          [WnRedGroups-1:0][WnRedSeqBits-1:0] seq_o,
    output logic          [WnRedGroups-1:0][WnRedSeqBits-1:0] done_o,
    output logic          [           15:0]                   drops_o,
    output wn_red_event_t                                     event_o
);

  localparam int unsigned G = WnRedGroups;
  localparam int unsigned SeqBits = WnRedSeqBits;
  localparam int unsigned StateBits = WnRedGenBits + 1;

  // Merge of two faults of one cycle: the first's fields, both kinds
  function automatic wn_red_event_t merge(input wn_red_event_t first, input wn_red_event_t next);
    wn_red_event_t out;
    out = first.valid ? first : next;
    if (first.valid && next.valid) out.kind = first.kind | next.kind;
    return out;
  endfunction

  function automatic logic [SeqBits-1:0] step8(input logic [SeqBits-1:0] cur,
                                               input logic [SeqBits-1:0] target);
    logic [SeqBits-1:0] diff;
    diff = target - cur;
    if (diff == '0) return cur;
    return diff[SeqBits-1] ? cur - 1'b1 : cur + 1'b1;
  endfunction

  function automatic logic [15:0] step16(input logic [15:0] cur, input logic [15:0] target);
    logic [15:0] diff;
    diff = target - cur;
    if (diff == '0) return cur;
    return diff[15] ? cur - 1'b1 : cur + 1'b1;
  endfunction

  function automatic logic [SeqBits-1:0] gray8(input logic [SeqBits-1:0] code);
    logic [SeqBits-1:0] value;
    value[SeqBits-1] = code[SeqBits-1];
    for (int b = SeqBits - 2; b >= 0; b--) value[b] = value[b+1] ^ code[b];
    return value;
  endfunction

  function automatic logic [15:0] gray16(input logic [15:0] code);
    logic [15:0] value;
    value[15] = code[15];
    for (int b = 14; b >= 0; b--) value[b] = value[b+1] ^ code[b];
    return value;
  endfunction

  wn_red_event_t in_event;

  assign in_event = merge(event_a_i, event_b_i);

  if (Sync) begin : g_sync

    // One clock: the counts are read as they are, the faults pass registered
    wn_red_event_t event_q;

    always_ff @(posedge clk_noc_i or negedge link_noc_ni) begin
      if (!link_noc_ni) event_q <= '0;
      else event_q <= in_event;
    end

    assign state_o = state_i;
    assign seq_o   = seq_i;
    assign done_o  = done_i;
    assign drops_o = drops_i;
    assign event_o = event_q;

    // The tile link reset equals the network one with a single clock
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = clk_tile_i ^ link_tile_ni ^ rst_noc_ni;
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_async

    // ------------------------------------------------------------------------
    // Counts in Gray code
    // ------------------------------------------------------------------------

    // Each count crosses from a follower register that steps by one per
    // network cycle towards it, so the code changes by one bit per cycle even
    // when an abort moves the count further. A group's state is reported only
    // once its counts have been followed. Both sides are reset by the network
    // reset alone, because a tile reset leaves the engine and its counts
    // running.

    logic [G-1:0][  SeqBits-1:0] seq_f_q;
    logic [G-1:0][  SeqBits-1:0] done_f_q;
    logic [G-1:0][  SeqBits-1:0] seq_gray_q;
    logic [G-1:0][  SeqBits-1:0] done_gray_q;
    logic [G-1:0][StateBits-1:0] state_q;
    logic [ 15:0]                drops_f_q;
    logic [ 15:0]                drops_gray_q;

    always_ff @(posedge clk_noc_i or negedge rst_noc_ni) begin
      if (!rst_noc_ni) begin
        seq_f_q      <= '0;
        done_f_q     <= '0;
        seq_gray_q   <= '0;
        done_gray_q  <= '0;
        state_q      <= '0;
        drops_f_q    <= '0;
        drops_gray_q <= '0;
      end else begin
        for (int g = 0; g < G; g++) begin
          logic [SeqBits-1:0] seq_d;
          logic [SeqBits-1:0] done_d;
          seq_d  = step8(seq_f_q[g], seq_i[g]);
          done_d = step8(done_f_q[g], done_i[g]);
          seq_f_q[g]     <= seq_d;
          done_f_q[g]    <= done_d;
          seq_gray_q[g]  <= seq_d ^ (seq_d >> 1);
          done_gray_q[g] <= done_d ^ (done_d >> 1);
          if (seq_f_q[g] == seq_i[g] && done_f_q[g] == done_i[g]) state_q[g] <= state_i[g];
        end
        drops_f_q    <= step16(drops_f_q, drops_i);
        drops_gray_q <= step16(drops_f_q, drops_i) ^ (step16(drops_f_q, drops_i) >> 1);
      end
    end

    logic [G-1:0][SeqBits-1:0] seq_gray_tile;
    logic [G-1:0][SeqBits-1:0] done_gray_tile;
    logic [ 15:0]              drops_gray_tile;
    logic                      noc_tile_n;

    // Network reset in the tile clock
    wn_sync #(
        .Width (1),
        .Stages(2)
    ) u_noc_reset_sync (
        .clk_i (clk_tile_i),
        .rst_ni(rst_noc_ni),
        .d_i   (1'b1),
        .q_o   (noc_tile_n)
    );

    wn_sync #(
        .Width (G * (2 * SeqBits + StateBits) + 16),
        .Stages(2)
    ) u_count_sync (
        .clk_i (clk_tile_i),
        .rst_ni(noc_tile_n),
        .d_i   ({state_q, seq_gray_q, done_gray_q, drops_gray_q}),
        .q_o   ({state_o, seq_gray_tile, done_gray_tile, drops_gray_tile})
    );

    always_comb begin
      for (int g = 0; g < G; g++) begin
        seq_o[g]  = gray8(seq_gray_tile[g]);
        done_o[g] = gray8(done_gray_tile[g]);
      end
    end

    assign drops_o = gray16(drops_gray_tile);

    // ------------------------------------------------------------------------
    // Faults, one at a time
    // ------------------------------------------------------------------------

    wn_red_event_t send_q;
    wn_red_event_t pend_q;
    logic          req_q;
    logic          ack_noc;
    logic          busy;

    assign busy = (req_q != ack_noc);

    always_ff @(posedge clk_noc_i or negedge rst_noc_ni) begin
      if (!rst_noc_ni) begin
        send_q <= '0;
        pend_q <= '0;
        req_q  <= 1'b0;
      end else begin
        if (!busy && (pend_q.valid || in_event.valid)) begin
          send_q <= merge(pend_q, in_event);
          pend_q <= '0;
          req_q  <= !req_q;
        end else if (in_event.valid) begin
          pend_q <= merge(pend_q, in_event);
        end
      end
    end

    logic          req_tile;
    logic          req_live;
    logic          ack_live_q;
    logic          ack_q;
    wn_red_event_t event_q;

    // The toggle of the network side survives a tile reset. A constant one
    // travels beside it, so the first toggle value to emerge after the tile
    // reset is taken as already seen rather than as an event.
    wn_sync #(
        .Width (2),
        .Stages(2)
    ) u_req_sync (
        .clk_i (clk_tile_i),
        .rst_ni(link_tile_ni),
        .d_i   ({1'b1, req_q}),
        .q_o   ({req_live, req_tile})
    );

    // The fields are stable from the toggle until the acknowledge returns
    always_ff @(posedge clk_tile_i or negedge link_tile_ni) begin
      if (!link_tile_ni) begin
        ack_live_q <= 1'b0;
        ack_q      <= 1'b0;
        event_q    <= '0;
      end else begin
        ack_live_q <= req_live;
        ack_q      <= req_tile;
        event_q    <= '0;
        if (ack_live_q && req_tile != ack_q) begin
          event_q       <= send_q;
          event_q.valid <= 1'b1;
        end
      end
    end

    wn_sync #(
        .Width (1),
        .Stages(2)
    ) u_ack_sync (
        .clk_i (clk_noc_i),
        .rst_ni(rst_noc_ni),
        .d_i   (ack_q),
        .q_o   (ack_noc)
    );

    assign event_o = event_q;

    // The network side runs through a tile reset
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = link_noc_ni;
    /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
    // Handshake stability: the fields do not move while a fault is in flight
    a_send_hold :
    assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni) busy |=> $stable(send_q));

`endif

  end

endmodule
