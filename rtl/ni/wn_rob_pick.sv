// ============================================================================
// wn_rob_pick.sv : next slot pick for the read beat streamer
// ============================================================================

module wn_rob_pick
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter type desc_t = logic
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic  [  RobSlots-1:0]                 valid_i,
    input  logic  [  RobSlots-1:0]                 head_i,
    input  logic  [  RobSlots-1:0]                 tail_i,
    input  logic  [  RobSlots-1:0]                 complete_i,
    input  logic  [  RobSlots-1:0][WnSlotBits-1:0] next_i,
    input  desc_t [  RobSlots-1:0]                 desc_i,
    input  logic  [  RobSlots-1:0]                 stream_hot_i,
    input  logic                                   take_i,
    output logic                                   pick_valid_o,
    output logic  [  RobSlots-1:0]                 pick_hot_o,
    output logic  [WnSlotBits-1:0]                 pick_slot_o,
    output desc_t                                  pick_o
);

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------

  // A slot can be picked once it is complete and either heads its ID or
  // follows the slot that streams or the one already picked, so a chain of
  // one ID streams without a gap.
  logic  [  RobSlots-1:0] candidates;
  logic  [  RobSlots-1:0] grant;
  logic  [  RobSlots-1:0] after_stream;
  logic  [  RobSlots-1:0] after_pick;
  logic  [WnSlotBits-1:0] stream_next;
  logic  [WnSlotBits-1:0] pick_next;
  logic  [WnSlotBits-1:0] grant_slot;
  desc_t                  grant_desc;
  logic                   load;
  logic                   valid_q;
  logic  [  RobSlots-1:0] hot_q;

  // One-hot selects throughout, so no encoder sits in front of a multiplexer
  always_comb begin
    stream_next = '0;
    pick_next   = '0;
    grant_slot  = '0;
    grant_desc  = '0;
    for (int s = 0; s < RobSlots; s++) begin
      stream_next = stream_next | (next_i[s] & {WnSlotBits{stream_hot_i[s]}});
      pick_next   = pick_next | (next_i[s] & {WnSlotBits{hot_q[s]}});
      grant_slot  = grant_slot | (WnSlotBits'(s) & {WnSlotBits{grant[s]}});
      grant_desc  = grant_desc | (desc_i[s] & {$bits(desc_t) {grant[s]}});
    end
  end

  assign after_stream = |(stream_hot_i & ~tail_i) ? (RobSlots'(1) << stream_next) : '0;
  assign after_pick = |(hot_q & ~tail_i) ? (RobSlots'(1) << pick_next) : '0;
  assign candidates   = valid_i & complete_i & ~stream_hot_i & ~hot_q &
      (head_i | after_stream | after_pick);
  assign load = (|candidates) && (!valid_q || take_i);

  wn_rr_arb #(
      .N(RobSlots)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .advance_i(load),
      .gnt_o    (grant)
  );

  // --------------------------------------------------------------------------
  // Pick register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      hot_q   <= '0;
    end else if (load) begin
      valid_q <= 1'b1;
      hot_q   <= grant;
    end else if (take_i) begin
      valid_q <= 1'b0;
      hot_q   <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      pick_slot_o <= grant_slot;
      pick_o      <= grant_desc;
    end
  end

  assign pick_valid_o = valid_q;
  assign pick_hot_o   = hot_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A picked slot stays complete until it has streamed
  a_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!take_i || valid_q) && (hot_q & stream_hot_i) == '0 &&
                   (!valid_q || (hot_q == (RobSlots'(1) << pick_slot_o) &&
                                 valid_i[pick_slot_o] && complete_i[pick_slot_o])));
`endif

endmodule
