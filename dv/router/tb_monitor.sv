// ============================================================================
// tb_monitor.sv : flit checker on one router output
// ============================================================================

module tb_monitor
  import wn_pkg::*;
  import tb_router_pkg::*;
#(
    parameter wn_cfg_t     Cfg    = WnCfgDefault,
    parameter type         flit_t = logic,
    parameter int unsigned X      = 0,
    parameter int unsigned Y      = 0,
    parameter int unsigned Port   = 0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input flit_t      flit_i,
    input wn_credit_t credit_i
);

  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam int unsigned FlitWidth = Cfg.flit_width;
  localparam bit Exists = port_exists(Cfg, Port);
  localparam int unsigned UnicastVcs = Cfg.vc_adaptive + 2 * Cfg.vc_escape;
  // With reduction the local output has VC 1 for partials beside VC 0
  localparam bit RedVc = Cfg.red_slots != 0;

  // --------------------------------------------------------------------------
  // Per-VC packet in progress
  // --------------------------------------------------------------------------

  bit          open_q [NumVcs];
  int unsigned id_q   [NumVcs];
  int unsigned idx_q  [NumVcs];

  // Flits sent minus credits the downstream buffer has returned, per VC.
  // This bounds the downstream occupancy from above and never exceeds what
  // the output has charged, so it must obey the admission limits.
  int unsigned charged[NumVcs];

  function automatic string where();
    return $sformatf("router (%0d,%0d) port %0d", X, Y, Port);
  endfunction

  function automatic void check_contents(input int unsigned id, input int unsigned idx,
                                         input flit_t flit);
    logic    [        511:0] wide;
    logic    [         63:0] be_wide;
    logic    [FlitWidth-1:0] expect_data;
    logic    [FlitWidth-1:0] got_data;
    wn_hdr_t                 hdr;
    wide        = data_pattern(id, idx);
    be_wide     = be_pattern(id, idx);
    expect_data = wide[FlitWidth-1:0];
    got_data    = flit.data;
    if (idx == 0) begin
      hdr = make_hdr(id, '0);
      if (db[id].mcast) begin
        hdr.mc    = '0;
        hdr.dst_x = '0;
        hdr.dst_y = '0;
      end
      expect_data[WnHdrBits-1:0] = hdr;
      hdr                        = wn_hdr_t'(flit.data[WnHdrBits-1:0]);
      hdr.route                  = '0;
      if (db[id].mcast) begin
        hdr.mc    = '0;
        hdr.dst_x = '0;
        hdr.dst_y = '0;
      end
      got_data[WnHdrBits-1:0] = hdr;
      // A multicast header carries its row map above the header, and the
      // crossbar rewrites it per output
      if (db[id].mcast) begin
        expect_data[FlitWidth-1:WnHdrBits] = '0;
        got_data[FlitWidth-1:WnHdrBits]    = '0;
      end
    end
    if (got_data != expect_data) begin
      tb_error($sformatf(
               "%s: packet %0d flit %0d data mismatch\n  got    %h\n  expect %h",
               where(),
               id,
               idx,
               got_data,
               expect_data
               ));
    end
    if (flit.be != be_wide[FlitWidth/8-1:0] && !(idx == 0 && db[id].mcast)) begin
      tb_error($sformatf(
               "%s: packet %0d flit %0d byte enables %h, expected %h",
               where(),
               id,
               idx,
               flit.be,
               be_wide[FlitWidth/8-1:0]
               ));
    end
    if (flit.head != (idx == 0)) begin
      tb_error($sformatf("%s: packet %0d flit %0d head bit %0b", where(), id, idx, flit.head));
    end
    if (flit.tail != (idx == db[id].len - 1)) begin
      tb_error(
          $sformatf(
          "%s: packet %0d flit %0d of %0d tail bit %0b", where(), id, idx, db[id].len, flit.tail));
    end
  endfunction

  function automatic void mc_end(input int unsigned id);
    if (single_mode) mc_tail(id, Port);
    else if (Port == WnPortLocal) mc_eject_tail(Cfg, id, X, Y);
  endfunction

  function automatic void check_space();
    int unsigned over;
    int unsigned total;
    over  = 0;
    total = 0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      total += charged[v];
      if (charged[v] > max_pkt(Cfg)) begin
        if (v >= UnicastVcs) begin
          tb_error($sformatf(
                   "%s: multicast VC %0d has %0d flits outstanding", where(), v, charged[v]));
        end
        over += charged[v] - max_pkt(Cfg);
      end
    end
    if (over > shared_flits(Cfg)) begin
      tb_error($sformatf(
               "%s: %0d shared flits outstanding, %0d exist", where(), over, shared_flits(Cfg)));
    end
    if (total > buf_depth(Cfg)) begin
      tb_error($sformatf("%s: %0d flits outstanding, buffer %0d", where(), total, buf_depth(Cfg)));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVcs; v++) charged[v] = 0;
    end else if (Port != WnPortLocal) begin
      if (credit_i.valid) begin
        if (credit_i.vc >= NumVcs || charged[credit_i.vc] == 0) begin
          tb_error($sformatf("%s: credit for VC %0d without a flit", where(), credit_i.vc));
        end else begin
          charged[credit_i.vc]--;
        end
      end
      if (flit_i.valid && flit_i.vc < NumVcs) begin
        charged[flit_i.vc]++;
        check_space();
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    int unsigned vc;
    int unsigned id;
    wn_hdr_t     hdr;
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        open_q[v] = 1'b0;
        id_q[v]   = 0;
        idx_q[v]  = 0;
      end
    end else if (flit_i.valid) begin
      if (!Exists) begin
        tb_error($sformatf("%s: flit on a port without a link", where()));
      end else begin
        // The ejection side has one VC whatever the flit carries, and with
        // reduction a second one, VC 1, that only partials take
        vc = (Port == WnPortLocal && !RedVc) ? 0 : flit_i.vc;
        if (Port == WnPortLocal && RedVc && vc > 1) begin
          tb_error($sformatf("%s: flit on local VC %0d", where(), vc));
        end
        if (Port == WnPortLocal && RedVc && vc <= 1 && open_q[1-vc]) red_interleaved++;
        if (vc >= NumVcs) begin
          tb_error($sformatf("%s: flit on VC %0d out of range", where(), vc));
        end else begin
          if (Port != WnPortLocal) link_flit(Cfg, Port, vc);

          if (flit_i.head) begin
            hdr = wn_hdr_t'(flit_i.data[WnHdrBits-1:0]);
            id  = hdr.addr;
            if (open_q[vc]) begin
              tb_error(
                  $sformatf(
                  "%s: header of packet %0d inside packet %0d on VC %0d", where(), id, id_q[vc], vc
                  ));
            end
            open_q[vc] = 1'b0;
            if (Port == WnPortLocal && RedVc && db.exists(id)) begin
              if ((vc == 1) != (db[id].ptype == WnPktRedPartial)) begin
                tb_error($sformatf("%s: packet %0d of type %0d ejected on VC %0d", where(), id,
                                   db[id].ptype, vc));
              end
              if (partial_pct != 0 && vc == 1) red_vc1_heads++;
              if (partial_pct != 0 && vc == 0) red_vc0_heads++;
            end
            if (db.exists(id) && db[id].ptype == WnPktRedResult) result_heads++;
            if (verbose) begin
              $display("cycle %0d: %s header %0d VC %0d len %0d qos %0b", cycle, where(), id, vc,
                       hdr.len, hdr.qos_high);
            end
            if (db.exists(id)) begin
              check_contents(id, 0, flit_i);
              if (trace_flits) flit_out_log.push_back('{cycle: cycle, id: id, idx: 0});
              if (db[id].mcast && single_mode) mc_head(Cfg, id, X, Y, Port, vc);
              else if (db[id].mcast && Port == WnPortLocal) mc_eject_head(Cfg, id, X, Y);
              else if (db[id].mcast) mc_link_head(Cfg, id, X, Y, Port, vc);
              else if (Port == WnPortLocal) eject_head(id, X, Y);
              else link_head(Cfg, id, X, Y, Port, vc, hdr.route);
              if (db[id].len > 1) begin
                open_q[vc] = 1'b1;
                id_q[vc]   = id;
                idx_q[vc]  = 1;
              end else if (db[id].mcast) begin
                mc_end(id);
              end else if (Port == WnPortLocal) begin
                eject_tail(Cfg, id);
              end else begin
                link_tail(id, Port);
              end
            end else begin
              tb_error($sformatf("%s: header of unknown packet %0d", where(), id));
            end
          end else if (!open_q[vc]) begin
            tb_error($sformatf("%s: body flit on idle VC %0d", where(), vc));
          end else begin
            id = id_q[vc];
            check_contents(id, idx_q[vc], flit_i);
            if (trace_flits) flit_out_log.push_back('{cycle: cycle, id: id, idx: idx_q[vc]});
            idx_q[vc]++;
            if (idx_q[vc] == db[id].len || flit_i.tail) begin
              open_q[vc] = 1'b0;
              if (db[id].mcast) mc_end(id);
              else if (Port == WnPortLocal) eject_tail(Cfg, id);
              else link_tail(id, Port);
            end
          end
        end
      end
    end
  end

endmodule
