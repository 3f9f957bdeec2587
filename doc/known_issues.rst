========================
Waratah-NoC Known Issues
========================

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
     - Router stage 1 misses the 450 MHz network clock at the slow corner. The
       router alone at the default (``make synth-unit UNIT=wn_router``) has
       paths up to 40 ps short and 0.4 ns of total negative slack in the
       per-path report before repair, and meets its layout estimate by 4 ps.
       The tile (``make synth``) misses its layout estimate by 10 ps on the
       network clock, with paths up to 553 ps short and 635 ns of total
       negative slack before repair.
     - A granted read now reaches the input buffer's lists, counts and free
       list one edge after the grant, and none of the ten worst paths of the
       tile ends in an input buffer. They run from one input's header
       register through VC allocation to an output port's admit flags, busy
       bits and shared count, and to the claim registers of VC allocation
       (Waratah-NoC Microarchitecture, section 4.4, steps 1 to 7). Their
       figures move by about 200 ps with the mapping. Closing them needs fewer
       logic levels between the header summary and the admission outcome.
   * - 2
     - The router and 2x2 network proofs are bounded and shallow. The router
       jobs with a multicast pair reach depth 6, which covers the first hop of
       one or two packets, and the 2x2 network job has not checked a step, so
       the network properties are unproved there. The service bound of the
       microarchitecture, section 4.3, rules 1 to 3, under load is not proved,
       only rule 4 for a packet alone in an idle router. The multicast release
       rule of the input buffer is proved to depth 8, not unbounded.
     - Every input buffer of the smallest configuration with one VC per class
       holds 35 flits, so the unrolled router has about 9,700 registers and
       the network four times as many. Under the shared machine's load step 5
       of the router took 22 minutes, and step 6 had not finished after 31.
       The earlier router jobs without multicast VCs, to depths 7 and 8, were
       replaced by these. Unbounded runs of abc pdr on the multicast input
       buffer did not close within 23 minutes. The same router properties run
       as assertions bound into every router test and top-level build
       (Verification, section 7.4), where the lone-packet bound checks rule 4
       at every router.
   * - 3
     - A held multicast branch keeps its packet in one region, so later copies
       that need the same multicast VC at that router wait until the tile accepts.
       A multicast VC carries one packet at a time, about ``max_pkt`` plus the
       credit loop cycles per packet, which limits sustained multicast. On the
       default 8x8 (``make perf``, ``perf_mcast_stream``) one tile streaming
       256-byte broadcasts gets 11.4 broadcasts accepted per 1,000 cycles (one
       every 88 cycles, 0.10 flits per cycle from the source). With every tile
       broadcasting at once, each gets 1.0 per 1,000 cycles and the target
       ports receive 0.58 flits per tile per cycle. No target is set for these
       rates.
     - This is the scheme of the microarchitecture, section 8.5. Unicast traffic
       and copies on other VCs are not held, and the initiator sends a copy into
       its crossing only against room in the multicast queue. One broadcast
       every 88 cycles is longer than one region lifetime at a single router,
       because a copy holds regions along its trunk and branches. Where the rest
       of the time goes has not been broken down.
   * - 4
     - A packet longer than one flit and shorter than the maximum waits for
       room for a maximum-size packet.
     - The registered admit flags exist for one flit and the maximum length
       only, to keep stage 1 short.
   * - 5
     - Age is compared only among the headers of one input. Across inputs the
       allocators use a least-recently-served order.
     - An age compare across inputs does not fit the 450 MHz stage. A header past
       the age threshold ranks high, so the service bound of the microarchitecture,
       section 4.3, holds.
   * - 6
     - At saturation (``qos_priority_load``, 4x4, eight reads and eight writes
       outstanding per source) the mean request latency of the high class is
       not 10 % below that of the low class (interface specification, section
       10). The 4x4 run of ``make test-top`` gives 43.4 network cycles for the
       high class and 45.2 for the low class, 4 % apart. At two requests
       outstanding (``qos_priority``) the high class is faster.
     - The high class waits in the routers, mostly in the input VC queues and
       at the output of the last router, where both classes share each VC in
       arrival order. The interfaces hold a header for a cycle or two at this
       load, and every source of the test sends one class, so the port choices
       of section 10 cannot help. A header that has waited ``age_threshold``
       cycles ranks as high (Microarchitecture, section 4.2), so at this load
       most low headers rank with the high ones. With aged headers never
       ranking high the same test gave 41.9 and 45.8 cycles, so the rank alone
       cannot reach 10 %. An age hold that kept aged low headers low while high
       headers asked changed the gap by less than the spread between runs and
       lengthened stage 1, and was withdrawn (Design review, section 8).
       Keeping the classes apart in the VC queues would be the next step. The
       test is listed in ``TOP_KNOWN_FAIL``.
   * - 7
     - The whole tile does not pass ``make pnr``. Detailed routing was stopped
       after 27 minutes with 5,074 violations left, and after global routing
       the network clock misses setup at WC by 248 ps (102 ns in total) on
       the link ports and the input buffers (Implementation, section 3.3).
       The run was made on the RTL before the input buffer applied a read on
       the next edge, and has not been repeated since. ``make eq`` on the
       netlist after global routing ended undecided (exit 2) after its
       30-minute budget, so the tile netlist is not proved equal to its RTL.
     - Most violations are M4 spacing to fixed shapes, spread over the die.
       The port delays are taken against the ideal clock, so each link port
       loses the clock tree delay (about 520 ps at WC) and each link input
       needs hold buffers (about 91,000 were added). Port delays on virtual
       clocks whose source latency equals the tree delay would give both ends
       of a link the same tree delay, as in the array. The equivalence
       check compared no point within its budget on this 574,000-cell
       netlist, and a unit-by-unit check needs units laid out alone. The tile
       clock meets setup, hold is met at BC, and the gate-level tests pass
       (Implementation, section 3.5).
   * - 8
     - CI does not fit a two-core machine. ``.ci/run`` took 46 minutes and 254
       processor minutes on a clean clone on the 8-core machine, so it needs
       at least 127 minutes on two cores against a limit of 90. A run pinned
       to two cores was stopped after 51 minutes with most of the top-level
       tests still to run (Verification, section 9).
     - Most of the time is top-level simulation, which the simulator spends in
       its own model of the design, three to eight times slower with the
       assertion engine that every build with assertions uses. The two
       throughput runs take 16 to 18 processor minutes each, the 16x16 build
       more than 12 and its multicast test 13, and the coverage builds add
       about 36, most of it the multicast tree test's build. The next cuts are
       a smaller multicast tree coverage build, fewer duplicated top-level
       runs across the small builds, and a shorter 16x16 multicast test.
   * - 9
     - ``test-cdc-reset-cut`` fails in the build with one clock (cfg 2): after
       a tile reset cuts a response queued behind complete ones with the
       response credits used up, a new request passes the target guard after
       1 of its 3 error responses.
     - The injection queue no longer withdraws a complete header at its front
       when the flush drops the packet behind it, which was the first failure
       of this case. The target guard's order of error responses and new
       requests in this case is not yet analysed. The case runs in
       ``make test`` without failing it.
   * - 10
     - The target port test (``make test-targ``) reports a W gap in an
       early-started INCR burst of the ``tile_sync`` configurations when its
       random stream is changed, for example by binding a passive monitor into
       ``wn_ni_targ``. The shipped seed passes.
     - Not yet analysed. Either an early W start can still run out of words
       when the payload was offered on time, or the pacing rule of the test is
       too strict.
   * - 11
     - ``reset_open_time`` fails on the 2x2 build. It repeats the stimulus of
       ``reset_response_crossing`` and times the port opening. After a tile
       reset of 6 network cycles, the initiator port of the reset tile accepts its
       first waiting read 42.2 ns after the reset input rose. The interface
       specification, section 4, allows two tile edges to end the reset and
       then 6 network and 3 tile cycles, about 37 ns with a 3.3 ns tile clock,
       and the test allows 41.1 ns.
     - The cause has not been traced. The test is listed in
       ``TOP_KNOWN_FAIL``.
   * - 12
     - ``test-cdc-reset`` and ``test-targ`` fail when they are built by
       Verilator, as a coverage build would make them, and pass on the
       simulator. The reset test stops after 24 passed checks and ends at its
       200 us limit with none of its three configurations finished. The target
       test reports eight W gaps that it does not allow, in its configurations
       5 and 6.
     - Not yet analysed. The two builds can start from different random
       states for the same seed and schedule events differently, so either a
       testbench assumption or a design fault can be behind it. Both tests
       stay on the simulator, and the lines that only they reach are listed
       in Verification, section 8.3.
   * - 13
     - The waived mutant M004 has no working equivalence proof. Its proof
       script cuts only the registers without reset, so its miter keeps about
       1,900 registers and does not finish, and a retry that cut every
       register found a counterexample that has not been examined.
     - M004 stays one of the two waived survivors (Verification, section 6)
       until the counterexample is read and either a test is written for it
       or the proof is repaired.
   * - 14
     - ``random_full`` fails its own cover check on the 3x5 build in CI. No
       write receives SLVERR (cover point ``b_SLVERR`` hit 0 times in 80
       transactions and 1,069 network cycles, seed 61). It passes on 4x4 and
       on the default size.
     - The test's resets fire when half of a phase's transactions have
       completed, and on 3x5 none of them met a write that was answered with
       SLVERR. The test passed on 3x5 when it joined that build's list, before
       the other changes of this release were merged, and the cause of the
       change has not been traced. The failure is in the test's cover check,
       not in a data check. The test is listed in ``TOP_KNOWN_FAIL``.
