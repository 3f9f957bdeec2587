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
     - Accepted throughput for uniform random 256-byte writes on the default
       8x8 network misses the target of 0.6 flits per tile per cycle
       (``make perf``, ``perf_uniform``; figure in the README). Transpose traffic
       meets its 0.45 target.
     - A stall breakdown of every request output, taken by a testbench monitor
       with ``make perf`` on an earlier router build without asynchronous
       multicast (neither is kept in the repository), put 0.41 of link cycles on a free
       downstream VC without room for a whole packet and only 0.006 on the gap
       between packets: input buffers fill behind the blocked front packet of the
       single adaptive VC. On that build, releasing a VC at its tail's switch grant
       with a per-input switch order that moves only on a tail gave 0.455, and the
       same with two adaptive VCs and four shared packets gave 0.655. Neither change
       is in the design. Their review (Design review record, section 5) found a
       busy-bit race and a broken service bound to settle first, and the larger
       buffer needs its area and timing from synthesis. Per-output lists in the
       shared buffer would remove most of the blocking without more buffer.
   * - 3
     - The multicast release rule is proved on the input buffer only to depth 8,
       and not at router level. The router proofs are bounded at depths 7 and 8,
       have no multicast VCs, and the 2x2 network is not proved.
     - Unbounded runs of abc pdr on the multicast harness did not close within 23
       minutes, and deeper router runs did not finish in the time available. The
       rule is also checked by assertions in every router simulation and by the
       checkers bound into the input buffer test (``make formal-sim``).
   * - 4
     - A held multicast branch keeps its packet in one region, so later copies
       that need the same multicast VC at that router wait until the tile accepts.
       A multicast VC carries one packet at a time, about ``max_pkt`` plus the
       credit loop cycles per packet.
     - This is the scheme of the microarchitecture, section 8.5. Unicast traffic
       and copies on other VCs are not held, and the initiator sends a copy into
       its crossing only against room in the multicast queue.
   * - 5
     - Synthesis of one tile meets the 450 MHz network clock on its own layout
       estimate with 9 ps to spare, but its per-path report, before any repair,
       lists stage-1 paths up to 414 ps short at the slow corner, from a header in
       one input's register through VC allocation to another output port's
       admission state (``make synth``).
     - Two rounds of restructuring took the worst path from 448 ps to 414 ps and
       the total negative slack from 910 ns to 234 ns: the RAM read now follows each
       input's offered VC, and free-list, summary and admission outcomes are
       precomputed and selected by the grant. Closing the rest needs each input's
       admission outcome computed ahead of output arbitration in ``wn_outport``.
   * - 6
     - Packets that follow each other on one downstream VC leave one cycle apart,
       so one VC carries at most L / (L + 1) flits per cycle.
     - A VC stays busy until its tail leaves stage 2. The breakdown above puts
       this at under 1 % of link cycles.
   * - 7
     - A packet longer than one flit and shorter than the maximum waits for
       room for a maximum-size packet.
     - The registered admit flags exist for one flit and the maximum length
       only, to keep stage 1 short.
   * - 8
     - Age is compared only among the headers of one input. Across inputs the
       allocators use a least-recently-served order.
     - An age compare across inputs does not fit the 450 MHz stage. A header past
       the age threshold ranks high, so the service bound of the microarchitecture,
       section 4.3, holds.
   * - 9
     - At saturation (``qos_priority_load``, 4x4, eight reads and eight writes
       outstanding per source) high-priority sources see a mean request latency of
       53.4 cycles against 52.4 for low-priority ones. At moderate load
       (``qos_priority``) the high class is faster.
     - Priority orders headers in the routers only (interface specification,
       section 10). At saturation most of the delay is spent in the injection
       queues and at the target ports, which serve in arrival order. The test is
       listed in ``TOP_KNOWN_FAIL`` and kept out of the CI pass criterion.
   * - 10
     - Line and branch coverage and the Murphi models are make targets, but not
       part of CI.
     - The coverage build of the top-level harness with plain Verilator takes
       tens of minutes per configuration, and the top-level harness does not yet
       write coverage data. CI runs the short formal jobs (``make formal-ci``), the
       mutants and their equivalence proofs.
   * - 11
     - The whole tile is synthesized but not laid out or proved equivalent, and
       the gate-level test from an unknown start state was not run.
     - The tile is about 369,000 cells. Units were laid out and proved one by one
       (``make pnr``, ``make eq``) before the multicast and reset changes, and not
       since.
   * - 12
     - CI takes longer than the aim of ten minutes.
     - ``perf_uniform`` and ``perf_transpose`` each simulate 23,000 cycles of the
       8x8 network and take 11 to 12 processor minutes on one core, the 16x16
       testbench build more than 12, the router suite runs once per router mutant,
       and the equivalence proof of mutant M009 takes about half an hour. CI runs
       the proofs beside the tests (Verification, section 3.5).
