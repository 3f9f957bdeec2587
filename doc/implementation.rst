================================
Waratah-NoC Implementation
================================

1. Flow
=======

One tile (``wn_tile_top``, default configuration) is synthesized at the slow
corner with a 2,222 ps network clock and a 3,333 ps tile clock (``make
synth``). The same tile is laid out whole (``make pnr``) from the same
configuration and constraints (``syn/wn_tile.sdc``, ``syn/config.mk``), and
its routed netlist is compared with its RTL (``make eq``) and simulated
(``make gate``). A tile link port has 60 % of its cycle on either side and a
tile AXI or APB port half, and every port has minimum and maximum delays. A
unit can still be synthesized or laid out alone (``make synth-unit``, ``make
pnr-unit``), and its ports then have a quarter of the cycle on either side.
The tools that run each step are listed in ``tools/README.rst``.

2. Synthesis
============

The table below gives the synthesis estimate of the tile and the router
(``make synth``, ``make synth-unit UNIT=wn_router``). The first tile run
missed both clocks, on the target port's read path (tile clock) and on router
stage 1 (network clock). The read beats are now registered at the port and
the output port's admission outcomes are precomputed, and the second run
meets both clocks on the estimate of the layout. With multicast replication
and the reset guards the tile still meets both clocks on the estimate, but
the per-path report before repair lists router stage-1 paths up to 448 ps
short. Reading the input buffer at the offered VC and precomputing the
free-list, summary and admission outcomes took the worst path to 414 ps and
the total negative slack from 910 ns to 234 ns, at a smaller margin on the
estimate (known issues, item 1). The clk_noc column gives the estimate, with
the worst per-path slack before repair in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 14 19 19

   * - Design
     - Cells
     - Registers
     - Area (um2)
     - clk_noc slack
     - clk_tile slack
   * - wn_tile_top, first run
     - 404,061
     - 67,352
     - 75,980
     - -145 ps
     - -2,942 ps
   * - wn_tile_top, final
     - 356,198
     - 68,898
     - 71,874
     - +63 ps
     - met
   * - wn_tile_top, with multicast and resets
     - 360,214
     - 68,101
     - 72,181
     - +53 ps (per path -448 ps)
     - met
   * - wn_tile_top, stage 1 restructured
     - 368,766
     - not reported
     - 72,828
     - +9 ps (per path -414 ps)
     - met
   * - wn_tile_top, same RTL run again
     - 369,278
     - 67,653
     - 72,960
     - +12 ps (per path -456 ps)
     - met
   * - wn_tile_top, outcome per input
     - 383,420
     - 67,646
     - 74,809
     - +2 ps (per path -400 ps)
     - met
   * - wn_tile_top, default of two adaptive VCs and four shared packets,
       target port start decision registered
     - 422,517
     - 79,459
     - 83,734
     - -38 ps (per path -406 ps)
     - met (target port per path +517 ps)
   * - wn_tile_top, read applied to the input buffer lists on the next
       edge
     - 417,391
     - 79,579
     - 83,306
     - -10 ps (per path -553 ps)
     - met (estimate)
   * - wn_router
     - 77,497
     - 17,251
     - 17,176
     - +55 ps
     - none

The router was then restructured again. Each input's admission outcome at
each output is selected from the output port's table while the outputs
arbitrate, so the VC grant only picks one of five precomputed next states.
The candidate's priority and whether it asks at all are taken ahead of the
input arbiter, and the downstream VC of the stage-2 register is taken from
each input's offer before the switch grant. The table below gives the router
synthesized alone before and after (``make synth-unit UNIT=wn_router``), also
with the release of a downstream VC at its tail's switch grant and the
per-input switch order, alone and together with this change. The worst slack
and the total negative slack are those of the per-path report before repair.
The extra cells are mostly the outcome selects, one per input at each of the
four network outputs. The release first added a VC decode after the switch
grant to the busy bit and the admit flags. In the last row each output port
decodes every input's release VC ahead of the grant, and the transfer grant
only selects one of the decoded VCs. The worst path then ends in VC
allocation, and the output port paths are up to 91 ps short. The default
then moved to two adaptive VCs and four shared packets (Microarchitecture,
section 2), so every input has six VCs and a 90-word array. The router grows
by a third, and its worst path, from one input's header register through VC
and switch allocation to another input's VC count, is 177 ps short.

