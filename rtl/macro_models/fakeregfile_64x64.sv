// ============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 64x64 register file
// ============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    output logic [63:0] rdata_out,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 64;
  localparam int unsigned Bits = 64;

  logic [Bits-1:0] mem_q[Words];

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------

  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // --------------------------------------------------------------------------
  // Registered read port
  // --------------------------------------------------------------------------

  // A read of the word written on the same edge returns X, because the macro
  // gives no value for it. This assumes rclk and wclk are one clock.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) rdata_out <= 'x;
      else rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
