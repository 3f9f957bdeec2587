// ============================================================================
// tb_ram_port.sv : random traffic and checks for one RAM shape
// ============================================================================

module tb_ram_port #(
    parameter int unsigned Depth  = 64,
    parameter int unsigned Width  = 64,
    parameter int unsigned Cycles = 4000,
    parameter int unsigned Seed   = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned AddrBits = (Depth <= 2) ? 1 : $clog2(Depth);

  logic                we;
  logic [AddrBits-1:0] waddr;
  logic [   Width-1:0] wdata;
  logic                re;
  logic [AddrBits-1:0] raddr;
  logic [   Width-1:0] rdata;

  wn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------

  longint unsigned state = 64'h9e37_79b9_7f4a_7c15 ^ Seed;

  function automatic longint unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return int'(next_random() % longint'(range));
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic            [Width-1:0] word;
    longint unsigned             chunk;
    for (int i = 0; i < Width; i++) begin
      if (i % 64 == 0) chunk = next_random();
      word[i] = chunk[i%64];
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Reference and stimulus
  // --------------------------------------------------------------------------

  logic [Width-1:0] model     [Depth];
  bit               written   [Depth];
  logic [Width-1:0] expected;
  bit               have_read;
  int               passed;
  int               failed;

  assign passed_o = passed;
  assign failed_o = failed;

  initial begin
    done_o    = 1'b0;
    passed    = 0;
    failed    = 0;
    have_read = 0;
    we        = 1'b0;
    re        = 1'b0;
    waddr     = '0;
    raddr     = '0;
    wdata     = '0;
    for (int i = 0; i < Depth; i++) written[i] = 0;

    @(posedge rst_ni);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Check the word held since the last read
      if (have_read) begin
        if (rdata === expected) passed++;
        else begin
          failed++;
          $display("FAIL ram %0dx%0d cycle %0d: expected %h seen %h", Depth, Width, cycle,
                   expected, rdata);
        end
      end

      // Long read-free stretches check that rdata_o holds under writes
      we    = pick(4) != 0;
      waddr = AddrBits'(pick(Depth));
      wdata = random_word();
      re    = (cycle % 200 < 150) && pick(3) != 0;
      raddr = AddrBits'(pick(Depth));
      if (re && !written[raddr]) re = 1'b0;
      if (re && we && raddr == waddr) we = 1'b0;

      @(posedge clk_i);
      if (re) begin
        expected  = model[raddr];
        have_read = 1;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1;
      end
    end
    done_o = 1'b1;
  end

endmodule
