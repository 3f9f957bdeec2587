================================
Waratah-NoC Implementation
================================

1. Flow
=======

One tile (``wn_tile_top``, default configuration) is synthesized at the slow
corner with a 2,222 ps network clock and a 3,333 ps tile clock (``make
synth``). The tile is past 40,000 cells, so layout takes the router, its units
and the register block one by one (``make pnr``), from the same configuration
and constraints (``syn/wn_tile.sdc``, ``syn/config.mk``). A unit port has a
quarter of its cycle on either side, a tile link port 60 % and a tile AXI or
APB port half, and every port has minimum and maximum delays. Each
synthesized and routed unit netlist is compared with its RTL (``make eq``).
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

3. Layout
=========

Each unit below was routed with no router DRC violation and no open net. The
table gives the worst slack after extraction at both corners (``make pnr``).

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Unit
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - wn_inbuf
     - 897 ps
     - 59 ps
     - 1,290 ps
     - 17 ps
   * - wn_outport
     - 510 ps
     - 29 ps
     - 1,115 ps
     - 18 ps
   * - wn_vcalloc
     - 65 ps
     - 44 ps
     - 598 ps
     - 25 ps
   * - wn_swalloc
     - 413 ps
     - 81 ps
     - 773 ps
     - 38 ps
   * - wn_xbar
     - 238 ps
     - 40 ps
     - 674 ps
     - 40 ps
   * - wn_route
     - 488 ps
     - 184 ps
     - 806 ps
     - 119 ps
   * - wn_link
     - 1,065 ps
     - 40 ps
     - 1,065 ps
     - 40 ps
   * - wn_csr
     - 1,099 ps
     - 63 ps
     - 1,551 ps
     - 27 ps
   * - wn_qos
     - 347 ps
     - 25 ps
     - 1,027 ps
     - 20 ps
   * - wn_router
     - 249 ps
     - 74 ps
     - 1,092 ps
     - 12 ps

Every synthesized and routed unit netlist of the table was proved equal to
its RTL by ``make eq``. The initiator port, the target port and the crossings
have type parameters and are synthesized only inside the tile. The whole tile
was neither laid out nor proved, the gate-level test from an unknown start
state was not run, and the layout figures were taken on the RTL before the
last timing changes. The per-path report of the final tile run still lists
paths up to 434 ps short, which the estimate closes by repair.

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

On transpose traffic the second build carries a flit in 61 % of link cycles
(56 % before), and the wait for room falls from 22 % to 20 % of X-link cycles.
On the third build and on the default the zero-load latency test
(``perf_latency``) meets 3H + 6 at every distance from 0 to 8 hops, for reads,
one-word writes and full 256-byte writes.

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
