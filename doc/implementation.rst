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
estimate (known issues, item 5). The clk_noc column gives the estimate, with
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
allocation, and the output port paths are up to 91 ps short.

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
