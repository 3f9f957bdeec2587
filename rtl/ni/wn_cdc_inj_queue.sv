// ============================================================================
// wn_cdc_inj_queue.sv : packet-mode injection queue in the network domain
// ============================================================================

module wn_cdc_inj_queue
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    parameter  int unsigned HdrDepth   = 4,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes,
    localparam int unsigned ImageBits  = Cfg.flit_width + FlitBytes
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  logic                    in_head_i,
    input  logic                    in_last_i,
    input  logic [  EntryBytes-1:0] in_be_i,
    input  logic [EntryBytes*8-1:0] in_data_i,
    output logic                    hdr_valid_o,
    input  logic                    hdr_ready_i,
    output logic [   ImageBits-1:0] hdr_o,
    output logic                    data_valid_o,
    input  logic                    data_ready_i,
    output logic [  EntryBytes-1:0] data_be_o,
    output logic [EntryBytes*8-1:0] data_o
);

  // Payload room for two whole packets
  localparam int unsigned DataDepth = 2 * ((WnPktBytes + EntryBytes - 1) / EntryBytes);
  localparam int unsigned DataBits = EntryBytes * 9;
  localparam int unsigned HdrPtrBits = $clog2(HdrDepth);
  localparam int unsigned HdrCountBits = $clog2(HdrDepth + 1);
  localparam int unsigned DataCountBits = $clog2(DataDepth + 2);

  // --------------------------------------------------------------------------
  // Header store
  // --------------------------------------------------------------------------

  logic [   ImageBits-1:0] hdr_mem_q       [HdrDepth];
  logic [  HdrPtrBits-1:0] hdr_wr_q;
  logic [  HdrPtrBits-1:0] hdr_rd_q;
  logic [HdrCountBits-1:0] hdr_count_q;
  logic [HdrCountBits-1:0] committed_q;
  logic [   ImageBits-1:0] in_image;

  logic                    in_fire;
  logic                    hdr_in;
  logic                    data_in;
  logic                    data_in_ready;
  logic                    commit_now;
  logic                    bypass;
  logic                    hdr_push;
  logic                    hdr_pop;
  logic                    front_committed;

  assign in_image        = {in_be_i[FlitBytes-1:0], in_data_i[Cfg.flit_width-1:0]};
  assign in_ready_o      = in_head_i ? (hdr_count_q != HdrCountBits'(HdrDepth)) : data_in_ready;
  assign in_fire         = in_valid_i && in_ready_o;
  assign hdr_in          = in_fire && in_head_i;
  assign data_in         = in_fire && !in_head_i;
  assign commit_now      = in_fire && in_last_i;

  // A header-only packet arriving at an empty queue is offered at once. A
  // packet with data is offered in the cycle its last entry is written.
  assign bypass          = (hdr_count_q == '0) && in_valid_i && in_head_i && in_last_i;
  assign front_committed = (committed_q != '0) || commit_now;

  assign hdr_valid_o     = bypass || ((hdr_count_q != '0) && front_committed);
  assign hdr_o           = (hdr_count_q == '0) ? in_image : hdr_mem_q[hdr_rd_q];
  assign hdr_pop         = hdr_valid_o && hdr_ready_i && !bypass;
  assign hdr_push        = hdr_in && !(bypass && hdr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wr_q    <= '0;
      hdr_rd_q    <= '0;
      hdr_count_q <= '0;
      committed_q <= '0;
    end else begin
      if (hdr_push) begin
        hdr_wr_q <= (hdr_wr_q == HdrPtrBits'(HdrDepth - 1)) ? '0 : hdr_wr_q + 1'b1;
      end
      if (hdr_pop) begin
        hdr_rd_q <= (hdr_rd_q == HdrPtrBits'(HdrDepth - 1)) ? '0 : hdr_rd_q + 1'b1;
      end
      hdr_count_q <= hdr_count_q + HdrCountBits'(hdr_push) - HdrCountBits'(hdr_pop);
      committed_q <= committed_q + HdrCountBits'(commit_now && !(bypass && hdr_ready_i))
          - HdrCountBits'(hdr_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_push) hdr_mem_q[hdr_wr_q] <= in_image;
  end

  // --------------------------------------------------------------------------
  // Payload store
  // --------------------------------------------------------------------------

  logic [     DataBits-1:0] data_word;
  logic [DataCountBits-1:0] data_count;

  wn_cdc_ramfifo #(
      .Width(DataBits),
      .Depth(DataDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i && !in_head_i),
      .in_ready_o (data_in_ready),
      .in_data_i  ({in_be_i, in_data_i}),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_data_o (data_word),
      .count_o    (data_count)
  );

  assign {data_be_o, data_o} = data_word;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert ((HdrDepth & (HdrDepth - 1)) == 0 && HdrDepth >= 2)
    else $fatal(1, "wn_cdc_inj_queue: HdrDepth must be a power of two");
  end

  a_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_q <= hdr_count_q);
  a_one_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_count_q <= committed_q + HdrCountBits'(1));
  a_data_after_hdr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_in |-> hdr_count_q > committed_q);
  a_hdr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_valid_o && !hdr_ready_i |=> hdr_valid_o && $stable(
      hdr_o
  ));
  a_data_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_count <= DataCountBits'(DataDepth + 1));
`endif

endmodule
