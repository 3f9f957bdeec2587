// ============================================================================
// tb_link_monitor.sv : multicast head flits on one request link
// ============================================================================

module tb_link_monitor #(
    parameter int unsigned Tile   = 0,
    parameter int unsigned Port   = 1,
    parameter type         flit_t = logic
) (
    input logic  clk_i,
    input logic  rst_ni,
    input flit_t flit_i
);

  import wn_pkg::*;

  import "DPI-C" function void tb_link_head(
    input int     tile,
    input int     port,
    input int     src_x,
    input int     src_y,
    input longint addr
  );

  wn_hdr_t hdr;
  assign hdr = hdr_of(flit_i.data[WnHdrBits-1:0]);

  // A flit stays one cycle at the link output, so each head is one crossing
  always @(posedge clk_i) begin
    if (rst_ni && flit_i.valid && flit_i.head && hdr.ptype == WnPktMcastWrite) begin
      tb_link_head(Tile, Port, 32'(hdr.src_x), 32'(hdr.src_y), 64'(hdr.addr));
    end
  end

endmodule
