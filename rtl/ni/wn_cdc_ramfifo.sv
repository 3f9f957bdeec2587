// ============================================================================
// wn_cdc_ramfifo.sv : first-word-fall-through FIFO over the RAM wrapper
// ============================================================================

module wn_cdc_ramfifo #(
    parameter  int unsigned Width     = 64,
    parameter  int unsigned Depth     = 16,
    localparam int unsigned CountBits = $clog2(Depth + 2)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [    Width-1:0] in_data_i,
    input  logic                 drop_i,
    input  logic [CountBits-1:0] drop_count_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [    Width-1:0] out_data_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned AddrBits = (Depth <= 2) ? 1 : $clog2(Depth);
  localparam logic [AddrBits-1:0] LastAddr = AddrBits'(Depth - 1);

  localparam int unsigned WideBits = AddrBits + CountBits + 1;

  // Pointer moved back by a count of entries, modulo the depth
  function automatic logic [AddrBits-1:0] rewind(input logic [AddrBits-1:0] ptr,
                                                 input logic [CountBits-1:0] count);
    logic [WideBits-1:0] back;
    back = WideBits'(ptr) + WideBits'(Depth) - WideBits'(count);
    if (back >= WideBits'(Depth)) back = back - WideBits'(Depth);
    return AddrBits'(back);
  endfunction

  // --------------------------------------------------------------------------
  // Pointers and front word
  // --------------------------------------------------------------------------

  logic [ AddrBits-1:0] wr_ptr_q;
  logic [ AddrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] stored_q;
  logic                 front_valid_q;
  logic                 bypass_sel_q;
  logic [    Width-1:0] bypass_q;
  logic [    Width-1:0] ram_rdata;

  logic                 push;
  logic                 pop;
  logic                 load_front;
  logic                 load_ram;
  logic                 load_bypass;
  logic                 write_ram;
  logic                 drop_all;
  logic [CountBits-1:0] kept;

  assign in_ready_o  = (stored_q != CountBits'(Depth));
  assign push        = in_valid_i && in_ready_o;
  assign out_valid_o = front_valid_q;
  assign pop         = front_valid_q && out_ready_i;

  // A drop removes the newest entries. When it takes every entry, the front
  // register goes too, and otherwise the front is kept and only the array
  // tail is rewound. No entry is pushed in a cycle that drops.
  assign drop_all    = drop_i && (drop_count_i == count_o);
  assign kept        = drop_i ? stored_q - drop_count_i : stored_q;

  // The front word comes from the array, or straight from the input when the
  // array is empty, and an entry is readable from the edge after its write.
  assign load_front  = !front_valid_q || pop;
  assign load_ram    = load_front && (kept != '0) && !drop_all;
  assign load_bypass = load_front && (stored_q == '0) && push;
  assign write_ram   = push && !load_bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      stored_q      <= '0;
      front_valid_q <= 1'b0;
      bypass_sel_q  <= 1'b0;
    end else if (drop_all) begin
      wr_ptr_q      <= rd_ptr_q;
      stored_q      <= '0;
      front_valid_q <= 1'b0;
    end else begin
      if (drop_i) wr_ptr_q <= rewind(wr_ptr_q, drop_count_i);
      else if (write_ram) wr_ptr_q <= (wr_ptr_q == LastAddr) ? '0 : wr_ptr_q + 1'b1;
      if (load_ram) rd_ptr_q <= (rd_ptr_q == LastAddr) ? '0 : rd_ptr_q + 1'b1;
      stored_q <= kept + CountBits'(write_ram) - CountBits'(load_ram);
      if (load_front) begin
        front_valid_q <= load_ram || load_bypass;
        bypass_sel_q  <= load_bypass;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_bypass) bypass_q <= in_data_i;
  end

  wn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_ram),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (load_ram),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  assign out_data_o = bypass_sel_q ? bypass_q : ram_rdata;
  assign count_o    = stored_q + CountBits'(front_valid_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stored_q <= CountBits'(Depth) &&
                   (!(write_ram && load_ram) || wr_ptr_q != rd_ptr_q) &&
                   (!drop_i || (!push && (drop_count_i <= stored_q || drop_count_i == count_o))));
  a_front_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i && !drop_all |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
