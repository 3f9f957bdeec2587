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
     - Router stage 1 misses the 450 MHz network clock in the per-path report
       before repair at the slow corner. The router alone (``make synth-unit
       UNIT=wn_router``) has paths up to 129 ps short and 23.4 ns of total
       negative slack, from a header in one input's register through VC and
       switch allocation to another input's buffer state and to the output
       port's busy bit and admit flags. Its layout estimate misses by 53 ps.
       The tile (``make synth``), taken before the release below, meets its
       layout estimate with 2 ps to spare but lists paths up to 400 ps short,
       with 458 ns in total, into the request router's input buffers and
       held-VC registers. The same flow on the RTL before the per-input
       outcomes gave 456 ps and 560 ns, into the output port admission state.
     - Each input's admission outcome is now selected ahead of output
       arbitration, and the VC grant picks one of five. On its own this took
       the router from 289 ps and 104.1 ns to 100 ps and 1.0 ns. The release of
       a VC at its tail's switch grant then added a VC decode after the switch
       grant. The rest is that release and the fan-out of the switch grant in
       the input buffer and the held-VC registers.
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
