// ============================================================================
// wn_cdc_ej.sv : ejection buffer on the network side of a crossing
// ============================================================================

module wn_cdc_ej
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    parameter  type         flit_t     = logic,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  flit_t                         flit_i,
    output wn_credit_t                    credit_o,
    output logic       [   WnCntBits-1:0] occupancy_o,
    input  logic                          open_i,
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output logic                          out_head_o,
    output logic                          out_last_o,
    output logic       [  EntryBytes-1:0] out_be_o,
    output logic       [EntryBytes*8-1:0] out_data_o
);

  localparam int unsigned Depth = eject_depth(Cfg);
  localparam int unsigned SlotBits = 2 + FlitBytes + Cfg.flit_width;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef struct packed {
    logic                      head;
    logic                      tail;
    logic [FlitBytes-1:0]      be;
    logic [Cfg.flit_width-1:0] data;
  } slot_t;

  // --------------------------------------------------------------------------
  // Flit buffer
  // --------------------------------------------------------------------------

  slot_t                 in_slot;
  slot_t                 front;
  logic                  in_ready;
  logic                  front_valid;
  logic                  front_ready;
  logic  [CountBits-1:0] held;

  assign in_slot = '{head: flit_i.head, tail: flit_i.tail, be: flit_i.be, data: flit_i.data};

  // The front register holds one entry of the buffer
  wn_cdc_ramfifo #(
      .Width(SlotBits),
      .Depth(Depth - 1)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (flit_i.valid),
      .in_ready_o  (in_ready),
      .in_data_i   (in_slot),
      .drop_i      (1'b0),
      .drop_count_i('0),
      .out_valid_o (front_valid),
      .out_ready_i (front_ready),
      .out_data_o  (front),
      .count_o     (held)
  );

  // --------------------------------------------------------------------------
  // Credits and occupancy
  // --------------------------------------------------------------------------

  wn_credit_t                 credit_q;
  logic       [WnCntBits-1:0] occupancy_q;
  logic                       freed;

  assign freed = front_valid && front_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q    <= '0;
      occupancy_q <= '0;
    end else begin
      credit_q.valid <= freed;
      credit_q.vc    <= '0;
      occupancy_q    <= occupancy_q + WnCntBits'(flit_i.valid) - WnCntBits'(credit_q.valid);
    end
  end

  assign credit_o    = credit_q;
  assign occupancy_o = occupancy_q;

  // --------------------------------------------------------------------------
  // Flits to entries
  // --------------------------------------------------------------------------

  logic pack_ready;

  wn_cdc_pack #(
      .InBytes (FlitBytes),
      .OutBytes(EntryBytes)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (front_valid && open_i),
      .in_ready_o (pack_ready),
      .in_head_i  (front.head),
      .in_last_i  (front.tail),
      .in_be_i    (front.be),
      .in_data_i  (front.data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_head_o (out_head_o),
      .out_last_o (out_last_o),
      .out_be_o   (out_be_o),
      .out_data_o (out_data_o)
  );

  assign front_ready = pack_ready && open_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!flit_i.valid || (in_ready && flit_i.vc == '0)) &&
                   occupancy_q <= WnCntBits'(Depth) && WnCntBits'(held) <= occupancy_q);
`endif

endmodule
