========================
Waratah-NoC Known Issues
========================

1. Open items
=============

The list below holds every feature not yet built, every missed target and
every known weakness, each with its reason and the runs behind it. No feature
is missing. Work may land with items open, but a release has all its
features and no known data corruption, loss, duplication or hang.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - #
     - Item
     - Reason or state
   * - 1
     - Router stage 1 misses the 450 MHz network clock at the slow corner in
       the per-path report before repair. The tile (``make synth``) meets its
       layout estimate by 8 ps on the network clock, with paths up to 222 ps
       short and 130 ns of total negative slack before repair. The router
       alone (``make synth-unit UNIT=wn_router``) meets its estimate by 3 ps,
       with paths up to 194 ps short and 21.4 ns of total negative slack.
       After routing (``make pnr``) the same RTL meets the network clock at
       WC with 201.7 ps to spare, on a path from a claim register of VC
       allocation to an output port's shared count. The 222 ps short is the
       best per-path figure of any tile run so far, against 400 to 576 ps in
       the earlier runs.
     - VC allocation now takes a waiting header's target from a register and
       the input register's header from the register itself, and no path
       from an input register's header is among the tile's ten worst, where
       they were up to 576 ps short. The worst paths now run inside the output
       ports, from the charge registers through the admission outcome table to
       the admit flags, and from an output port's admit flag or an input
       buffer's packet summary through VC allocation to the claim registers
       and the output port state (Waratah-NoC Implementation, section 2.3).
       Their figures move by about 100 ps with the mapping. The per-path
       report times them with wire load by fan-out and without repair, which
       the layout's buffering and sizing recover (Implementation, section
       3.3). Closing them before repair needs fewer levels in the output
       port's outcome table and its select by the requests.
   * - 2
     - The router and 2x2 network proofs are bounded, except for the credit
       rules, and run in a reduced configuration (128-bit flits, packets of
       at most two flits, 14-flit input buffers). Every router property is
       checked to depth 6, which covers the first hop of one or two packets
       and the reuse of a multicast region but no full buffer. The network is
       checked to depth 7 under any traffic, where no packet reaches another
       tile. With lone packets only it is checked to depth 11, and with lone
       packets from one tile to depth 12, which covers the delivery bound at
       the tile two links away (``make formal-ci`` and ``make formal``).
       Loss, duplication and delivery under load are unproved across the
       network. No loss or duplication has been found, by the proofs to
       these depths or by the delivery checker of the top-level tests. The
       service bound of the microarchitecture, section 4.3, rules 1 to 3,
       under load is not proved, and rule 4 is checked only to these depths
       for a packet alone in an idle router or network. The multicast
       release rule of the input buffer is checked to depth 8 and not proved
       unbounded.
     - Each step of the router model takes several times as long as the one
       before (step 5 takes more than half of the 283 processor seconds of
       ``router:bmc``), and the network model has about 42,000 registers.
       Induction of the copy, release, order and bound rules needs
       strengthening invariants over the lists, counts and regions of every
       input buffer and the charges, claims and busy bits of every output port,
       which are not written. The credit rules of every router port and of
       every link of the 2x2 network are proved by k-induction. Runs of abc
       pdr and of k-induction on the router's lone-packet rules, with lone
       packets only, were stopped undecided after 36 and 20 minutes.
       Unbounded runs of abc pdr on the multicast input buffer did not close
       within 23 minutes. The same router properties run as assertions bound
       into every router test and every top-level build but 16x16 and
       perf8x8 (Verification, section 7.4), where the lone-packet bound
       checks rule 4 at every router.
   * - 3
     - Sustained multicast is limited by the write acks from one source and by
       the multicast regions from many. On the default 8x8 (``make perf``,
       ``perf_mcast_stream``) one tile streaming 256-byte broadcasts gets
       15.6 broadcasts acknowledged per 1,000 cycles (one every 64 cycles),
       and 11.4 delivered in the test's 4,000-cycle window. With every tile
       broadcasting at once, each gets 1.01 per 1,000 cycles and the target
       ports receive 0.58 flits per tile per cycle. No target is set for
       these rates.
     - Every destination returns its own write ack, and the source's response
       ejection port takes one per cycle, so a source completes at most one
       broadcast to N tiles per N cycles. That port carried an ack in every
       cycle of the one-source window, and no other step of the path is busy
       for more than 18 cycles per broadcast (Implementation, section 4.4).
       The delivered figure is lower only because the window opened with more
       broadcasts awaiting acks than it closed with. With every tile
       broadcasting, copies wait for whole regions, which a copy holds until
       its last branch has left (the scheme of the microarchitecture, section
       8.5). Merging acks along the tree would lift the first limit and is a
       new feature. Unicast traffic and copies on other VCs are not held.
   * - 4
     - A packet longer than one flit and shorter than the maximum waits for
       room for a maximum-size packet.
     - The registered admit flags exist for one flit and the maximum length
       only, to keep stage 1 short. The cost was not measured apart, because
       the throughput tests send maximum-size writes and one-flit acks only.
   * - 5
     - Age is compared only among the headers of one input. Across inputs the
       allocators use a least-recently-served order.
     - An age compare across inputs does not fit the 450 MHz stage. A header
       past the age threshold ranks high, so the service bound of the
       microarchitecture, section 4.3, holds. The effect on latency was not
       measured apart. The priority tests of item 6 run with this order.
   * - 6
     - At saturation (``qos_priority_load``, 4x4, eight reads and eight writes
       outstanding per source) the mean request latency of the high class is
       not 10 % below that of the low class (interface specification, section
       10). The 4x4 run of ``make test-top`` (seed 53, 824 network cycles)
       gives 46.1 network cycles for the high class and 46.0 for the low
       class, where the allocation before the registered target gave 43.4
       and 45.2, a gap of 4.0 % and the best of a built design so far. At
       two requests outstanding (``qos_priority``) the high class is faster.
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
     - In the default tile, the output of the network reset synchronizer
       also drives data logic, through one inverter to 11,315 loads in the
       crossing (``mc_returned_q``). Before any buffering the floorplan step
       of ``make pnr`` shows that net 12.3 ns short at WC.
     - Placement builds a buffer tree for it, and the routed tile meets the
       network clock (Implementation, section 3.3). The use of the reset
       as a synchronous clear of that state was not changed, and its load
       was not reduced.
   * - 8
     - The floorplan step of ``make pnr`` removes 32 unused cells of the
       synthesized tile, three of them registers with no loads.
     - The three registers were not traced to their RTL lines. The
       equivalence check of the routed netlist against the RTL (``make eq``)
       passes, so they change no output.
