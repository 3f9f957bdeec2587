========================
Waratah-NoC Verification
========================

1. Environment
==============

The top-level testbench ``tb_noc`` instantiates ``wn_noc`` in a configuration
chosen at build time. A C++ harness runs the network clock at 450 MHz and the
tile clock at 300 MHz (the network clock when ``tile_sync`` is set) and calls
each tile's models through DPI-C at every tile clock edge: an AXI4 manager and
traffic generator, an SRAM model with latency, random ready, error ranges and
responses out of order across IDs, and an APB requester. A transaction-level
reference model, written from the interface specification without reference to
the RTL, decodes every burst, cuts it into packets, keeps an image of each tile
memory and predicts every response. Requests that meet on one 256-byte block
are issued together only where the specification fixes their order, so every
read has one expected value. Every test starts from a random initial state of
the design, with the design's assertions switched on once reset is asserted.

2. Checkers
===========

A failed check, a watchdog without handshakes, a design assertion or a cover
point below the minimum its test names fails the test. The checkers are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Rule
   * - delivery
     - each target burst matches one packet sent to that tile, field for field
       and strobe for strobe, and none is left over
   * - response order
     - B and R in AW and AR order per ID, one B per burst, RLAST on the last
       beat only, no interleaving inside a packet
   * - data and status
     - read data against the memory image, the packet status rule, zero data
       on error beats, B status the worst of its packets
   * - credit invariant
     - every link, injection and ejection port at every network clock edge,
       from the observation points of the interface specification
   * - ports
     - stable valid and payload until ready, ports closed in reset, target IDs,
       AW before W, unbroken W bursts, ``targ_outstanding``, register reset
       values, unmapped access, ``ERR_STATUS`` and ``irq_o``

The cover points are each burst type, narrow, unaligned and multi-packet
bursts, DECERR by decode, SRAM errors, zero data on error beats, same-ID
responses returned in reverse order and a reset in traffic.

3. Top-level tests
==================

Every test is a text file in ``dv/tests/cases`` with a fixed seed. The CI set
(``make test-top``) is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - smoke, random_short
     - a write and read-back from every tile to itself and each neighbour; one
       burst from every tile
   * - bursts, strobes, narrow, fixed_long, multi_packet
     - every burst type, size and length, sparse strobes, narrow, unaligned
       and multi-packet bursts, FIXED bursts over 256 bytes
   * - decerr, slverr
     - addresses outside the map or beyond the size, SRAM error ranges
   * - reorder, same_id
     - same-ID reads to a slow and a fast tile, returned in reverse order;
       same-ID chains and exclusive accesses
   * - backpressure, reset, power_on
     - random ready and gaps; both resets in mid-traffic with an access in the
       first cycle after; closed ports from the second edge after power-on
   * - random_*
     - uniform, transpose, hotspot, nearest neighbour and mixed sizes

The builds follow the shipped configurations of ``rtl/configs.mk`` and add ID
widths of 3 to 16 bits, address widths of 32 to 64 bits, local widths of 16 to
32 bits and a non-zero ``net_base``. In simulation from a random state, a flop
whose reset net starts low sees no reset event and takes its reset value at the
first clock edge, so the strict port check of ``power_on`` starts at the second
edge.

3.1 Multicast
-------------

The reference model decodes the multicast windows of the source tile's
register table ahead of the network region, as the interface specification,
section 5, orders them. A write to a window is expected once at every tile of
the window's set, at the same local address and as the same bursts as a
unicast write to one tile, and at no other tile. The memory image is written
at every tile of the set. The single B carries the most severe status over
every packet at every tile of the set, and is expected only after every
destination has performed its packets. A multicast read and a write to an
empty set are answered with SLVERR on every beat without a packet, and set
``ERR_STATUS.MCAST_READ``. The block locks of the model count a multicast
write as going to every tile of its set, so every read has one answer while
the hazard hold orders same-ID writes.

Tests program each window over APB (``MC_BASE``, ``MC_MASK``, ``MC_RECT``,
``MC_MAP`` and then ``MC_CTRL``) and read every register back. Address bits
above ``axi_addr_width`` and map bits of missing tiles are written as noise
and must read as zero. Window *n* sits outside the network region with *n* in
its X field, or over the network region of one tile to check that a window
takes precedence.