The tile was synthesized again (``make synth``) on the RTL before this
change and with the per-input outcomes, both without the release (rows "same
RTL run again" and "outcome per input" of the first table). Before the
change its worst paths end in the request router's output port admission
state, with 560 ns of total negative slack before repair. After it the worst
path is 400 ps short and the total is 458 ns, on paths that end in the input
buffers and the held-VC registers after the switch grant. None of the ten
worst ends in an output port.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 16 16 16

   * - Design
     - Cells
     - Area (um2)
     - Estimate slack
     - Worst slack
     - TNS
   * - wn_router, before
     - 77,091
     - 16,414
     - -37 ps
     - -289 ps
     - -104.1 ns
   * - wn_router, outcome per input
     - 85,838
     - 17,438
     - +23 ps
     - -100 ps
     - -1.0 ns
   * - wn_router, release at the switch grant
     - 78,004
     - 16,543
     - -30 ps
     - -201 ps
     - -39.5 ns
   * - wn_router, both
     - 86,717
     - 17,574
     - -53 ps
     - -129 ps
     - -23.4 ns
   * - wn_router, both, release per input
     - 87,129
     - 17,603
     - -5 ps
     - -122 ps
     - -3.0 ns
   * - wn_router, as above, default of two adaptive VCs and four shared
       packets
     - 118,470
     - 23,142
     - -38 ps
     - -177 ps
     - -56.3 ns
   * - wn_router, read applied to the lists on the next edge
     - 115,273
     - 22,846
     - +4 ps
     - -40 ps
     - -0.4 ns

The input buffer then took a granted read into its lists, counts and free
list one edge after the grant, from a registered pending-read flag, and the
grant only loads the front flags and packet summary of the read VC besides
the stage-2 and credit registers (Waratah-NoC Microarchitecture, section
3.2). The last row gives the router alone on that RTL. Nine of its ten worst
paths run from an output port's charge and credit registers through the
admission outcome table and the VC grant to the same port's admit flags
(``can_max``, ``can_one``). The tenth, 19 ps short, ends in an input
buffer's packet summary, which the grant selects. An equivalent rewrite of the logic of those flags gave a worst path 223 ps
short and 49.8 ns of total negative slack, so these figures move by that
much with the mapping and are no margin.

The tile synthesized on the same RTL (last row of the first table) misses
the network clock by 10 ps on the estimate, with 635 ns of total negative
slack over both clocks before repair. Its ten worst paths run from one
input's header register through VC allocation to an output port's admit
flags, busy bits and shared count and to the claim registers of VC
allocation. None ends in an input buffer, where the worst paths ended before.
The per-path report lists only the ten worst endpoints, so the tile clock
has no per-path figure in this run.

2.1 Tile by unit
----------------

The table below divides the tile of the row "default of two adaptive VCs and
four shared packets" among its units. That is the RTL laid out in section 3,
before the read was applied on the next edge. ``make synth`` writes the same
table for the current RTL to ``build/syn/wn_tile_top/breakdown.txt``.
Registers and macros are counted by their instance names. The netlist is
flat, so a combinational cell is counted in the unit that most of its loads
belong to, and the cells that only drive tile outputs are counted at the top
level. The crossings row includes the QoS regulators, which sit in the
injection path. The links have no stages at the default and no cells.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Unit
     - Cells
     - Area (um2)
     - Registers
     - Macros
   * - request router, input buffers
     - 68,328
     - 16,906
     - 16,385
     - 25
   * - request router, rest
     - 50,943
     - 6,315
     - 3,026
     - 0
   * - response router, input buffers
     - 60,697
     - 15,981
     - 15,890
     - 25
   * - response router, rest
     - 42,959
     - 5,372
     - 2,473
     - 0
   * - initiator port, reorder buffer
     - 33,784
     - 7,114
     - 7,297
     - 8
   * - initiator port, rest
     - 28,931
     - 4,144
     - 5,721
     - 0
   * - target port
     - 57,163
     - 11,210
     - 8,186
     - 22
   * - clock crossings
     - 67,631
     - 14,723
     - 17,682
     - 53
   * - register block
     - 9,131
     - 1,688
     - 2,795
     - 0
   * - reset synchronizers
     - 6
     - 2
     - 4
     - 0
   * - tile top level
     - 2,944
     - 279
     - 0
     - 0
   * - tile
     - 422,517
     - 83,734
     - 79,459
     - 133

3. Layout
=========

The tile (``wn_tile_top``) is laid out whole at the default configuration by
``make pnr``, in the stock OpenROAD flow, from ``syn/config.mk`` and
``syn/wn_tile.sdc``. The network clock (2,222 ps) and the tile clock
(3,333 ps) are in asynchronous groups, and every port has the minimum and
maximum delays of section 1. Setup is signed off at the slow corner (WC) and
hold at the fast corner (BC). The 133 register-file macros are placed by the
flow's macro placer with a 2 um halo.

3.1 Floorplan
-------------

The die is 440 um by 440 um, with the core 5 um inside each edge. The tile is
square so that it abuts its neighbours in the array, and each link sits on the
edge that faces its neighbour (``syn/wn_tile_pins.tcl``, read by the
floorplan step). A link bus such as ``req_out_flit_o`` is flattened with port
1 in its low bits, so each port owns one quarter of the bus. The pin edges are
listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Edge
     - Pins
   * - east (right), whole edge
     - port 1 of ``req_out_flit_o``, ``req_in_flit_i``, ``req_out_credit_i``,
       ``req_in_credit_o`` and of the four ``rsp_`` buses
   * - west (left), whole edge
     - port 2 of the same eight buses
   * - north (top), whole edge
     - port 3 of the same eight buses
   * - south (bottom), west 30 %
     - port 4 of the same eight buses
   * - south (bottom), east 70 %
     - ``ini_req_i``, ``ini_resp_o``, ``targ_req_o``, ``targ_resp_i``,
       ``apb_req_i``, ``apb_resp_o``, ``irq_o``, both clocks and resets,
       ``tile_x_i`` and ``tile_y_i``

Each link edge carries 1,200 pins and the tile side 2,581. Pins take every
second track of M4 and M5. The pin placer orders the pins along an edge, and
the order is not mirrored between opposite edges, so abutted tiles still
need a short wire between a pin and its partner.

The reset trees are not buffered until placement, and their recovery and
removal checks fail by tens of nanoseconds at the floorplan step. The
asynchronous register pins are therefore left out of the floorplan repair
only (``syn/floorplan_pre.tcl``), and the exception is taken back before the
constraints pass to placement (``syn/floorplan_post.tcl``). Every later step
and the sign-off time them.

3.2 Sign-off checks
-------------------

After the final report of the flow, ``syn/signoff.tcl`` writes
``6_signoff.txt``, and ``make pnr`` passes only on its ``signoff PASS`` line.
The run fails on any of the following:

- a negative worst setup slack of either clock at WC;
- a negative worst hold slack of either clock at BC;
- a negative recovery slack at WC or removal slack at BC;
- a clock without timing paths at a corner;
- any entry in the detailed router's DRC report, or a missing report;
- a signal net of two or more pins without a wire.

3.3 Results
-----------

The figures below are those of the one ``make pnr`` run of the whole tile,
on the RTL of the synthesis row "default of two adaptive VCs and four shared
packets" (section 2). The run used four threads at low priority on a shared
machine. Detailed routing did not converge and was stopped after 27 minutes,
in its eleventh pass, with 5,074 violations left, so the layout has no
sign-off. The timing figures were therefore read from the flow's database
after global routing, with global-route parasitics, by the sign-off script
of section 3.2 and the timing reports, and they are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure (``make pnr``, after global routing)
     - Value
   * - die
     - 440 um x 440 um
   * - cells, without fill and tap cells
     - 573,851, of which 133 macros
   * - cell area, macros included
     - 98,911 um2
   * - core utilization
     - 53.5 %
   * - clk_noc setup at WC, worst slack and total
     - -248.3 ps, -102.2 ns
   * - clk_tile setup at WC, worst slack and total
     - +29.6 ps, 0 ns
   * - hold at BC, worst slack (clk_noc, clk_tile)
     - +8.2 ps, +9.3 ps
   * - recovery at WC and removal at BC, worst slack
     - +532.6 ps, +54.9 ps
   * - wire length, global route
     - 6,324,521 um
   * - detailed router violations when stopped
     - 5,074 (eleventh pass)
   * - run time to the end of global routing
     - 58 minutes
   * - largest resident memory (detailed routing)
     - 8.4 GB

The synthesized netlist had 422,517 cells. The rest are 75,023 hold buffers
added with the clock trees and 15,883 more after global routing, 10,738 tie
cells, and the clock trees and repair buffers. The run times of the
steps were 4.3 minutes for the floorplan, 3.6 for macro placement, 13.2 for
placement, 18.3 for the clock trees and 18.3 for global routing.

The ten worst endpoints of the network clock are nine outputs of
``rsp_out_flit_o`` of the south port (required at 889 ps, arriving at up to
1,137 ps) and one ``in_word_q`` register of the response router's west input
buffer. The clock tree delay of about 520 ps at WC is counted at the launch
of a port path but not at its capture, because the port delays are taken
against the ideal clock. The same delay makes every link input a hold
violation against its 20 ps minimum input delay, which is why the hold
repair added about 91,000 buffers. In the array the neighbour's flip-flop has
the same tree delay, so these paths are short by the constraints rather than
by the logic. The tile clock meets setup with 29.6 ps to spare.

In the violation report of the fifth pass, 4,928 of the 6,505 entries are
spacing violations on M4 against fixed shapes, spread over the die, 884 are
same-net spacing, 352 are shorts and 341 are metal spacing.

3.4 Equivalence
---------------

``make eq`` compares the routed netlist of ``make pnr`` with the RTL it was
synthesized from, with the register-file macros compared at their pins, and
passes only on exit 0. Because detailed routing did not finish, the check was
run on the netlist of section 3.5 (573,851 cells) against the reference of
the synthesis run, with a wall budget of 30 minutes. It ended undecided
(exit 2) when the budget ran out, after 1,095 seconds of processor time and
up to 6.5 GB, before any compare point was compared. The synthesis stages given
as hints were not used, because the checker ran out of its share of time and
memory before it reached them. The tile
netlist is therefore not proved equal to its RTL. The gate-level tests of
section 3.5 compare it with the RTL in simulation only.

3.5 Gate-level tests
--------------------

``make gate`` runs two tests of the routed netlist (``6_final.v``, or the
file named by ``GATE_NETLIST``), with the
platform's cell models without their timing and the macro models of
``rtl/macro_models``. In the first (``gate-reset``) the tile runs alone in
the four-state simulator. Every register starts unknown, the inputs are
idle, and both resets are asserted for 16 tile cycles and then released.
From the fourth tile cycle of reset on, every valid and ready output of the
tile (the flit valid and credit valid of each link, the AXI handshakes,
``pready`` and ``irq_o``) must be known in every cycle of its own clock, for
200 network cycles after the release.

Detailed routing did not finish (section 3.3), so the routed netlist of
these runs was written from the flow's database after global routing
(573,851 cells with the clock trees and hold buffers). Detailed routing adds
wires, and at most antenna diodes without logic, so the logic of this
netlist is that of a finished layout.

In the second (``gate-top``) the default 8x8 array is built with tile 36 (the
middle tile, x = 4, y = 4) replaced by the netlist. An RTL copy of the tile
runs beside it on the same inputs, so the testbench probes keep their paths,
and its outputs are compared with those of the netlist in every cycle (each
payload while its valid is asserted). The harness is two-state, so every
seed (``GATE_SEEDS``, 1 to 3 by default) starts both tiles from its own
random register values, and a difference after reset shows a register that
leaves reset unknown. The test ``gate_tile`` sends a write and a read from
every tile to itself, its four neighbours and the far tile, 16-beat bursts
from and to tile 36, and 256-byte broadcasts from tile 36 and from
tile 0, and reads every broadcast back.

The results are given in the table below. Both tests also passed on the
synthesized netlist (seeds 1 and 2 of ``gate-top``). No control output was
unknown and the netlist tile never differed from its RTL copy, so no reset
fault was found.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test (``make gate``)
     - Result on the netlist after global routing
   * - ``gate-reset``
     - pass, 0 unknown controls in 228 network and 152 tile cycles
   * - ``gate-top``, seeds 1, 2 and 3
     - pass, 840 transactions and 1,542 network cycles each, 0 differences
       from the RTL tile

The 8x8 build with the netlist tile took 17.5 minutes and 3.4 GB, and each
seed about 20 minutes at low priority on the shared machine.

4. Throughput
=============

Accepted throughput is measured by ``make perf`` on the 8x8 request network of
the perf8x8 build, which ties the tile clock to the network clock and leaves
the design's assertions out. Every tile writes 256-byte packets (nine flits)
for 3,000 warm-up cycles, and the packets that reach their targets in the next
20,000 cycles are counted (``perf_uniform`` on seed 20, ``perf_transpose`` on
seed 21). The targets are 0.6 flits per tile per cycle for uniform traffic
and 0.45 for transpose traffic.

Over the same window the testbench's stall monitor gives every cycle of each
router output, of the injection port and of the ejection port exactly one
cause, read from the router's stage-1 state, and gives every tile cycle of the
initiator's write path one cause. The harness checks that each port was
counted in every cycle of the window, and a test whose count differs fails.
``make perf`` prints the share of each cause after the throughput figures.
The causes of a network port are listed in the table below. A cycle counts
as a flit sent or a held VC before any waiting header is looked at, and a
header that fits counts before one that finds no room or a busy VC.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cause
     - Cycle of an output (or the injection port) in which
   * - flit sent
     - a flit won the switch for this output
   * - VC held, input served another VC
     - a packet holds a downstream VC of the output, but its input read
       another VC or the packet's next flit has not arrived
   * - no packet wants the output
     - no waiting header has the output among its candidates
   * - header fits, lost allocation
     - a waiting header can take a VC of the output but was not sent: its
       input offered another header, it took another output, it lost the
       output to another input, or it was admitted while its input read a
       held VC
   * - VC free, no room for the whole packet
     - a usable downstream VC is not busy, but its reservation and the shared
       space cannot take the whole packet
   * - downstream VC busy
     - every usable downstream VC is busy with another packet, including the
       cycle in which a VC stays busy while its tail is in stage 2
   * - credits in flight, claims, other
     - the VC is claimed by another header, or an injected header was
       admitted and leaves in the next cycle

4.1 Results
-----------

The builds measured are given in the table below. The default build is
perf8x8, and the other rows are measured with ``make perf
PERF_CONFIG=<build>`` (perf8x8a1, perf8x8a2, perf8x8a2b3), which CI does not
run. The first row was measured on the router before the allocation change,
whose inputs matched perf8x8a1. The highlights are shares of X-link cycles,
with Y links, injection or the initiator named where they are quoted.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - Build
     - Uniform
     - Transpose
     - Breakdown highlights (uniform)
   * - one adaptive VC, two shared packets, VC released when the tail is
       sent
     - 0.442
     - 0.466
     - flit sent 0.442, VC free but no room 0.400 (Y 0.370), input served
       another VC 0.085 (next flit not arrived 0.020), no packet wants the
       output 0.060 (Y 0.111), tail still in stage 2 0.006 (ejection 0.030);
       injection finds no room 0.509, initiator crossing full 0.815
   * - VC released at the tail's switch grant, per-input switch order moved
       on a tail or after ``max_pkt`` reads (perf8x8a1)
     - 0.472
     - 0.510
     - flit sent 0.473, no room 0.396 (Y 0.364), input served another VC
       0.061 (next flit not arrived 0.014), no packet wants the output 0.060
       (Y 0.108), tail still in stage 2 0.000; injection finds no room
       0.480, initiator crossing full 0.806
   * - as above, two adaptive VCs (perf8x8a2)
     - 0.546
     - not run
     - flit sent 0.545, no room 0.332 (Y 0.327), input served another VC
       0.090, no packet wants the output 0.021 (Y 0.037); injection finds
       no room 0.328, initiator reorder slots full 0.268 and crossing full
       0.568
   * - two adaptive VCs, three shared packets (perf8x8a2b3)
     - 0.621
     - not run
     - flit sent 0.621, no room 0.215 (Y 0.173), input served another VC
       0.124 (Y 0.138), no packet wants the output 0.027; initiator reorder
       slots full 0.512
   * - two adaptive VCs, four shared packets, the default (perf8x8)
     - 0.662
     - 0.519
     - flit sent 0.662, no room 0.124 (Y 0.061), input served another VC
       0.161 (Y 0.180), no packet wants the output 0.041 (Y 0.086);
       injection finds no packet 0.253, initiator reorder slots full 0.583
       and crossing full 0.243
   * - the default, granted read applied to the input buffer lists on the
       next edge (perf8x8)
     - 0.662
     - 0.519
     - every share as in the row above

On transpose traffic the second build carries a flit in 61 % of link cycles
(56 % before), and the wait for room falls from 22 % to 20 % of X-link cycles.
On the third build and on the default the zero-load latency test
(``perf_latency``) meets 3H + 6 at every distance from 0 to 8 hops, for reads,
one-word writes and full 256-byte writes. It still does so with the granted
read applied on the next edge, and a broadcast from each of the 64 tiles
(``perf_broadcast``) then crosses 63 links and reaches its last tile 48
cycles after the last W. That change moves no grant or credit, and the
throughput figures and every share of the breakdown are the same as before
it (last two rows).

4.2 Where the cycles go
-----------------------

On the first build a link carries a flit in 44 % of its cycles. In 40 % of
X-link cycles (37 % of Y-link cycles) a header waits for a downstream VC that
is free but cannot take a whole packet. Such a buffer is full because the
packets in it are blocked in turn, so the back pressure reaches the sources:
the injection port finds no room in half of its cycles and the initiator's
header crossing is full in 82 % of tile cycles. Outputs that no packet wants
while the buffers are full (6 % of X-link and 11 % of Y-link cycles) are
head-of-line blocking, because with one adaptive VC every adaptive packet of
an input waits in one list behind its front packet. A held VC whose input
served another VC costs 8.5 %, of which 2 % is a packet whose next flit has
not arrived. The cycle in which a VC stays busy while its tail is in stage 2
costs 0.6 % of X-link and 3 % of ejection cycles. No header found every
usable VC busy with another packet, claims took no cycles, and the allocators
lost about 1 % to each other.

4.3 Router change
-----------------

The breakdown bounds what each change can recover. Releasing a VC at its
tail's switch grant can only remove the tail cycle (0.6 %), and moving the
switch order of an input only on a tail or after ``max_pkt`` reads shortens
the time a held VC waits for its input (8.5 %). Together they raise uniform
throughput from 0.442 to 0.472. The tail cycle is gone and the held VC loss
falls to 6.1 %, but the wait for room stays at 40 %, so neither change
reaches the main loss.

A second adaptive VC attacks the head-of-line blocking and raises uniform
throughput to 0.546. The wait for room falls to 33 %, and outputs that no
packet wants fall to 2 % of X-link and 4 % of Y-link cycles. With two lists
per input the shared space becomes the limit, so a third and a fourth shared
packet raise uniform throughput to 0.621 and 0.662, and the wait for room
falls to 12 % of X-link cycles. The 72-, 81- and 90-word arrays take the same
five macros of 128x64 (Microarchitecture, section 2), so the default takes
four shared packets. The largest losses are then a held VC whose input reads
another of its VCs (16 % of X-link and 18 % of Y-link cycles), which is the
limit of one read per input per cycle, and the initiator, whose 32 write
reorder slots are all in use in 58 % of tile cycles.
