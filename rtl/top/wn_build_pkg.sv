// ============================================================================
// wn_build_pkg.sv : configuration and bus types of one build
// ============================================================================

`include "wn_typedef.svh"

`ifndef WN_NUM_X
`define WN_NUM_X 8
`endif
`ifndef WN_NUM_Y
`define WN_NUM_Y 8
`endif
`ifndef WN_FLIT_WIDTH
`define WN_FLIT_WIDTH 256
`endif
`ifndef WN_VC_ADAPTIVE
`define WN_VC_ADAPTIVE 2
`endif
`ifndef WN_VC_ESCAPE
`define WN_VC_ESCAPE 1
`endif
`ifndef WN_VC_MCAST
`define WN_VC_MCAST 1
`endif
`ifndef WN_BUF_PACKETS
`define WN_BUF_PACKETS 4
`endif
`ifndef WN_LINK_STAGES
`define WN_LINK_STAGES 0
`endif
`ifndef WN_AXI_DATA_WIDTH
`define WN_AXI_DATA_WIDTH 512
`endif
`ifndef WN_TARG_OUTSTANDING
`define WN_TARG_OUTSTANDING 16
`endif
`ifndef WN_TILE_SYNC
`define WN_TILE_SYNC 0
`endif
`ifndef WN_RED_SLOTS
`define WN_RED_SLOTS ((`WN_VC_MCAST == 0) ? 0 : 8)
`endif

package wn_build_pkg;

  localparam wn_pkg::wn_cfg_t Cfg = '{
      num_x: `WN_NUM_X,
      num_y: `WN_NUM_Y,
      flit_width: `WN_FLIT_WIDTH,
      vc_adaptive: `WN_VC_ADAPTIVE,
      vc_escape: `WN_VC_ESCAPE,
      vc_mcast: `WN_VC_MCAST,
      buf_packets: `WN_BUF_PACKETS,
      link_stages: `WN_LINK_STAGES,
      axi_data_width: `WN_AXI_DATA_WIDTH,
      axi_id_width: 6,
      axi_addr_width: 40,
      local_addr_width: 24,
      rob_read_slots: 32,
      rob_write_slots: 32,
      targ_outstanding: `WN_TARG_OUTSTANDING,
      age_threshold: 12,
      net_base: 64'h0,
      tile_sync: 1'(`WN_TILE_SYNC),
      red_slots: `WN_RED_SLOTS
  };

  // Used by the array top only, not by the single-tile top
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned NumTiles = Cfg.num_x * Cfg.num_y;
  /* verilator lint_on UNUSEDPARAM */

  `WN_TYPEDEF_ALL(Cfg)

endpackage
