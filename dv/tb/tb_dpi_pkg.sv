// ============================================================================
// tb_dpi_pkg.sv : DPI-C imports of the top-level testbench
// ============================================================================

package tb_dpi_pkg;

  import "DPI-C" function void tb_init(
    input int     num_x,
    input int     num_y,
    input int     flit_width,
    input int     vc_adaptive,
    input int     vc_escape,
    input int     vc_mcast,
    input int     buf_packets,
    input int     link_stages,
    input int     axi_data_width,
    input int     axi_id_width,
    input int     axi_addr_width,
    input int     local_addr_width,
    input int     targ_outstanding,
    input longint net_base,
    input int     tile_sync,
    input int     red_slots
  );

  import "DPI-C" function void tb_check_fail(input string message);

  // Reset epoch of a response header leaving a response router's local port
  import "DPI-C" function void tb_rsp_epoch(
    input int tile,
    input int epoch
  );

  // One tile clock edge of the initiator, target and register models:
  // sampled design outputs in, next inputs out
  import "DPI-C" function void tb_tile_step(
    input int tile,
    input bit rst_n,

    // Initiator port
    input bit         aw_ready,
    input bit         w_ready,
    input bit         ar_ready,
    input bit         b_valid,
    input int         b_id,
    input int         b_resp,
    input bit         r_valid,
    input int         r_id,
    input int         r_resp,
    input bit         r_last,
    input bit [511:0] r_data,

    // Target port
    input bit             t_aw_valid,
    input int             t_aw_id,
    input longint         t_aw_addr,
    input int             t_aw_ctl,
    input bit             t_w_valid,
    input bit     [511:0] t_w_data,
    input bit     [ 63:0] t_w_strb,
    input bit             t_w_last,
    input bit             t_b_ready,
    input bit             t_ar_valid,
    input int             t_ar_id,
    input longint         t_ar_addr,
    input int             t_ar_ctl,
    input bit             t_r_ready,

    // Register port
    input bit pready,
    input int prdata,
    input bit pslverr,
    input bit irq,

    // Initiator port
    output bit             aw_valid,
    output int             aw_id,
    output longint         aw_addr,
    output int             aw_ctl,
    output bit             w_valid,
    output bit     [511:0] w_data,
    output bit     [ 63:0] w_strb,
    output bit             w_last,
    output bit             b_ready,
    output bit             ar_valid,
    output int             ar_id,
    output longint         ar_addr,
    output int             ar_ctl,
    output bit             r_ready,

    // Target port
    output bit         t_aw_ready,
    output bit         t_w_ready,
    output bit         t_ar_ready,
    output bit         t_b_valid,
    output int         t_b_id,
    output int         t_b_resp,
    output bit         t_r_valid,
    output int         t_r_id,
    output int         t_r_resp,
    output bit         t_r_last,
    output bit [511:0] t_r_data,

    // Register port
    output bit psel,
    output bit penable,
    output bit pwrite,
    output int paddr,
    output int pwdata,
    output int pstrb,
    output int pprot
  );

  // Stall causes, counted by the harness inside a throughput window. A port
  // that the array does not have sends -1.
  import "DPI-C" function void tb_stall_ports(
    input int eject,
    input int east,
    input int west,
    input int north,
    input int south,
    input int inject
  );
  import "DPI-C" function void tb_stall_note(
    input int where,
    input int cause
  );

  // Response flits handed to a tile inside a throughput window
  import "DPI-C" function void tb_stall_ejected(input int tile);

  // Burst control fields packed into one word
  function automatic int ax_ctl(input logic [7:0] len, input logic [2:0] size,
                                input logic [1:0] burst, input logic lock, input logic [3:0] cache,
                                input logic [2:0] prot, input logic [3:0] qos);
    return {4'd0, qos, 1'b0, prot, cache, 1'b0, lock, burst, 1'b0, size, len};
  endfunction

endpackage