A link monitor (``tb_link_monitor``) on each ``req_out_flit_o`` port of every
tile reports each multicast header flit to the model. The model derives the
links of every copy from the microarchitecture, section 8 (the two halves
along Y, the bands of ``mc_rows_fit`` rows, the Y trunks from the source
column and the east and west row branches), and fails the test when a
multicast header crosses a link that no open copy of it needs, or when a B
returns while a copy still owes a link. An isolated broadcast on X by Y tiles
with one copy per half crosses X * Y - 1 links, so 63 on the default 8x8.

The multicast tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - mcast_directed
     - bitmap, row, column, list and wrapping rectangle windows, a window over
       a tile's network region, multi-packet, WRAP, FIXED and narrow writes,
       multicast reads, an empty set and a disabled window, same-ID writes to
       one block, then a read-back at every tile
   * - mcast_random, mcast_random_short
     - random windows (bitmap, rectangle with wrap and out-of-range bounds,
       empty, disabled) with multicast writes, multicast reads and unicast
       traffic mixed at every tile
   * - mcast_dateline
     - sources at x and y of 0 and ``num_x - 1``, ``num_y - 1`` with rows,
       columns and rectangles whose branches and trunks cross the datelines,
       then whole rows and columns of sources at once
   * - mcast_storm
     - every tile of one column, then every tile, broadcasting at once, under
       the watchdog
   * - mcast_broadcast
     - isolated 256-byte broadcasts from the four corners and the middle
       tile, with the link count checked
   * - mcast_hold, mcast_hold_short
     - the SRAM of tile 1 accepts nothing for 10,000 (4x4) or 1,500 (8x8)
       cycles after its own writes fill its ejection path, while a broadcast
       from tile 0 passes through it and unicast traffic runs between the
       other tiles. When the tile opens, every copy to another tile must have
       arrived, and a transaction may still be open only if it, or an older
       one of its ID, goes to tile 1
   * - perf_broadcast
     - a 256-byte broadcast from every tile in turn (``make perf``)

The configurations run the multicast tests listed below, in addition to the
tests of section 3. The 7x1 build is a ring in X with one link stage, and
the 4x3 build has three rows, so its halves hold two rows and one, with
128-bit flits.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Build
     - Multicast tests
   * - 2x2, 1x7, 7x1, 4x3, 3x5
     - mcast_directed, mcast_random, mcast_dateline, mcast_storm
   * - 4x4
     - the above, mcast_broadcast and mcast_hold
   * - 8x8
     - mcast_random_short, mcast_broadcast and mcast_hold_short
   * - 16x16
     - mcast_random_short
   * - perf8x8
     - perf_broadcast

``perf_broadcast`` reports for every source the links crossed, the cycles from
the network clock edge that completes the last W handshake at the source to
the edge that completes the last W beat at the last destination's target
port, and the cycles to the last AW valid. It judges the target of 63 links
and 48 cycles on the default 8x8 with ``tile_sync`` and no link stages, and
prints the figures only on other builds.

4. Router tests
===============

The router is tested alone, with a model on each of its five ports, and in
small tori of routers and links with a model on every local port
(``make test-router``, written from the microarchitecture without reference to
the RTL bodies). The upstream models admit whole packets under the reservation
and shared-space rules, and the downstream models return one credit per freed
flit. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - delivery
     - every packet leaves exactly once, at its destination, after the minimal
       number of links
   * - contents
     - header fields other than the route, payload, byte enables, head and
       tail, flit by flit
   * - route
     - every hop productive, escape VCs only on the dimension-order port with
       the dateline VC, lookahead equal to the reference
   * - admission
     - per link and VC, flits sent minus credits within the reservation plus
       shared space, multicast VCs within the reservation
   * - credit invariant
     - every link, injection and ejection port, every cycle, full credits when
       idle
   * - latency
     - 3 (H + 1) + ``link_stages`` H cycles at zero load, tail L - 1 cycles
       after the header

The directed tests are a race of two inputs for one output whose shared space
fits one packet (``single:race``), a low-priority packet against saturating
high-priority headers (``single:priority_body``, ``single:priority_head``,
bound 79 cycles), back-to-back streaming (``single:stream``), one-flit packets
against a waiting full-size packet (``single:starve``), and escape saturation
on rings in both directions (``ring8x1`` and ``ring1x8``), with random traffic
on rings and tori of every configuration from 128-bit to 512-bit flits, two
VCs per class, eight shared packets and two link stages.

