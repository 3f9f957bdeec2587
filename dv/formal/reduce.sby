# ============================================================================
# reduce.sby : reduction engine of one tile, 2x2 array
# ============================================================================

# The engine holds four slots per group, and packets have at most two flits
# (WN_FORMAL_DATA_FLITS=1). The group settings are free but held from the
# first cycle, so no group aborts. The operation is tied to the integer add,
# which leaves the FP32 adders and the sums out of the proof. One group and
# one sequence number, both free, are tracked.

# bmc checks every property with free backpressure on the output. bmc_prompt
# takes every output flit as soon as the consumer may, sends only packets
# with data, lets no input header fail its check, and adds the rule that the
# oldest sequence of the tracked group starts within 18 cycles once all its
# inputs are in. It enables only groups 0 and 1, both off the root. There a
# fair forwarder waits for the last write, one packet of the other group in
# flight and one more taken by round robin, about 16 cycles in all. cover
# shows a cut-through taken at the output, a forward that waited for output
# room, a cut-through of a last input held by the hazard rule, and a forward
# of three inputs with data.

[tasks]
bmc
bmc_prompt
cover

[options]
bmc: mode bmc
bmc: depth 20
bmc_prompt: mode bmc
bmc_prompt: depth 24
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3 -c
bmc_prompt: abc bmc3 -c
cover: smtbmc yices

[script]
~bmc_prompt: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . --top fv_reduce fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_fifo.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_split.sv wn_cdc_ramfifo.sv wn_red_fadd.sv wn_red_alu.sv wn_reduce_in.sv wn_reduce_out.sv wn_reduce_fwd.sv wn_reduce.sv fv_reduce_check.sv fv_reduce.sv
bmc_prompt: read_slang -D FORMAL -D WN_FORMAL_DATA_FLITS=1 -I . -G Prompt=1 --top fv_reduce fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wn_pkg.sv wn_fifo.sv wn_ram_1r1w.sv wn_route.sv wn_mc_route.sv wn_mc_split.sv wn_cdc_ramfifo.sv wn_red_fadd.sv wn_red_alu.sv wn_reduce_in.sv wn_reduce_out.sv wn_reduce_fwd.sv wn_reduce.sv fv_reduce_check.sv fv_reduce.sv
prep -top fv_reduce
memory_map
setundef -init -zero
opt -full
opt_clean -purge

[files]
wn_typedef.svh ../../rtl/include/wn_typedef.svh
../../rtl/macro_models/fakeregfile_32x46.sv
../../rtl/macro_models/fakeregfile_64x64.sv
../../rtl/macro_models/fakeregfile_128x64.sv
../../rtl/common/wn_pkg.sv
../../rtl/common/wn_fifo.sv
../../rtl/common/wn_ram_1r1w.sv
../../rtl/router/wn_route.sv
../../rtl/router/wn_mc_route.sv
../../rtl/ni/wn_mc_split.sv
../../rtl/ni/wn_cdc_ramfifo.sv
../../rtl/red/wn_red_fadd.sv
../../rtl/red/wn_red_alu.sv
../../rtl/red/wn_reduce_in.sv
../../rtl/red/wn_reduce_out.sv
../../rtl/red/wn_reduce_fwd.sv
../../rtl/red/wn_reduce.sv
fv_reduce_check.sv
fv_reduce.sv
