# ============================================================================
# M077.sby : widened RAM slice on wn_reduce's output data
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Original and mutated engine in a wrapper that gives it the flit type. The
# accumulator RAM is cut out, its inputs compared and its read data shared,
# and the FIFO stores are mapped to flops. Every register is then cut into a
# shared input and a compared output, so next states and outputs must agree
# from any state.
read_slang --keep-hierarchy -Iinclude -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_fifo.sv wn_ram_1r1w.sv wn_red_fadd.sv wn_red_alu.sv wn_reduce_in.sv wn_cdc_ramfifo.sv wn_reduce_out.sv wn_route.sv wn_mc_route.sv wn_mc_split.sv wn_reduce_fwd.sv gold/wn_reduce.sv equiv_reduce.sv --top equiv_reduce
hierarchy -top equiv_reduce
setattr -mod -set keep_hierarchy 1 *.u_acc
flatten
expose -evert equiv_reduce/t:*.u_acc
memory
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff equiv_reduce/t:$dff
opt_clean
hierarchy -top equiv_reduce
rename equiv_reduce gold
design -stash gold

read_slang --keep-hierarchy -Iinclude -DSYNTHESIS fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_fifo.sv wn_ram_1r1w.sv wn_red_fadd.sv wn_red_alu.sv wn_reduce_in.sv wn_cdc_ramfifo.sv wn_reduce_out.sv wn_route.sv wn_mc_route.sv wn_mc_split.sv wn_reduce_fwd.sv gate/wn_reduce.sv equiv_reduce.sv --top equiv_reduce
hierarchy -top equiv_reduce
setattr -mod -set keep_hierarchy 1 *.u_acc
flatten
expose -evert equiv_reduce/t:*.u_acc
memory
opt_clean
async2sync
dffunmap
splitcells
splitnets -driver
opt_clean
autoname
expose -evert-dff equiv_reduce/t:$dff
opt_clean
hierarchy -top equiv_reduce
rename equiv_reduce gate
design -stash gate

# Shared inputs, equal outputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
chformal -lower
# Both copies hold the same x constants, from the branches and fields that
# the RTL leaves open. They are taken as zero in both, because left free each
# copy would pick its own value for one and the same x.
setundef -zero
opt_clean

[file equiv_reduce.sv]
`include "wn_typedef.svh"

module equiv_reduce
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    localparam int unsigned FW       = Cfg.flit_width,
    localparam int unsigned FlitBits = 3 + WnVcBits + FW / 8 + FW
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [WnCoordBits-1:0] tile_x_i,
    input  logic          [WnCoordBits-1:0] tile_y_i,
    input  wn_harvest_t                     harvest_i,
    input  wn_red_group_t [WnRedGroups-1:0] group_i,
    input  logic          [   FlitBits-1:0] part_flit_i,
    output logic                            part_credit_o,
    input  logic                            loc_valid_i,
    output logic                            loc_ready_o,
    input  logic                            loc_head_i,
    input  logic                            loc_tail_i,
    input  logic          [       FW/8-1:0] loc_be_i,
    input  logic          [         FW-1:0] loc_data_i,
    output logic                            out_hdr_valid_o,
    input  logic                            out_hdr_ready_i,
    output logic          [    FW+FW/8-1:0] out_hdr_o,
    output logic                            out_data_valid_o,
    input  logic                            out_data_ready_i,
    output logic          [       FW/8-1:0] out_data_be_o,
    output logic          [         FW-1:0] out_data_o,
    output wn_red_event_t                   event_o
);

  `WN_TYPEDEF_FLIT(flit_t, FW)

  wn_reduce #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_x_i        (tile_x_i),
      .tile_y_i        (tile_y_i),
      .harvest_i       (harvest_i),
      .group_i         (group_i),
      .part_flit_i     (flit_t'(part_flit_i)),
      .part_credit_o   (part_credit_o),
      .loc_valid_i     (loc_valid_i),
      .loc_ready_o     (loc_ready_o),
      .loc_head_i      (loc_head_i),
      .loc_tail_i      (loc_tail_i),
      .loc_be_i        (loc_be_i),
      .loc_data_i      (loc_data_i),
      .out_hdr_valid_o (out_hdr_valid_o),
      .out_hdr_ready_i (out_hdr_ready_i),
      .out_hdr_o       (out_hdr_o),
      .out_data_valid_o(out_data_valid_o),
      .out_data_ready_i(out_data_ready_i),
      .out_data_be_o   (out_data_be_o),
      .out_data_o      (out_data_o),
      .event_o         (event_o)
  );

endmodule

[files]
include/wn_typedef.svh rtl/include/wn_typedef.svh
fakeregfile_32x46.sv rtl/macro_models/fakeregfile_32x46.sv
fakeregfile_64x64.sv rtl/macro_models/fakeregfile_64x64.sv
fakeregfile_128x64.sv rtl/macro_models/fakeregfile_128x64.sv
wn_pkg.sv rtl/common/wn_pkg.sv
wn_fifo.sv rtl/common/wn_fifo.sv
wn_ram_1r1w.sv rtl/common/wn_ram_1r1w.sv
wn_red_fadd.sv rtl/red/wn_red_fadd.sv
wn_red_alu.sv rtl/red/wn_red_alu.sv
wn_reduce_in.sv rtl/red/wn_reduce_in.sv
wn_cdc_ramfifo.sv rtl/ni/wn_cdc_ramfifo.sv
wn_reduce_out.sv rtl/red/wn_reduce_out.sv
wn_route.sv rtl/router/wn_route.sv
wn_mc_route.sv rtl/router/wn_mc_route.sv
wn_mc_split.sv rtl/ni/wn_mc_split.sv
wn_reduce_fwd.sv rtl/red/wn_reduce_fwd.sv
gold/wn_reduce.sv rtl/red/wn_reduce.sv
gate/wn_reduce.sv gate/rtl/red/wn_reduce.sv
