// ============================================================================
// wn_ni_targ_pkg.sv : target port beat and payload geometry
// ============================================================================

package wn_ni_targ_pkg;

  import wn_pkg::*;

  // Offsets inside the 256-byte block, and payload positions up to 256
  localparam int unsigned OffBits = 9;

  // What the beat generators need of one burst
  typedef struct packed {
    logic [2:0] size;
    wn_burst_e  burst;
    logic [7:0] beats;
    logic [7:0] start;
    logic [7:0] wrap_mask;
  } burst_geom_t;

  // Block offset of one beat, and its payload position for FIXED
  typedef struct packed {
    logic [7:0]         addr;
    logic [OffBits-1:0] pos;
  } beat_pos_t;

  // Each function reads a few fields of a whole header or burst
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic burst_geom_t geom_of(input wn_hdr_t hdr);
    burst_geom_t       geom;
    logic        [9:0] window;
    geom.size      = hdr.size;
    geom.burst     = hdr.burst;
    geom.beats     = hdr.beats;
    geom.start     = hdr.addr[7:0];
    window         = ({2'b0, hdr.beats} + 10'd1) << hdr.size;
    geom.wrap_mask = 8'(window - 10'd1);
    return geom;
  endfunction

  function automatic beat_pos_t first_beat(input burst_geom_t geom);
    beat_pos_t beat;
    beat.addr = geom.start;
    beat.pos  = '0;
    return beat;
  endfunction

  // Next beat: INCR steps from the aligned address, WRAP inside its window
  function automatic beat_pos_t next_beat(input burst_geom_t geom, input beat_pos_t beat);
    beat_pos_t       next;
    logic      [7:0] aligned;
    logic      [8:0] step;
    step      = 9'd1 << geom.size;
    aligned   = beat.addr & ~8'(step - 9'd1);
    next.pos  = beat.pos + OffBits'(step);
    next.addr = beat.addr;
    if (geom.burst == WnBurstIncr) begin
      next.addr = aligned + 8'(step);
    end else if (geom.burst == WnBurstWrap) begin
      next.addr = (aligned & ~geom.wrap_mask) | ((aligned + 8'(step)) & geom.wrap_mask);
    end
    return next;
  endfunction

  // Block offset of payload byte 0, which is zero for FIXED
  function automatic logic [OffBits-1:0] payload_base(input burst_geom_t geom,
                                                      input int unsigned flit_bytes);
    logic [7:0] first;
    logic [7:0] keep;
    keep  = ~8'(flit_bytes - 1);
    first = (geom.burst == WnBurstWrap) ? (geom.start & ~geom.wrap_mask) : geom.start;
    if (geom.burst == WnBurstFixed) return '0;
    return OffBits'(first & keep);
  endfunction

  // Flits of payload that a write of this burst carries
  function automatic logic [WnLenBits-1:0] payload_flits(input burst_geom_t geom,
                                                         input int unsigned flit_shift);
    logic [9:0] bytes;
    logic [9:0] first;
    logic [9:0] last;
    bytes = ({2'b0, geom.beats} + 10'd1) << geom.size;
    if (geom.burst == WnBurstFixed) begin
      return WnLenBits'((bytes + 10'((1 << flit_shift) - 1)) >> flit_shift);
    end
    if (geom.burst == WnBurstWrap) begin
      first = {2'b0, geom.start & ~geom.wrap_mask};
      last  = first + bytes - 10'd1;
    end else begin
      first = {2'b0, geom.start};
      last  = {2'b0, geom.start & ~8'((9'd1 << geom.size) - 9'd1)} + bytes - 10'd1;
    end
    return WnLenBits'((last >> flit_shift) - (first >> flit_shift) + 10'd1);
  endfunction

  // Payload words on a tile stream
  function automatic logic [5:0] payload_words(input logic [WnLenBits-1:0] flits,
                                               input int unsigned flit_shift,
                                               input int unsigned word_shift);
    logic [9:0] bytes;
    bytes = 10'(flits) << flit_shift;
    return 6'((bytes + 10'((1 << word_shift) - 1)) >> word_shift);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
