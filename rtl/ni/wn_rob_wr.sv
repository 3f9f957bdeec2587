// ============================================================================
// wn_rob_wr.sv : write slots, ack counting and B responses
// ============================================================================

module wn_rob_wr
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter int unsigned IdBits = 6
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        alloc_valid_i,
    output logic                        alloc_ready_o,
    output logic       [WnSlotBits-1:0] alloc_slot_o,
    input  logic       [    IdBits-1:0] alloc_id_i,
    // Burst shape fields of the shared descriptor are used by reads only
    /* verilator lint_off UNUSEDSIGNAL */
    input  rob_alloc_t                  alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [    IdBits-1:0] query_id_i,
    input  rob_place_t                  query_place_i,
    output logic                        hazard_o,
    input  logic                        ack_valid_i,
    input  logic       [WnSlotBits-1:0] ack_slot_i,
    input  wn_resp_e                    ack_resp_i,
    output logic       [    IdBits-1:0] ack_id_o,
    output rob_place_t                  ack_place_o,
    output logic       [           7:0] ack_offset_o,
    output logic                        b_valid_o,
    input  logic                        b_ready_i,
    output logic       [    IdBits-1:0] b_id_o,
    output wn_resp_e                    b_resp_o,
    output logic                        cut_o
);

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

  logic       [  RobSlots-1:0]                 complete_q;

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
      .done_i        (complete_q),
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
  // Ack counting
  // --------------------------------------------------------------------------

  logic     [     RobSlots-1:0][WnRespCntBits-1:0] expected_q;
  logic     [     RobSlots-1:0][WnRespCntBits-1:0] count_q;
  wn_resp_e [     RobSlots-1:0]                    status_q;
  wn_resp_e [     RobSlots-1:0]                    carry_q;
  logic     [     RobSlots-1:0]                    last_q;
  logic     [     RobSlots-1:0][              7:0] offset_q;
  logic     [WnRespCntBits-1:0]                    ack_count;
  wn_resp_e                                        ack_resp;
  wn_resp_e                                        retire_resp;
  logic     [   WnSlotBits-1:0]                    retire_next;

  assign ack_count    = count_q[ack_slot_i] + 1'b1;
  assign ack_resp     = resp_clean(ack_resp_i);
  assign ack_id_o     = slot_id[ack_slot_i];
  assign ack_place_o  = slot_place[ack_slot_i];
  assign ack_offset_o = offset_q[ack_slot_i];

  // --------------------------------------------------------------------------
  // Retirement and B
  // --------------------------------------------------------------------------

  logic     [RobSlots-1:0] candidates;
  logic     [RobSlots-1:0] grant;
  logic                    b_free;
  logic                    b_valid_q;
  logic     [  IdBits-1:0] b_id_q;
  wn_resp_e                b_resp_q;

  // A packet that is not its burst's last waits for the next one's slot,
  // which takes over its status.
  assign candidates = valid & head & complete_q & (last_q | ~tail);
  assign b_free     = !b_valid_q || b_ready_i;
  assign retire     = b_free && (|candidates);

  wn_rr_arb #(
      .N(RobSlots)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .advance_i(retire),
      .gnt_o    (grant)
  );

  always_comb begin
    retire_slot = '0;
    for (int s = 0; s < RobSlots; s++) begin
      if (grant[s]) retire_slot = WnSlotBits'(s);
    end
  end

  assign retire_resp = resp_max(status_q[retire_slot], carry_q[retire_slot]);
  assign retire_next = slot_next[retire_slot];

  // Earlier packets of a burst retire without a B and hand their status on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
      count_q    <= '0;
      status_q   <= {RobSlots{WnRespOkay}};
      carry_q    <= {RobSlots{WnRespOkay}};
    end else begin
      if (retire) begin
        complete_q[retire_slot] <= 1'b0;
        if (!last_q[retire_slot] && !tail[retire_slot]) begin
          carry_q[retire_next] <= resp_max(carry_q[retire_next], retire_resp);
        end
      end

      // Packets that the network still owes end with SLVERR
      for (int s = 0; s < RobSlots; s++) begin
        if (flush_i && valid[s] && !complete_q[s]) begin
          status_q[s]   <= resp_max(status_q[s], WnRespSlverr);
          complete_q[s] <= 1'b1;
        end
      end

      if (ack_valid_i) begin
        count_q[ack_slot_i]  <= ack_count;
        status_q[ack_slot_i] <= resp_max(status_q[ack_slot_i], ack_resp);
        if (ack_count == expected_q[ack_slot_i]) complete_q[ack_slot_i] <= 1'b1;
      end

      if (alloc_fire) begin
        count_q[alloc_slot_o]    <= '0;
        status_q[alloc_slot_o]   <= alloc_i.local_resp ? alloc_i.status : WnRespOkay;
        carry_q[alloc_slot_o]    <= WnRespOkay;
        complete_q[alloc_slot_o] <= alloc_i.local_resp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      expected_q[alloc_slot_o] <= alloc_i.expected;
      last_q[alloc_slot_o]     <= alloc_i.last;
      offset_q[alloc_slot_o]   <= alloc_i.offset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= WnRespOkay;
    end else if (b_free) begin
      b_valid_q <= retire && last_q[retire_slot];
      if (retire) begin
        b_id_q   <= slot_id[retire_slot];
        b_resp_q <= retire_resp;
      end
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_id_o    = b_id_q;
  assign b_resp_o  = b_resp_q;
  assign cut_o     = flush_i && |(valid & ~complete_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A burst's packets sit next to each other in their ID list
  a_acks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!ack_valid_i || (!flush_i && valid[ack_slot_i] && !complete_q[ack_slot_i] &&
                                     ack_count <= expected_q[ack_slot_i])) &&
                   (!(alloc_fire && !alloc_i.local_resp) || alloc_i.expected != '0) &&
                   (!b_valid_o || b_resp_o != WnRespExokay) &&
                   (!(retire && !last_q[retire_slot]) || !tail[retire_slot]));

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_id_o
  ) && $stable(
      b_resp_o
  ));
`endif

endmodule
