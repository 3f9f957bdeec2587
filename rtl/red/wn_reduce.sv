// ============================================================================
// wn_reduce.sv : in-network reduction engine of one tile
// ============================================================================

module wn_reduce
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg    = WnCfgDefault,
    parameter type     flit_t = logic
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic          [                    WnCoordBits-1:0] tile_x_i,
    input  logic          [                    WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                                         harvest_i,
    input  wn_red_group_t [                    WnRedGroups-1:0] group_i,
    input  flit_t                                               part_flit_i,
    output logic                                                part_credit_o,
    input  logic                                                loc_valid_i,
    output logic                                                loc_ready_o,
    input  logic                                                loc_head_i,
    input  logic                                                loc_tail_i,
    input  logic          [               Cfg.flit_width/8-1:0] loc_be_i,
    input  logic          [                 Cfg.flit_width-1:0] loc_data_i,
    output logic                                                out_hdr_valid_o,
    input  logic                                                out_hdr_ready_i,
    output logic          [Cfg.flit_width+Cfg.flit_width/8-1:0] out_hdr_o,
    output logic                                                out_data_valid_o,
    input  logic                                                out_data_ready_i,
    output logic          [               Cfg.flit_width/8-1:0] out_data_be_o,
    output logic          [                 Cfg.flit_width-1:0] out_data_o,
    output wn_red_event_t                                       event_o
);

  localparam int unsigned FW = Cfg.flit_width;
  localparam int unsigned FB = FW / 8;
  localparam int unsigned ImageBits = FW + FB;
  localparam int unsigned Lanes = red_lanes(Cfg);
  localparam int unsigned DataFlits = data_flits_max(Cfg);
  localparam int unsigned Slots = Cfg.red_slots;
  localparam int unsigned SlotBits = clog2_min1(Slots);
  localparam int unsigned TblSize = WnRedGroups * Slots;
  localparam int unsigned TblBits = WnRedGroupBits + SlotBits;
  localparam int unsigned LineBits = clog2_min1(DataFlits);
  localparam int unsigned Depth = TblSize * DataFlits;
  localparam int unsigned AddrBits = (Depth <= 2) ? 1 : $clog2(Depth);
  localparam int unsigned Width = FW + Lanes;

  typedef logic [TblBits-1:0] idx_t;
  typedef logic [AddrBits-1:0] addr_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic logic [Lanes-1:0] lanes_of(input logic [FB-1:0] be);
    logic [Lanes-1:0] lanes;
    for (int l = 0; l < int'(Lanes); l++) lanes[l] = &be[4*l+:4];
    return lanes;
  endfunction

  function automatic logic [FB-1:0] be_of(input logic [Lanes-1:0] lanes);
    logic [FB-1:0] be;
    for (int l = 0; l < int'(Lanes); l++) be[4*l+:4] = {4{lanes[l]}};
    return be;
  endfunction

  function automatic addr_t line_addr(input idx_t idx, input logic [LineBits-1:0] line);
    return AddrBits'(int'(idx) * int'(DataFlits) + int'(line));
  endfunction

  // The slot of a sequence is its number modulo red_slots
  function automatic idx_t idx_of(input logic [WnRedGroupBits-1:0] group,
                                  input logic [SlotBits-1:0] slot);
    return TblBits'(int'(group) * int'(Slots) + int'(slot));
  endfunction

  // --------------------------------------------------------------------------
  // Group state
  // --------------------------------------------------------------------------

  logic [WnRedGroups-1:0]                   en_q;
  logic [WnRedGroups-1:0][WnRedGenBits-1:0] gen_q;
  logic [WnRedGroups-1:0]                   set_any_q;
  logic [WnRedGroups-1:0]                   live;
  logic [WnRedGroups-1:0]                   abort;
  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] base_q;
  logic [WnRedGroups-1:0][WnRedSeqBits-1:0] next_q;

  // The generation is taken with the enable. An enable that falls or a
  // generation that changes aborts the group, and a changed generation with
  // the enable high is taken as a new enable in the next cycle.
  always_comb begin
    for (int g = 0; g < int'(WnRedGroups); g++) begin
      live[g]  = en_q[g] && group_i[g].enable && (group_i[g].gen == gen_q[g]);
      abort[g] = en_q[g] && !live[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= '0;
      gen_q     <= '0;
      set_any_q <= '0;
    end else begin
      for (int g = 0; g < int'(WnRedGroups); g++) begin
        en_q[g]      <= group_i[g].enable;
        gen_q[g]     <= group_i[g].gen;
        set_any_q[g] <= |group_i[g].set;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                      busy;
    logic                      done;    // all inputs in
    logic                      sent;    // forwarding started
    logic [WnRedSeqBits-1:0]   seq;
    logic [WnRedInputBits-1:0] cnt;
    logic [WnLocalAddrMax-1:0] addr;
    logic [8:0]                bytes;
    logic [WnLenBits-1:0]      len;
    wn_resp_e                  status;
  } slot_t;

  slot_t [TblSize-1:0] slot_q;

  // --------------------------------------------------------------------------
  // Input stream and check register R1
  // --------------------------------------------------------------------------

  logic                in_valid;
  logic                in_ready;
  logic                in_head;
  logic                in_tail;
  logic  [     FB-1:0] in_be;
  logic  [     FW-1:0] in_data;

  wn_reduce_in #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_in (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .part_flit_i  (part_flit_i),
      .part_credit_o(part_credit_o),
      .loc_valid_i  (loc_valid_i),
      .loc_ready_o  (loc_ready_o),
      .loc_head_i   (loc_head_i),
      .loc_tail_i   (loc_tail_i),
      .loc_be_i     (loc_be_i),
      .loc_data_i   (loc_data_i),
      .out_valid_o  (in_valid),
      .out_ready_i  (in_ready),
      .out_head_o   (in_head),
      .out_tail_o   (in_tail),
      .out_be_o     (in_be),
      .out_data_o   (in_data)
  );

  logic          r1_valid_q;
  logic          r1_head_q;
  logic          r1_tail_q;
  logic [FB-1:0] r1_be_q;
  logic [FW-1:0] r1_data_q;
  logic          r1_leave;
  logic          stall;

  assign r1_leave = r1_valid_q && !(r1_head_q && stall);
  assign in_ready = !r1_valid_q || r1_leave;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r1_valid_q <= 1'b0;
    else if (in_ready) r1_valid_q <= in_valid;
  end

  always_ff @(posedge clk_i) begin
    if (in_ready && in_valid) begin
      r1_head_q <= in_head;
      r1_tail_q <= in_tail;
      r1_be_q   <= in_be;
      r1_data_q <= in_data;
    end
  end

  // --------------------------------------------------------------------------
  // Adder pipeline control
  // --------------------------------------------------------------------------

  // R1 holds the flit in the check register, and a later input reads its line
  // there. In R2 the line is out of the array, and wn_red_alu takes it with the
  // flit. C1 to C5 are the adder stages, and C5 writes the sum back, and into
  // the output buffer for a cut-through.
  //
  // A header waits in R1 while any flit in R2 to C5 will still write a line of
  // its slot, at most six cycles, so back-to-back inputs of short packets on
  // one line never read a stale sum. The flits of one packet write distinct
  // lines and never meet.

  typedef struct packed {
    logic                      valid;  // through wn_red_alu
    logic                      ram;    // writes its line
    logic                      fin;    // last flit of the last input
    logic                      ct;     // also enters the output buffer
    logic                      tail;
    logic [WnRedGroupBits-1:0] group;
    idx_t                      idx;
    addr_t                     waddr;
  } pipe_t;

  pipe_t                  r2_q;
  logic                   r2_old_q;  // adds the line read in R1
  logic  [        FW-1:0] r2_data_q;
  logic  [     Lanes-1:0] r2_lanes_q;
  pipe_t [WnRedLatency:1] c_q;
  pipe_t                  r1_pipe;

  // A write of the slot still in the pipeline holds its next header
  idx_t                   chk_idx;
  always_comb begin
    stall = r2_q.ram && r2_q.idx == chk_idx;
    for (int k = 1; k <= int'(WnRedLatency); k++) begin
      if (c_q[k].ram && c_q[k].idx == chk_idx) stall = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Header check
  // --------------------------------------------------------------------------

  // The check reads the fields of the header, slot and group that it needs
  /* verilator lint_off UNUSEDSIGNAL */
  wn_red_hdr_t                        hdr;
  slot_t                              chk_slot;
  wn_red_group_t                      chk_grp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [WnRedGroupBits-1:0] chk_g;
  logic                               chk_gen_err;
  logic                               chk_root_err;
  logic                               chk_slot_err;
  logic                               chk_first;
  logic                               chk_mismatch;
  logic                               chk_ignore;
  logic                               chk_last;
  logic                               chk_writes;
  logic                               chk_ct;
  logic                               pick_any;
  logic                               chk_accept;
  logic                               chk_take;
  logic          [  WnRedSeqBits-1:0] chk_off;
  wn_resp_e                           chk_status;
  logic          [WnRedInputBits-1:0] chk_cnt;
  logic                               out_room;
  logic                               fwd_idle;

  assign hdr      = wn_red_hdr_t'(r1_data_q[WnHdrBits-1:0]);
  assign chk_g    = hdr.group;
  assign chk_idx  = idx_of(hdr.group, hdr.seq[SlotBits-1:0]);
  assign chk_slot = slot_q[chk_idx];
  assign chk_grp  = group_i[chk_g];
  assign chk_take = r1_valid_q && r1_head_q && !stall;

  always_comb begin
    chk_gen_err = !live[chk_g] || hdr.gen != gen_q[chk_g];
    chk_root_err = hdr.root_x != chk_grp.root_x || hdr.root_y != chk_grp.root_y;
    chk_off = hdr.seq - base_q[chk_g];
    chk_slot_err = !chk_grp.on_tree || ({24'b0, chk_off} >= 32'(Slots)) ||
        (chk_slot.busy && chk_slot.seq != hdr.seq) ||
        ((chk_slot.busy ? chk_slot.cnt : '0) >= chk_grp.inputs);
    chk_accept = !chk_gen_err && !chk_root_err && !chk_slot_err;
    chk_first = !chk_slot.busy;
    chk_mismatch = !chk_first && (hdr.addr != chk_slot.addr || hdr.bytes != chk_slot.bytes ||
                                  hdr.len != chk_slot.len);
    chk_ignore = chk_mismatch || resp_worse(hdr.resp, WnRespOkay);
    chk_cnt = (chk_first ? '0 : chk_slot.cnt) + 1'b1;
    chk_last = (chk_cnt == chk_grp.inputs);
    // A first input always writes its lanes, as absent when ignored
    chk_writes = chk_first || !chk_ignore;

    chk_status = chk_first ? WnRespOkay : chk_slot.status;
    if (resp_worse(hdr.resp, chk_status)) chk_status = hdr.resp;
    if (chk_mismatch && resp_worse(WnRespSlverr, chk_status)) chk_status = WnRespSlverr;

    // Cut-through: the last input's sums go to the output as they are made.
    // A done slot that waits takes the forwarder first, so inputs of one
    // group that arrive in every idle cycle never hold another group off.
    chk_ct = chk_accept && chk_last && chk_writes && hdr.len > WnLenBits'(1) && fwd_idle &&
        out_room && hdr.seq == next_q[chk_g] && (!chk_grp.is_root || set_any_q[chk_g]) &&
        !pick_any;
  end

  // --------------------------------------------------------------------------
  // Packet context, data flits in R1
  // --------------------------------------------------------------------------

  logic                       ctx_valid_q;  // ALU path
  logic                       ctx_ram_q;
  logic                       ctx_read_q;
  logic                       ctx_lanes_q;  // input lanes taken from the enables
  logic                       ctx_fin_q;
  logic                       ctx_ct_q;
  logic  [WnRedGroupBits-1:0] ctx_g_q;
  idx_t                       ctx_idx_q;
  logic  [      LineBits-1:0] ctx_line_q;
  logic                       in_read;
  addr_t                      in_raddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      ctx_ram_q   <= 1'b0;
      ctx_read_q  <= 1'b0;
      ctx_lanes_q <= 1'b0;
      ctx_fin_q   <= 1'b0;
      ctx_ct_q    <= 1'b0;
      ctx_g_q     <= '0;
      ctx_idx_q   <= '0;
      ctx_line_q  <= '0;
    end else begin
      if (chk_take) begin
        ctx_valid_q <= chk_accept && chk_writes;
        ctx_ram_q   <= chk_accept && chk_writes;
        ctx_read_q  <= chk_accept && !chk_first && !chk_ignore;
        ctx_lanes_q <= !chk_ignore;
        ctx_fin_q   <= chk_accept && chk_writes && chk_last && !chk_ct;
        ctx_ct_q    <= chk_ct;
        ctx_g_q     <= chk_g;
        ctx_idx_q   <= chk_idx;
        ctx_line_q  <= '0;
      end else begin
        if (r1_valid_q && !r1_head_q) ctx_line_q <= ctx_line_q + 1'b1;
        // An abort drops the rest of the packet; a cut-through copy finishes
        if (abort[ctx_g_q]) begin
          ctx_ram_q  <= 1'b0;
          ctx_read_q <= 1'b0;
          ctx_fin_q  <= 1'b0;
          if (!ctx_ct_q) ctx_valid_q <= 1'b0;
        end
      end
    end
  end

  assign in_read  = r1_valid_q && !r1_head_q && ctx_read_q;
  assign in_raddr = line_addr(ctx_idx_q, ctx_line_q);

  always_comb begin
    r1_pipe       = '0;
    r1_pipe.valid = r1_valid_q && !r1_head_q && ctx_valid_q;
    r1_pipe.ram   = r1_pipe.valid && ctx_ram_q;
    r1_pipe.fin   = r1_pipe.valid && ctx_fin_q && r1_tail_q;
    r1_pipe.ct    = r1_pipe.valid && ctx_ct_q;
    r1_pipe.tail  = r1_tail_q;
    r1_pipe.group = ctx_g_q;
    r1_pipe.idx   = ctx_idx_q;
    r1_pipe.waddr = in_raddr;
  end

  // An abort of its group keeps a flit from writing or finishing its slot
  function automatic pipe_t kill(input pipe_t entry, input logic [WnRedGroups-1:0] dead);
    pipe_t result;
    result = entry;
    if (dead[entry.group]) begin
      result.ram = 1'b0;
      result.fin = 1'b0;
    end
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_q <= '0;
      c_q  <= '0;
    end else begin
      r2_q   <= kill(r1_pipe, abort);
      c_q[1] <= kill(r2_q, abort);
      for (int k = 2; k <= int'(WnRedLatency); k++) c_q[k] <= kill(c_q[k-1], abort);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_pipe.valid) begin
      r2_old_q   <= ctx_read_q;
      r2_data_q  <= r1_data_q;
      r2_lanes_q <= ctx_lanes_q ? lanes_of(r1_be_q) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Accumulator array and adder
  // --------------------------------------------------------------------------

  logic              ram_we;
  addr_t             ram_waddr;
  logic  [Width-1:0] ram_wdata;
  logic              ram_re;
  addr_t             ram_raddr;
  logic  [Width-1:0] ram_rdata;
  logic              fwd_re;
  addr_t             fwd_raddr;
  logic              alu_valid;
  logic  [   FW-1:0] alu_sum;
  logic  [Lanes-1:0] alu_lanes;
  // The group of a write serves only the aborts on the way
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_t             wr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr        = c_q[WnRedLatency];
  assign ram_we    = wr.ram;
  assign ram_waddr = wr.waddr;
  assign ram_wdata = {alu_lanes, alu_sum};
  assign ram_re    = in_read || fwd_re;
  assign ram_raddr = in_read ? in_raddr : fwd_raddr;

  wn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_acc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  wn_red_op_e alu_op;
  assign alu_op = group_i[r2_q.group].op;

  wn_red_alu #(
      .Cfg(Cfg)
  ) u_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (r2_q.valid),
      .op_i       (alu_op),
      .old_i      (r2_old_q ? ram_rdata[FW-1:0] : '0),
      .old_lanes_i(r2_old_q ? ram_rdata[Width-1:FW] : '0),
      .in_i       (r2_data_q),
      .in_lanes_i (r2_lanes_q),
      .valid_o    (alu_valid),
      .sum_o      (alu_sum),
      .lanes_o    (alu_lanes)
  );

  // --------------------------------------------------------------------------
  // Output buffer
  // --------------------------------------------------------------------------

  logic                 out_data_push;
  logic [       FB-1:0] out_push_be;
  logic [       FW-1:0] out_push_data;
  logic                 out_hdr_push;
  logic [ImageBits-1:0] out_hdr_image;

  logic                 fwd_rdv;
  // Cut-through sums and forwarder reads never meet: a cut-through runs only
  // while the forwarder is otherwise idle
  assign out_data_push = (wr.valid && wr.ct) || fwd_rdv;
  assign out_push_be   = fwd_rdv ? be_of(ram_rdata[Width-1:FW]) : be_of(alu_lanes);
  assign out_push_data = fwd_rdv ? ram_rdata[FW-1:0] : alu_sum;

  wn_reduce_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .room_o          (out_room),
      .data_push_i     (out_data_push),
      .data_be_i       (out_push_be),
      .data_i          (out_push_data),
      .hdr_push_i      (out_hdr_push),
      .hdr_i           (out_hdr_image),
      .out_hdr_valid_o (out_hdr_valid_o),
      .out_hdr_ready_i (out_hdr_ready_i),
      .out_hdr_o       (out_hdr_o),
      .out_data_valid_o(out_data_valid_o),
      .out_data_ready_i(out_data_ready_i),
      .out_data_be_o   (out_data_be_o),
      .out_data_o      (out_data_o)
  );

  // --------------------------------------------------------------------------
  // Forwarder
  // --------------------------------------------------------------------------

  logic                             fwd_start;
  logic                             free_slot;
  logic        [WnRedGroupBits-1:0] free_g;
  idx_t                             free_idx;
  logic        [   WnRedGroups-1:0] ready;
  slot_t       [   WnRedGroups-1:0] next_slot;
  logic        [WnRedGroupBits-1:0] rr_q;
  logic        [WnRedGroupBits-1:0] pick_g;
  wn_red_hdr_t                      ct_job;
  wn_red_hdr_t                      pick_job;

  // Next done slot of each group, taken round robin over the groups from the
  // one after the last served
  always_comb begin
    for (int g = 0; g < int'(WnRedGroups); g++) begin
      next_slot[g] = slot_q[idx_of(WnRedGroupBits'(g), next_q[g][SlotBits-1:0])];
      ready[g]     = live[g] && next_slot[g].busy && next_slot[g].done && !next_slot[g].sent &&
          next_slot[g].seq == next_q[g];
    end
    pick_any = 1'b0;
    pick_g   = '0;
    for (int k = int'(WnRedGroups); k >= 1; k--) begin
      logic [WnRedGroupBits-1:0] g;
      g = rr_q + WnRedGroupBits'(k);
      if (ready[g]) begin
        pick_any = 1'b1;
        pick_g   = g;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rr_q <= '0;
    else if (fwd_start) rr_q <= pick_g;
  end

  always_comb begin
    ct_job         = '0;
    ct_job.seq     = hdr.seq;
    ct_job.group   = chk_g;
    ct_job.gen     = gen_q[chk_g];
    ct_job.len     = chk_first ? hdr.len : chk_slot.len;
    ct_job.addr    = chk_first ? hdr.addr : chk_slot.addr;
    ct_job.bytes   = chk_first ? hdr.bytes : chk_slot.bytes;
    ct_job.resp    = chk_status;

    pick_job       = '0;
    pick_job.seq   = next_q[pick_g];
    pick_job.group = pick_g;
    pick_job.gen   = gen_q[pick_g];
    pick_job.len   = next_slot[pick_g].len;
    pick_job.addr  = next_slot[pick_g].addr;
    pick_job.bytes = next_slot[pick_g].bytes;
    pick_job.resp  = next_slot[pick_g].status;
  end

  wn_reduce_fwd #(
      .Cfg(Cfg)
  ) u_fwd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_x_i    (tile_x_i),
      .tile_y_i    (tile_y_i),
      .harvest_i   (harvest_i),
      .group_i     (group_i),
      .ct_job_i    (ct_job),
      .pick_job_i  (pick_job),
      .abort_i     (abort),
      .set_any_i   (set_any_q),
      .ct_i        (chk_take && chk_ct),
      .ct_idx_i    (chk_idx),
      .ct_end_i    (wr.valid && wr.ct && wr.tail),
      .pick_valid_i(pick_any),
      .pick_idx_i  (idx_of(pick_g, next_q[pick_g][SlotBits-1:0])),
      .in_read_i   (in_read),
      .ram_we_i    (ram_we),
      .ram_waddr_i (ram_waddr),
      .re_o        (fwd_re),
      .raddr_o     (fwd_raddr),
      .rdv_o       (fwd_rdv),
      .room_i      (out_room),
      .hdr_push_o  (out_hdr_push),
      .hdr_o       (out_hdr_image),
      .idle_o      (fwd_idle),
      .start_o     (fwd_start),
      .free_o      (free_slot),
      .free_g_o    (free_g),
      .free_idx_o  (free_idx)
  );

  // --------------------------------------------------------------------------
  // Slot table and window updates
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      base_q <= '0;
      next_q <= '0;
    end else begin
      // Forwarding starts in sequence order
      if (chk_take && chk_ct) next_q[chk_g] <= next_q[chk_g] + 1'b1;
      else if (fwd_start) next_q[pick_g] <= next_q[pick_g] + 1'b1;
      if (fwd_start && !(chk_take && chk_ct))
        slot_q[idx_of(pick_g, next_q[pick_g][SlotBits-1:0])].sent <= 1'b1;

      // The last write of the last input completes its slot
      if (wr.fin) slot_q[wr.idx].done <= 1'b1;

      // An accepted input
      if (chk_take && chk_accept) begin
        slot_q[chk_idx].busy   <= 1'b1;
        slot_q[chk_idx].seq    <= hdr.seq;
        slot_q[chk_idx].cnt    <= chk_cnt;
        slot_q[chk_idx].status <= chk_status;
        if (chk_first) begin
          slot_q[chk_idx].addr  <= hdr.addr;
          slot_q[chk_idx].bytes <= hdr.bytes;
          slot_q[chk_idx].len   <= hdr.len;
          slot_q[chk_idx].done  <= 1'b0;
          slot_q[chk_idx].sent  <= 1'b0;
        end
        if (chk_last && (!chk_writes || hdr.len <= WnLenBits'(1) || chk_ct))
          slot_q[chk_idx].done <= 1'b1;
        if (chk_ct) slot_q[chk_idx].sent <= 1'b1;
      end

      // A slot is freed after its last packet, and the base passes it
      if (free_slot) begin
        slot_q[free_idx] <= '0;
        base_q[free_g]   <= base_q[free_g] + 1'b1;
      end

      // An abort clears every slot and counter of its group at once
      for (int g = 0; g < int'(WnRedGroups); g++) begin
        if (abort[g]) begin
          base_q[g] <= '0;
          next_q[g] <= '0;
          for (int s = 0; s < int'(Slots); s++) slot_q[g*Slots+s] <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o       <= '0;
      event_o.group <= chk_g;
      event_o.seq   <= hdr.seq;
      event_o.src_x <= hdr.src_x;
      event_o.src_y <= hdr.src_y;
      if (chk_take) begin
        if (chk_gen_err) event_o.kind[WnRedErrGen] <= 1'b1;
        else if (chk_root_err) event_o.kind[WnRedErrRoot] <= 1'b1;
        else if (chk_slot_err) event_o.kind[WnRedErrSlot] <= 1'b1;
        else if (chk_mismatch) event_o.kind[WnRedErrMismatch] <= 1'b1;
        event_o.valid <= !chk_accept || chk_mismatch;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (cfg_valid(Cfg) && Slots >= 4 && DataFlits >= 1 && Lanes * WnLaneBits == FW)
    else $fatal(1, "wn_reduce: configuration out of range");
  end

  // Counts never pass the inputs of the group
  logic count_ok;
  always_comb begin
    count_ok = 1'b1;
    for (int i = 0; i < int'(TblSize); i++) begin
      if (slot_q[i].busy && slot_q[i].cnt > group_i[i/Slots].inputs) count_ok = 1'b0;
    end
  end

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok);

  // A slot forwards only when done, and only once
  a_forward_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!fwd_start || (chk_take && chk_ct) ||
                    (next_slot[pick_g].done && !next_slot[pick_g].sent)) &&
                   (!(chk_take && chk_ct) || (chk_last && !(chk_slot.busy && chk_slot.sent))));

  // The adder pipeline runs in step with its control, and a cut-through
  // never meets a forwarder read
  a_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (alu_valid == wr.valid) && (!(wr.valid && wr.ct) || !fwd_idle) &&
                   !(wr.valid && wr.ct && fwd_rdv) && !(in_read && fwd_re));

  a_out_hdr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_hdr_valid_o && !out_hdr_ready_i |=> out_hdr_valid_o && $stable(
      out_hdr_o
  ));

  a_out_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_data_valid_o && !out_data_ready_i |=> out_data_valid_o && $stable(
      {out_data_be_o, out_data_o}
  ));
`endif

endmodule
