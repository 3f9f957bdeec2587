# ============================================================================
# M095.sby : ack_live_q reset value in wn_cdc_red_cross, against the original
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated crossing in a wrapper that starts the tile side in its
# link reset. The tile-side registers of the fault handshake are kept as
# registers from reset: the toggle synchronizer, ack_live_q, ack_q and the
# fault register. Every other register, the whole network side included, is
# cut into a shared input and a compared output, so the tile side sees any
# toggle and fault fields at all. The one-clock build has no handshake, so
# only the two-clock one is proved.
#
# The mutated ack_live_q shows its reset value only at the first tile edge
# after the reset. The toggle and ack_q are then both zero from the same
# reset, so no fault is taken, and ack_live_q reloads from the synchronizer.
read_slang -DSYNTHESIS wn_pkg.sv wn_sync.sv gold/wn_cdc_red_cross.sv equiv_red_cross.sv --top equiv_red_cross
hierarchy -top equiv_red_cross
flatten
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff equiv_red_cross/t:$dff c:first_* c:u_dut.g_async.u_req_sync.chain_q* c:u_dut.g_async.ack_live_q* c:u_dut.g_async.ack_q* c:u_dut.g_async.event_q* %u %u %u %u %d
opt_clean
rename equiv_red_cross gold
design -stash gold

read_slang -DSYNTHESIS wn_pkg.sv wn_sync.sv gate/wn_cdc_red_cross.sv equiv_red_cross.sv --top equiv_red_cross
hierarchy -top equiv_red_cross
flatten
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff equiv_red_cross/t:$dff c:first_* c:u_dut.g_async.u_req_sync.chain_q* c:u_dut.g_async.ack_live_q* c:u_dut.g_async.ack_q* c:u_dut.g_async.event_q* %u %u %u %u %d
opt_clean
rename equiv_red_cross gate
design -stash gate

# Shared inputs, equal outputs. The registers kept start at zero, which is
# never seen, because the first step is in the tile link reset and every
# kept register then shows its reset value.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero
chformal -lower
opt_clean

[file equiv_red_cross.sv]
module equiv_red_cross
  import wn_pkg::*;
(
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

  logic first = 1'b1;

  // Both copies start in the tile link reset
  always_ff @(posedge clk_tile_i) first <= 1'b0;

  always_comb begin
    if (first) assume (!link_tile_ni);
  end

  wn_cdc_red_cross #(
      .Sync(1'b0)
  ) u_dut (
      .clk_noc_i   (clk_noc_i),
      .rst_noc_ni  (rst_noc_ni),
      .link_noc_ni (link_noc_ni),
      .clk_tile_i  (clk_tile_i),
      .link_tile_ni(link_tile_ni),
      .state_i     (state_i),
      .seq_i       (seq_i),
      .done_i      (done_i),
      .drops_i     (drops_i),
      .event_a_i   (event_a_i),
      .event_b_i   (event_b_i),
      .state_o     (state_o),
      .seq_o       (seq_o),
      .done_o      (done_o),
      .drops_o     (drops_o),
      .event_o     (event_o)
  );

endmodule

[files]
wn_pkg.sv rtl/common/wn_pkg.sv
wn_sync.sv rtl/common/wn_sync.sv
gold/wn_cdc_red_cross.sv rtl/ni/wn_cdc_red_cross.sv
gate/wn_cdc_red_cross.sv gate/rtl/ni/wn_cdc_red_cross.sv
