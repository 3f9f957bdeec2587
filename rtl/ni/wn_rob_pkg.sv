// ============================================================================
// wn_rob_pkg.sv : slot types shared by the initiator port and ROB
// ============================================================================

package wn_rob_pkg;
  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  localparam int unsigned RobSlots = 2 ** WnSlotBits;
  localparam int unsigned RobBlockBits = WnLocalAddrMax - 8;
  localparam int unsigned RobBeatBits = 8;

  // --------------------------------------------------------------------------
  // Slot descriptors
  // --------------------------------------------------------------------------

  // Destination of a packet, as compared by the hazard check. A multicast
  // packet meets every tile.
  typedef struct packed {
    logic                    all_tiles;
    logic [WnCoordBits-1:0]  x;
    logic [WnCoordBits-1:0]  y;
    logic [RobBlockBits-1:0] block;
  } rob_place_t;

  // Everything the ROB keeps about a packet when its slot is taken. A local
  // answer (decode error, multicast read) takes a slot for the whole burst.
  typedef struct packed {
    rob_place_t               place;
    logic                     local_resp;
    wn_resp_e                 status;
    logic                     last;
    logic [7:0]               offset;
    logic [2:0]               size;
    logic [RobBeatBits-1:0]   beats;
    wn_burst_e                burst;
    logic [WnRespCntBits-1:0] expected;
  } rob_alloc_t;

  // EXOKAY is never returned, so it is read as OKAY
  function automatic wn_resp_e resp_clean(input wn_resp_e resp);
    return (resp == WnRespExokay) ? WnRespOkay : resp;
  endfunction

  function automatic wn_resp_e resp_max(input wn_resp_e a, input wn_resp_e b);
    return resp_worse(b, a) ? b : a;
  endfunction

endpackage
