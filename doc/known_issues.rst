======================
Waratah-NoC Known Issues
======================

1. Open items
=============

The list below holds every feature not yet built, every missed target and
every known weakness, one line and a reason each. Work may land with these
open; a release has all its features and no known data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - #
     - Item
     - Reason or state
   * - 1
     - Multicast writes are not built at the initiator: a write to a
       multicast window is answered with SLVERR and sends no packet.
     - Table decode, set expansion, the split into two halves, trunk and
       row branches and ack counting at the top level are later work.
   * - 2
     - The multicast release rule (a region flit is freed only after every
       branch has read it) is proved on the input buffer only to a bounded
       depth, and not at router level.
     - The input buffer harness with a multicast pair checks the rule to depth
       7. Unbounded runs of abc pdr did not close within 23 minutes.
       The router proofs run with no multicast VCs. The rule is also checked
       by assertions in every router simulation and in the input buffer test.
   * - 3
     - The reset of one domain alone (port guard, reset epochs, flush
       handshake, SLVERR completion after a network reset, target bursts
       finished after a network reset) is not built.
     - The rules are specified in the microarchitecture, section 7. Only a
       reset of both domains together is supported and tested.
   * - 4
     - Packets that follow each other on one downstream VC leave one cycle
       apart, so one VC carries at most L / (L + 1) flits per cycle (0.9 for
       9-flit packets, 0.5 for one-flit packets).
     - A VC stays busy until its tail leaves stage 2. Removing the gap needs
       the tail grant fed to the output port one stage earlier.
   * - 5
     - A packet longer than one flit and shorter than the maximum waits for
       room for a maximum-size packet.
     - The registered admit flags exist for one flit and the maximum length
       only, to keep stage 1 short.
   * - 6
     - Age is compared only among the headers of one input; across inputs the
       allocators use a least-recently-served order.
     - An age compare across inputs does not fit the 450 MHz stage, and an
       all-or-nothing multicast admission needs the same order at every
       output. A header past the age threshold ranks high, so the service
       bound of the microarchitecture, section 4.3, holds.
   * - 7
     - Accepted throughput for uniform random 256-byte writes on the default
       8x8 network is 0.433 flits per tile per cycle against the target of
       0.6 (``make perf``, ``perf_uniform``). Transpose traffic meets its
       target at 0.464.
     - One adaptive VC and one usable escape VC per input leave the input
       buffers open to head-of-line blocking. The figure was 0.418 before the
       write header was moved to the last W beat and 0.433 after it. Two
       further builds of the same network were measured with the same test:
       two adaptive VCs gave 0.480, and two adaptive VCs with four shared
       packets gave 0.530, the best figure. Closing the gap needs a change to
       the allocation, not only more buffering. ``make test-top`` runs the
       test and prints the figure as a known miss.
   * - 8
     - A write packet of more than one data word reaches the network one
       cycle later per further word than a one-word write, so full 256-byte
       writes miss the zero-load latency target by up to 3 cycles. Reads and
       one-word writes meet 3H + 6 at every distance (``make perf``).
     - Injection is packet-mode, so a header is let into the network only
       with its packet's last word. A cut-through injection path would undo
       the reset scheme of the microarchitecture, section 7. ``perf_latency``
       prints the full-write figures in ``make test-top`` as a known miss.
   * - 9
     - The 256-byte broadcast target (63 links, 48 cycles) is not measured.
     - Multicast is not built (items 1 and 2).
   * - 10
     - Line and branch coverage, the formal proofs and the Murphi models are
       make targets, but not part of CI.
     - The coverage build of the top-level harness with plain Verilator takes
       tens of minutes per configuration, the top-level harness does not yet
       write coverage data, and the bounded router proofs and the unicast
       input buffer bmc run for many minutes. The input buffer jobs that take
       a few minutes each are grouped as ``make formal-ci``, which CI does not
       yet call. The mutant run is part of CI.
   * - 11
     - The router proofs are bounded at depths 7 and 8, have no multicast
       VCs, and the 2x2 network is not proved. No router-level proof covers
       the multicast service bound of the microarchitecture, section 4.3.
     - Deeper runs did not finish in the time available, and the multicast
       input buffer harness alone reaches only depth 7 in a few minutes.
   * - 12
     - The whole tile is synthesized but not laid out or proved equivalent,
       and the gate-level test from an unknown start state was not run.
     - The tile is about 400,000 cells. Units were laid out and proved one by
       one (``make pnr``, ``make eq``) before the last timing changes.
   * - 13
     - Synthesis of the tile meets both clocks on its own layout estimate, but
       its per-path report still lists paths up to 434 ps short at the slow
       corner, the worst in the reorder buffer's read streamer.
     - The estimate includes repair that the per-path report does not. The
       layout of the whole tile would settle it.
   * - 14
     - The 5x1 build, whose request network has no multicast VCs
       (``vc_mcast`` 0), fails Verilator ``-Wall`` and the elaboration check:
       bits 12:9 of ``route_o`` (the multicast dateline VCs) are read but
       never driven in every ``wn_route`` instance of the tile, and unused in
       ``wn_vcalloc``. It is listed in ``CONFIGS_OPEN`` of ``rtl/configs.mk``
       and kept out of ``make lint`` and ``make elab``.
     - ``wn_route`` must drive the field to zero when ``vc_mcast`` is 0.
       slang passes the build, and its top-level tests run in
       ``make test-top``.
   * - 15
     - At saturation (``qos_priority_load``, 4x4, eight reads and eight
       writes outstanding per source) high-priority sources see a mean
       request latency of 53.4 cycles against 52.4 for low-priority ones. At
       moderate load (``qos_priority``) the high class is faster.
     - Priority orders headers in the routers only (interface specification,
       section 10). At saturation most of the delay is spent in the injection
       queues and at the target ports, which serve in arrival order. The test
       is listed in ``TOP_KNOWN_FAIL`` and kept out of the CI pass criterion.
   * - 16
     - ``make test`` takes longer than the aim of ten minutes.
     - ``perf_uniform`` and ``perf_transpose`` each simulate 23,000 cycles of
       the 8x8 network and take 11 to 12 processor minutes on one core, and
       the 16x16 testbench build more than 12 (Verification, section 3.5).
