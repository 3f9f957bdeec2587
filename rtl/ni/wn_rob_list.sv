// ============================================================================
// wn_rob_list.sv : per-ID slot lists, free slot pick and hazard check
// ============================================================================

module wn_rob_list
  import wn_pkg::*;
  import wn_rob_pkg::*;
#(
    parameter int unsigned IdBits = 6
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        alloc_valid_i,
    output logic                                        alloc_ready_o,
    output logic       [WnSlotBits-1:0]                 alloc_slot_o,
    input  logic       [    IdBits-1:0]                 alloc_id_i,
    input  rob_place_t                                  alloc_place_i,
    input  logic                                        alloc_local_i,
    input  logic                                        retire_valid_i,
    input  logic       [WnSlotBits-1:0]                 retire_slot_i,
    input  logic       [  RobSlots-1:0]                 done_i,
    input  logic       [    IdBits-1:0]                 query_id_i,
    input  rob_place_t                                  query_place_i,
    output logic                                        hazard_o,
    output logic       [  RobSlots-1:0]                 valid_o,
    output logic       [  RobSlots-1:0]                 head_o,
    output logic       [  RobSlots-1:0][    IdBits-1:0] id_o,
    output rob_place_t [  RobSlots-1:0]                 place_o,
    output logic       [  RobSlots-1:0][WnSlotBits-1:0] next_o,
    output logic       [  RobSlots-1:0]                 tail_o
);

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  logic       [  RobSlots-1:0]                 valid_q;
  logic       [  RobSlots-1:0]                 head_q;
  logic       [  RobSlots-1:0]                 tail_q;
  logic       [  RobSlots-1:0]                 local_q;
  logic       [  RobSlots-1:0][WnSlotBits-1:0] next_q;
  logic       [  RobSlots-1:0][    IdBits-1:0] id_q;
  rob_place_t [  RobSlots-1:0]                 place_q;

  logic                                        pick_valid_q;
  logic       [WnSlotBits-1:0]                 pick_q;

  logic                                        alloc_fire;
  logic       [  RobSlots-1:0]                 alloc_hot;
  logic       [  RobSlots-1:0]                 retire_hot;
  logic       [  RobSlots-1:0]                 tail_match;
  logic       [WnSlotBits-1:0]                 tail_slot;
  logic       [  RobSlots-1:0]                 free_next;
  logic       [WnSlotBits-1:0]                 free_slot;
  logic       [  RobSlots-1:0]                 hazard_match;

  assign alloc_ready_o = pick_valid_q;
  assign alloc_slot_o  = pick_q;
  assign alloc_fire    = alloc_valid_i && pick_valid_q;
  assign alloc_hot     = alloc_fire ? (RobSlots'(1) << pick_q) : '0;
  assign retire_hot    = retire_valid_i ? (RobSlots'(1) << retire_slot_i) : '0;

  assign valid_o       = valid_q;
  assign head_o        = head_q;
  assign id_o          = id_q;
  assign place_o       = place_q;
  assign next_o        = next_q;
  assign tail_o        = tail_q;

  // --------------------------------------------------------------------------
  // Tail of the new slot's ID
  // --------------------------------------------------------------------------

  // A tail that retires in this cycle leaves the list empty, so the new slot
  // becomes the head instead of linking behind it.
  always_comb begin
    tail_slot = '0;
    for (int s = 0; s < RobSlots; s++) begin
      tail_match[s] = valid_q[s] && tail_q[s] && !retire_hot[s] && (id_q[s] == alloc_id_i);
      if (tail_match[s]) tail_slot = WnSlotBits'(s);
    end
  end

  // --------------------------------------------------------------------------
  // Free slot pick
  // --------------------------------------------------------------------------

  // The pick is registered so that a waiting header keeps its tag
  assign free_next = ~valid_q & ~alloc_hot;

  always_comb begin
    free_slot = '0;
    for (int s = RobSlots - 1; s >= 0; s--) begin
      if (free_next[s]) free_slot = WnSlotBits'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
    end else if (!pick_valid_q || alloc_fire) begin
      pick_valid_q <= |free_next;
      pick_q       <= free_slot;
    end
  end

  // --------------------------------------------------------------------------
  // List update
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      local_q <= '0;
      next_q  <= '0;
    end else begin
      if (retire_valid_i) begin
        valid_q[retire_slot_i] <= 1'b0;
        head_q[retire_slot_i]  <= 1'b0;
        if (!tail_q[retire_slot_i]) head_q[next_q[retire_slot_i]] <= 1'b1;
      end

      if (alloc_fire) begin
        valid_q[pick_q] <= 1'b1;
        tail_q[pick_q]  <= 1'b1;
        local_q[pick_q] <= alloc_local_i;
        head_q[pick_q]  <= !(|tail_match);
        if (|tail_match) begin
          tail_q[tail_slot] <= 1'b0;
          next_q[tail_slot] <= pick_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      id_q[pick_q]    <= alloc_id_i;
      place_q[pick_q] <= alloc_place_i;
    end
  end

  // --------------------------------------------------------------------------
  // Hazard check
  // --------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < RobSlots; s++) begin
      hazard_match[s] = valid_q[s] && !done_i[s] && !local_q[s] &&
          (id_q[s] == query_id_i) && (place_q[s].block == query_place_i.block) &&
          (place_q[s].all_tiles || query_place_i.all_tiles ||
           (place_q[s].x == query_place_i.x && place_q[s].y == query_place_i.y));
    end
  end

  assign hazard_o = |hazard_match;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [RobSlots-1:0] head_count_ok;

  // Every valid ID has exactly one head and one tail
  always_comb begin
    for (int s = 0; s < RobSlots; s++) begin
      int heads;
      int tails;
      heads = 0;
      tails = 0;
      for (int t = 0; t < RobSlots; t++) begin
        if (valid_q[t] && id_q[t] == id_q[s] && head_q[t]) heads++;
        if (valid_q[t] && id_q[t] == id_q[s] && tail_q[t]) tails++;
      end
      head_count_ok[s] = !valid_q[s] || (heads == 1 && tails == 1);
    end
  end

  a_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &head_count_ok && (head_q & ~valid_q) == '0 &&
                   (!pick_valid_q || !valid_q[pick_q]) &&
                   (!retire_valid_i || (valid_q[retire_slot_i] && head_q[retire_slot_i])) &&
                   (!alloc_fire || $onehot0(
      tail_match
  )));
`endif

endmodule
