// ============================================================================
// wn_reduce_in.sv : partial buffer and input arbitration of the engine
// ============================================================================

module wn_reduce_in
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg    = WnCfgDefault,
    parameter type     flit_t = logic
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Local output VC 1 of the request router, valid only for that VC
    /* verilator lint_off UNUSEDSIGNAL */
    input  flit_t                        part_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         part_credit_o,
    // Contributions from wn_cdc_red
    input  logic                         loc_valid_i,
    output logic                         loc_ready_o,
    input  logic                         loc_head_i,
    input  logic                         loc_tail_i,
    input  logic  [Cfg.flit_width/8-1:0] loc_be_i,
    input  logic  [  Cfg.flit_width-1:0] loc_data_i,
    // Selected flit stream
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output logic                         out_head_o,
    output logic                         out_tail_o,
    output logic  [Cfg.flit_width/8-1:0] out_be_o,
    output logic  [  Cfg.flit_width-1:0] out_data_o
);

  localparam int unsigned FlitBytes = Cfg.flit_width / 8;
  localparam int unsigned PartDepth = max_pkt(Cfg);
  localparam int unsigned CountBits = $clog2(PartDepth + 1);

  typedef struct packed {
    logic                      head;
    logic                      tail;
    logic [FlitBytes-1:0]      be;
    logic [Cfg.flit_width-1:0] data;
  } entry_t;

  // --------------------------------------------------------------------------
  // Partial buffer
  // --------------------------------------------------------------------------

  entry_t                 part_in;
  entry_t                 part_out;
  logic                   part_push;
  logic                   part_room;
  logic                   part_valid;
  logic                   part_pop;
  logic   [CountBits-1:0] part_count;
  logic   [CountBits-1:0] tails_q;

  assign part_push    = part_flit_i.valid;
  assign part_in.head = part_flit_i.head;
  assign part_in.tail = part_flit_i.tail;
  assign part_in.be   = part_flit_i.be;
  assign part_in.data = part_flit_i.data;

  wn_fifo #(
      .Depth    (PartDepth),
      .data_t   (entry_t),
      .HoldCheck(1'b0)
  ) u_part (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (part_push),
      .in_ready_o (part_room),
      .in_data_i  (part_in),
      .out_valid_o(part_valid),
      .out_ready_i(part_pop),
      .out_data_o (part_out),
      .count_o    (part_count)
  );

  // Tails held, so that a partial is offered only when it is whole
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tails_q <= '0;
    end else begin
      tails_q <= tails_q + CountBits'(part_push && part_in.tail) -
          CountBits'(part_pop && part_out.tail);
    end
  end

  // One credit for each flit that leaves the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) part_credit_o <= 1'b0;
    else part_credit_o <= part_pop;
  end

  // --------------------------------------------------------------------------
  // Arbitration per packet
  // --------------------------------------------------------------------------

  logic in_pkt_q;  // inside a packet of source src_q
  logic src_q;  // 1 local, 0 partial
  logic last_q;  // source of the last packet taken
  logic part_ready;
  logic pick;
  logic sel;
  logic fire;

  assign part_ready = part_valid && (in_pkt_q || tails_q != '0);

  // At a packet boundary the source not served last goes first
  always_comb begin
    if (part_ready && loc_valid_i) pick = !last_q;
    else pick = loc_valid_i;
    sel = in_pkt_q ? src_q : pick;
  end

  assign out_valid_o = sel ? loc_valid_i : part_ready;
  assign out_head_o  = sel ? loc_head_i : part_out.head;
  assign out_tail_o  = sel ? loc_tail_i : part_out.tail;
  assign out_be_o    = sel ? loc_be_i : part_out.be;
  assign out_data_o  = sel ? loc_data_i : part_out.data;
  assign fire        = out_valid_o && out_ready_i;
  assign loc_ready_o = out_ready_i && sel;
  assign part_pop    = fire && !sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q <= 1'b0;
      src_q    <= 1'b0;
      last_q   <= 1'b1;
    end else if (fire) begin
      if (out_head_o) begin
        src_q  <= sel;
        last_q <= sel;
      end
      in_pkt_q <= !out_tail_o;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The router never has more than max_pkt flits outstanding on VC 1
  a_part_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!part_push || part_room) && part_count <= CountBits'(PartDepth) &&
                   tails_q <= part_count);

  // A packet starts with its header, and the local source keeps its valid
  // high through a packet once offered
  a_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!fire || (out_head_o == !in_pkt_q)) &&
                   (!(in_pkt_q && src_q) || loc_valid_i) &&
                   (!(in_pkt_q && !src_q) || part_valid));
`endif

endmodule
