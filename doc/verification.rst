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

3.1 Single-domain resets
------------------------

Every tile has its own reset pin in ``tb_noc``, and a test asserts the network
reset or one tile reset alone with ``tile_reset TILE AFTER LENGTH [OFFSET]``
or ``net_reset AFTER LENGTH [OFFSET]``. AFTER and LENGTH count network cycles
from the start of the group. The reset is asserted OFFSET picoseconds after a
network clock edge, a value drawn from the seed when it is not given, and both
assertion and release are moved off every edge of both clocks. The commands
that follow a reset in its group are issued when it is released, so every
port of the reset tile (or every initiator port, after a network reset) is
used in the first cycle after the reset ends. Commands marked ``during`` are
issued when it is asserted. The register checks of the tile are queued again
at release. The models of a tile in reset drop their
valid signals at once and drop what they held, as AXI and APB require. During
a network reset alone the tile models keep running and hold their requests.

The port check of section 2 covers every edge at which a reset is asserted and
the first tile edge after its release. While the network is in reset, AR, AW
and W of every initiator port are also checked closed, and B and R are not,
because the port may still return the responses it holds. The watchdog is
paused while a reset is asserted only when no tile outside it has traffic
left.

The reference model predicts the outcomes listed below. Where the interface
specification leaves an outcome open, the model accepts each allowed outcome
and no other, and bytes whose value is left open become unknown and are not
compared until they are written again.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Outcome accepted
   * - network reset
     - Each transaction whose AW or AR was accepted before the reset gets its
       full response in ID order. A packet performed at its target before the
       reset may keep its own response, and every other packet ends with
       SLVERR and zero read data. A write answered SLVERR leaves its bytes
       unknown. No packet of such a transaction is performed after the reset,
       except a burst that a target port finishes before the first newer
       burst at that port, with zero strobes allowed on missing beats. A newer
       burst must not reach a target while a burst begun before the reset
       still owes its response. A transaction ended with SLVERR sets
       ``ERR_STATUS.NET_RESET`` and not RESP.
   * - tile reset, its initiator
     - Transactions not yet accepted are dropped. Accepted ones get no
       response at the tile, and each of their packets is performed at most
       once, writes with zero strobes allowed on missing bytes. Their bytes
       stay unknown until performed, and a write of another tile does not
       make them known before then. Once a newer write of the tile has been
       performed, no older packet of it may be performed. ``ERR_STATUS`` and
       ``IRQ_EN`` of the tile read zero after the reset.
   * - tile reset, its target
     - A packet to the tile that was not performed before its response
       returned must have been sent while the tile was in reset or been cut
       by a reset, and is answered SLVERR with zero read data. A packet
       performed before a later reset of its target may return its own status
       or SLVERR. A write answered SLVERR leaves the bytes of such packets
       unknown. Other packets keep their normal outcome.

The reset tests are listed in the table below. Each runs with the watchdog
and every checker of section 2.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Test
     - Builds
     - Stimulus
   * - reset_tile_init
     - 2x2, 4x4, 1x7
     - a tile reset at a busy initiator: random mixed traffic from every tile,
       multi-packet writes with random strobes and reads, same-ID streams and
       WRAP bursts from tile 0, then tile 0 reset for 60 cycles
   * - reset_tile_targ
     - 2x2, 4x4, 1x7
     - every tile sends multi-packet writes, reads and FIXED bursts to tile 0,
       which is reset for 150 cycles, and every tile sends a read and a write
       to it at the assertion
   * - reset_net
     - 2x2, 4x4, 1x7
     - a network reset of 40 cycles in mid-traffic of every kind from every
       tile, then an access at every initiator port and a read-back
   * - reset_first_access
     - 2x2, 4x4
     - a tile reset and a network reset on an idle network, each followed by
       an access at every port in the first cycle after it ends
   * - reset_mid_packet
     - 2x2, 4x4
     - four resets of tile 1 while it writes full packets and every tile
       writes to it, so packets are cut at injection and ejection; then random
       traffic and a read-back of every block written
   * - reset_held_response
     - 2x2
     - tile 0 is reset while two of its reads are held 3,000 tile cycles at
       tile 3; its reads must complete within 600 cycles of the release, and
       its next write completes once the old responses have been discarded
   * - reset_slow_target
     - 2x2
     - a network reset while tile 3, ready 5 % of the time, is still taking
       256-byte writes; newer writes from other tiles to the same blocks and a
       read-back
   * - reset_stale_write
     - 2x2
     - tile 0 is reset with nine writes queued at tile 3 (ready 5 %); its
       next write to the block of the last one must land after it
   * - reset_response_crossing
     - 2x2
     - five resets of 6 cycles of tile 3 while every tile reads 256-byte
       blocks from it; every read gets exactly one response
   * - reset_long_hold
     - 2x2
     - tile 0 held in reset for 20,000 cycles with at least 32 reads
       outstanding to tile 3, while the other tiles keep random traffic going
       and complete it

Reads of the same block from several sources look alike at the target port,
so the model credits a performed read to whichever of them its response shows
was performed. The reset tests give each source its own AxPROT
(``prot=src``) where every tile reads one block, so that this is rarely
needed.

The interface specification does not say which ``ERR_STATUS`` bit an SLVERR
from a target tile in reset sets. The model takes RESP, the bit of an error
response from a target. Where the table of outcomes in its section 4 and the
rules of its section 6.5 differ on a network reset, the model follows section
6.5.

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
