// ============================================================================
// wn_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module wn_ram_1r1w #(
    parameter  int unsigned Depth    = 64,
    parameter  int unsigned Width    = 64,
    localparam int unsigned AddrBits = (Depth <= 2) ? 1 : $clog2(Depth)
) (
    input  logic                clk_i,
    // Without a bank select the reset reaches only the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o
);

  // --------------------------------------------------------------------------
  // Macro selection
  // --------------------------------------------------------------------------

  localparam int unsigned FlopBitsMax = 4096;

  typedef enum logic [1:0] {
    KindRf32x46  = 2'd0,
    KindRf64x64  = 2'd1,
    KindRf128x64 = 2'd2
  } macro_kind_e;

  localparam int unsigned NumKinds = 3;

  // Macro shapes and areas (thousandths of a square micron) from their libraries
  localparam int unsigned KindWords[NumKinds] = '{32, 64, 128};
  localparam int unsigned KindBits[NumKinds] = '{46, 64, 64};
  localparam int unsigned KindAddrBits[NumKinds] = '{5, 6, 7};
  localparam int unsigned KindArea[NumKinds] = '{82413, 229324, 275188};

  function automatic int unsigned tiles(input macro_kind_e kind);
    return ((Depth + KindWords[kind] - 1) / KindWords[kind]) *
        ((Width + KindBits[kind] - 1) / KindBits[kind]);
  endfunction

  function automatic macro_kind_e cheapest_kind();
    macro_kind_e best;
    best = KindRf32x46;
    for (int unsigned index = 1; index < NumKinds; index++) begin
      macro_kind_e kind;
      kind = macro_kind_e'(index);
      if (tiles(kind) * KindArea[kind] < tiles(best) * KindArea[best]) best = kind;
    end
    return best;
  endfunction

  // --------------------------------------------------------------------------
  // Small arrays in flops
  // --------------------------------------------------------------------------

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    logic [   Width-1:0] mem_q    [Depth];
    logic [AddrBits-1:0] raddr_q;
    logic                fresh_q;
    logic [   Width-1:0] hold_q;
    logic [   Width-1:0] selected;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raddr_q <= '0;
        fresh_q <= 1'b0;
      end else begin
        fresh_q <= re_i;
        if (re_i) raddr_q <= raddr_i;
      end
    end

    // The word is taken from the array in the cycle after the read, as with
    // the macro, and kept in hold_q so that a later write cannot change it.
    always_ff @(posedge clk_i) begin
      if (fresh_q) hold_q <= selected;
    end

    // Addresses past Depth are never read, so the select leaves them out
    always_comb begin
      selected = '0;
      for (int word = 0; word < Depth; word++) begin
        if (raddr_q == AddrBits'(word)) selected = mem_q[word];
      end
    end

    assign rdata_o = fresh_q ? selected : hold_q;

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Macro tiling
    // ------------------------------------------------------------------------

    localparam macro_kind_e Kind = cheapest_kind();
    localparam int unsigned Words = KindWords[Kind];
    localparam int unsigned Bits = KindBits[Kind];
    localparam int unsigned MacroAddrBits = KindAddrBits[Kind];
    localparam int unsigned Rows = (Depth + Words - 1) / Words;
    localparam int unsigned Cols = (Width + Bits - 1) / Bits;
    localparam int unsigned BankBits = (Rows <= 2) ? 1 : $clog2(Rows);
    localparam int unsigned PadWidth = Cols * Bits;

    logic [     PadWidth-1:0]               wdata_pad;
    logic [MacroAddrBits-1:0]               macro_waddr;
    logic [MacroAddrBits-1:0]               macro_raddr;
    logic [     BankBits-1:0]               wbank;
    logic [     BankBits-1:0]               rbank;
    logic [     BankBits-1:0]               rbank_q;
    logic [         Rows-1:0]               row_we;
    logic [         Rows-1:0]               row_re;
    // Columns past Width in the last macro are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [         Rows-1:0][PadWidth-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad   = PadWidth'(wdata_i);
    assign macro_waddr = MacroAddrBits'(waddr_i);
    assign macro_raddr = MacroAddrBits'(raddr_i);

    if (Rows > 1) begin : g_banks
      assign wbank = BankBits'(waddr_i >> MacroAddrBits);
      assign rbank = BankBits'(raddr_i >> MacroAddrBits);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) rbank_q <= '0;
        else if (re_i) rbank_q <= rbank;
      end
    end else begin : g_one_bank
      assign wbank   = '0;
      assign rbank   = '0;
      assign rbank_q = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign row_we[row] = we_i && (wbank == BankBits'(row));
      assign row_re[row] = re_i && (rbank == BankBits'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Kind == KindRf32x46) begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .raddr_in (macro_raddr),
              .ren_in   (row_re[row]),
              .rdata_out(row_rdata[row][col*Bits+:Bits]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we[row]),
              .wdata_in (wdata_pad[col*Bits+:Bits]),
              .wmask_in ({Bits{1'b1}})
          );
        end else if (Kind == KindRf64x64) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .raddr_in (macro_raddr),
              .ren_in   (row_re[row]),
              .rdata_out(row_rdata[row][col*Bits+:Bits]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we[row]),
              .wdata_in (wdata_pad[col*Bits+:Bits]),
              .wmask_in ({Bits{1'b1}})
          );
        end else begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .raddr_in (macro_raddr),
              .ren_in   (row_re[row]),
              .rdata_out(row_rdata[row][col*Bits+:Bits]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we[row]),
              .wdata_in (wdata_pad[col*Bits+:Bits]),
              .wmask_in ({Bits{1'b1}})
          );
        end
      end
    end

    always_comb begin
      rdata_o = '0;
      for (int row = 0; row < Rows; row++) begin
        if (rbank_q == BankBits'(row)) rdata_o = row_rdata[row][Width-1:0];
      end
    end

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!re_i || 32'(raddr_i) < Depth) && (!we_i || 32'(waddr_i) < Depth) &&
                   (!(re_i && we_i) || raddr_i != waddr_i));
`endif

endmodule