5. Unit tests
=============

The units below have testbenches of their own, each checked against a model
written from the unit's contract.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Scope
   * - ``test-inbuf``
     - random traffic on every VC under whole-packet admission, bypass and
       buffered reads, full and empty lists, six configurations, random
       initial state
   * - ``test-rob``
     - the initiator port in loopback against a specification model: every
       burst type, size and alignment, random strobes, errors, random response
       order, both resets in mid-traffic; multi-ack write slots
   * - ``test-cdc``, ``test-targ``
     - the crossings with changing clock ratios and both clock modes; the
       target port against an SRAM model with out-of-order responses
   * - ``test-route``, ``test-xbar``, ``test-link``
     - every source and destination pair for sizes 1 to 16, escape paths hop
       by hop, header rewrite, 0 to 2 link stages
   * - ``test-csr``, ``test-qos``, ``test-ram``
     - every register, error capture and interrupt; the token bucket against a
       model; every RAM shape

6. Mutants
==========

``dv/mutants/mutants.tsv`` holds deliberate test bugs, each applied by
``make mutants`` to a copy of the repository and run against the test named in
its row. The rows were drawn by ``dv/mutants/draw.py`` with ``shuf`` from the
units' RTL, half in control logic, with the fault picked from a fixed list of
operators, and the table was committed before the first run. The outcome of
the last run is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - Rows
   * - killed by the catching test
     - 24
   * - proved equivalent (``make mutants-equiv``)
     - M009 and M030 (eqy), M021 and M022 (SymbiYosys miter, abc pdr)
   * - killed by a new check
     - M018, by the check of unused request header fields in ``test-rob``
   * - waived
     - M004 and M028

Two survivors are waived. M004 sets the input register's tail flag to one in
reset. The flag is read only together with the valid flag, except on a read
of an empty VC, which the router never issues; a miter proof with that
assumption did not finish within eight minutes. M028 turns a header high one
cycle after its age reaches ``age_threshold`` instead of at that cycle. No test
observes the cycle at which a header turns high, and the service bound of the
microarchitecture, section 4.3, holds either way.

7. Formal proofs
================

``make formal`` runs every SymbiYosys job of ``dv/formal/formal.mk``. A
failed, undecided or timed-out job fails the target. Each harness drives its
unit from an environment that obeys the credit protocol and whole-packet
admission, and follows one marked flit or packet at a time. The jobs are
listed below, with the results of their last runs.

.. list-table::
   :header-rows: 1
   :widths: 16 58 26

   * - Job
     - Properties
     - Result
   * - inbuf prove
     - stage-2 flit valid one cycle after each read, its head flag, credits
       only for freed flits, every credit returned on the next cycle
     - proved (abc pdr)
   * - inbuf bmc
     - the above, and the marked flit read exactly once, whole and in VC
       order, occupancy, ready flags and header summary
     - bounded, depth 12
   * - router safety
     - credit invariant on every port, framing per VC, minimal output for
       every header, marked packet once and in order on one output and VC
     - bounded, depth 8
   * - router drain
     - a packet through an idle router leaves within 4 cycles of its header
     - bounded, depth 7

The input buffer harness has 3 VCs, 8 slots, 128-bit flits and packets of 1 to
3 flits. The router harness is one router of a 2x2 torus with 512-bit flits,
which give the smallest buffers, one VC per class, 2 shared packets, packets of
1 to 2 flits and traffic on the local, east and north inputs. The bounded
depths let one or two packets through, and the 2x2 network is not yet proved.
Every property also has a concurrent form for simulation: adding
``dv/formal/fv_bind.sv`` and the two checkers to a testbench build binds them
into every ``wn_inbuf`` and ``wn_router``, where the environment rules become
assertions on the neighbours. This was run with the input buffer test and the
single-router tests with no failure.

8. Coverage
===========

``make coverage`` rebuilds the unit and router testbenches with Verilator line
and branch counters, runs each with the arguments of its unit test, merges the
data and writes coverage per file of ``rtl/`` to ``build/coverage/report.txt``.
Testbench files carry no counters. The target fails when a build or run fails
or no report can be made, and fails below the 90 % threshold only with
``COVERAGE_STRICT=1``. Exclusions are listed with their reasons in
``dv/coverage/exclusions.txt``. The top-level harness does not yet write
coverage data, so the crossings, the target port and the top levels have no
figure.
