// ============================================================================
// wn_cdc_inj_queue.sv : packet-mode injection queue in the network domain
// ============================================================================

module wn_cdc_inj_queue
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    parameter  int unsigned HdrDepth   = 4,
    parameter  bit          CutThrough = 1'b0,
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
    input  logic                    flush_i,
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

  logic [    ImageBits-1:0] hdr_mem_q       [HdrDepth];
  logic [   HdrPtrBits-1:0] hdr_wr_q;
  logic [   HdrPtrBits-1:0] hdr_rd_q;
  logic [ HdrCountBits-1:0] hdr_count_q;
  logic [ HdrCountBits-1:0] committed_q;
  logic [    ImageBits-1:0] in_image;

  logic                     in_fire;
  logic                     hdr_in;
  logic                     data_in;
  logic                     data_in_ready;
  logic                     commit_now;
  logic                     bypass;
  logic                     hdr_push;
  logic                     hdr_pop;
  logic                     front_committed;

  logic                     open_q;
  logic                     open_sent_q;
  logic [DataCountBits-1:0] open_entries_q;
  logic                     drop;
  logic                     front_open;
  logic                     front_started;
  logic                     front_dropped;

  assign in_image        = {in_be_i[FlitBytes-1:0], in_data_i[Cfg.flit_width-1:0]};
  assign in_ready_o      = in_head_i ? (hdr_count_q != HdrCountBits'(HdrDepth)) : data_in_ready;
  assign in_fire         = in_valid_i && in_ready_o && !drop;
  assign hdr_in          = in_fire && in_head_i;
  assign data_in         = in_fire && !in_head_i;
  assign commit_now      = in_fire && in_last_i;

  // A flush removes the packet still being written, which is never one that
  // has started to leave.
  assign drop            = flush_i && open_q && !open_sent_q;

  // A header-only packet arriving at an empty queue is offered at once. A
  // packet with data is offered in the cycle its last entry is written, or
  // with its first entry when the source cannot fall behind the link.
  assign bypass          = (hdr_count_q == '0) && in_valid_i && in_head_i && in_last_i && !drop;
  assign front_open      = (committed_q == '0) && open_q && !open_sent_q;
  assign front_started   = CutThrough && front_open && ((open_entries_q != '0) || data_in);
  assign front_committed = (committed_q != '0) || commit_now || front_started;

  // A drop withdraws the front only when the front is the packet it removes.
  // A committed header already offered ahead of it must stay valid.
  assign front_dropped   = drop && front_open;

  assign hdr_valid_o     = bypass || ((hdr_count_q != '0) && front_committed && !front_dropped);
  assign hdr_o           = (hdr_count_q == '0) ? in_image : hdr_mem_q[hdr_rd_q];
  assign hdr_pop         = hdr_valid_o && hdr_ready_i && !bypass;
  assign hdr_push        = hdr_in && !(bypass && hdr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wr_q       <= '0;
      hdr_rd_q       <= '0;
      hdr_count_q    <= '0;
      committed_q    <= '0;
      open_q         <= 1'b0;
      open_sent_q    <= 1'b0;
      open_entries_q <= '0;
    end else begin
      if (drop) begin
        hdr_wr_q <= (hdr_wr_q == '0) ? HdrPtrBits'(HdrDepth - 1) : hdr_wr_q - 1'b1;
      end else if (hdr_push) begin
        hdr_wr_q <= (hdr_wr_q == HdrPtrBits'(HdrDepth - 1)) ? '0 : hdr_wr_q + 1'b1;
      end
      if (hdr_pop) begin
        hdr_rd_q <= (hdr_rd_q == HdrPtrBits'(HdrDepth - 1)) ? '0 : hdr_rd_q + 1'b1;
      end
      hdr_count_q <= hdr_count_q + HdrCountBits'(hdr_push) - HdrCountBits'(hdr_pop) -
          HdrCountBits'(drop);

      // A started packet leaves the header count when it is popped, so its
      // commit does not count it again
      committed_q <= committed_q +
          HdrCountBits'(commit_now && !(bypass && hdr_ready_i) && !open_sent_q &&
                        !(front_started && hdr_pop)) - HdrCountBits'(hdr_pop && !front_started);

      if (drop || commit_now) begin
        open_q         <= 1'b0;
        open_sent_q    <= 1'b0;
        open_entries_q <= '0;
      end else begin
        if (hdr_in) open_q <= 1'b1;
        if (front_started && hdr_pop) open_sent_q <= 1'b1;
        if (data_in) open_entries_q <= open_entries_q + 1'b1;
      end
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i && !in_head_i && !drop),
      .in_ready_o  (data_in_ready),
      .in_data_i   ({in_be_i, in_data_i}),
      .drop_i      (drop),
      .drop_count_i(open_entries_q),
      .out_valid_o (data_valid_o),
      .out_ready_i (data_ready_i),
      .out_data_o  (data_word),
      .count_o     (data_count)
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

  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   committed_q <= hdr_count_q && hdr_count_q <= committed_q + HdrCountBits'(1) &&
                   data_count <= DataCountBits'(DataDepth + 1) && (!data_in || open_q) &&
                   (!(flush_i && open_q) || !open_sent_q) &&
                   (open_sent_q || open_entries_q <= data_count));
  a_hdr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_valid_o && !hdr_ready_i && !flush_i |=> hdr_valid_o && $stable(
      hdr_o
  ));
`endif

endmodule
