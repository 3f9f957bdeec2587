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
    input int     tile_sync
  );

  import "DPI-C" function void tb_check_fail(input string message);

  // Initiator port: sampled responses in, next requests out
  import "DPI-C" function void tb_ini_step(
    input  int             tile,
    input  bit             rst_n,
    input  bit             aw_ready,
    input  bit             w_ready,
    input  bit             ar_ready,
    input  bit             b_valid,
    input  int             b_id,
    input  int             b_resp,
    input  bit             r_valid,
    input  int             r_id,
    input  int             r_resp,
    input  bit             r_last,
    input  bit     [511:0] r_data,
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
    output bit             r_ready
  );

  // Target port: sampled requests in, next responses out
  import "DPI-C" function void tb_targ_step(
    input  int             tile,
    input  bit             rst_n,
    input  bit             aw_valid,
    input  int             aw_id,
    input  longint         aw_addr,
    input  int             aw_ctl,
    input  bit             w_valid,
    input  bit     [511:0] w_data,
    input  bit     [ 63:0] w_strb,
    input  bit             w_last,
    input  bit             b_ready,
    input  bit             ar_valid,
    input  int             ar_id,
    input  longint         ar_addr,
    input  int             ar_ctl,
    input  bit             r_ready,
    output bit             aw_ready,
    output bit             w_ready,
    output bit             ar_ready,
    output bit             b_valid,
    output int             b_id,
    output int             b_resp,
    output bit             r_valid,
    output int             r_id,
    output int             r_resp,
    output bit             r_last,
    output bit     [511:0] r_data
  );

  import "DPI-C" function void tb_apb_step(
    input  int tile,
    input  bit rst_n,
    input  bit pready,
    input  int prdata,
    input  bit pslverr,
    input  bit irq,
    output bit psel,
    output bit penable,
    output bit pwrite,
    output int paddr,
    output int pwdata,
    output int pstrb,
    output int pprot
  );

  // Stall causes, counted by the harness inside a throughput window
  import "DPI-C" function int tb_stall_window();
  import "DPI-C" function void tb_stall_note(
    input int where,
    input int cause
  );

  // Burst control fields packed into one word
  function automatic int ax_ctl(input logic [7:0] len, input logic [2:0] size,
                                input logic [1:0] burst, input logic lock, input logic [3:0] cache,
                                input logic [2:0] prot, input logic [3:0] qos);
    return {4'd0, qos, 1'b0, prot, cache, 1'b0, lock, burst, 1'b0, size, len};
  endfunction

endpackage
