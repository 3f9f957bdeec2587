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

``make formal`` runs every SymbiYosys job listed in ``FORMAL_JOBS`` of
``dv/formal/formal.mk``, and ``make formal-ci`` runs the jobs that finish in
a few minutes each (the inbuf prove jobs and both inbuf_mc jobs, but not the
inbuf bmc). A failed, undecided or timed-out job fails either target. Each
harness drives its unit from an environment that obeys the credit protocol and
whole-packet admission. The jobs are listed below with the
results and wall times of their last runs. The times were taken on a shared
machine of 8 cores under a load average of about 30, with up to nine of these
jobs at once, so they are upper bounds.

.. list-table::
   :header-rows: 1
   :widths: 18 48 20 14

   * - Job
     - Properties
     - Result
     - Time
   * - inbuf prove
     - stage-2 flit valid one cycle after each read, its head flag, credits
       only for freed flits, every credit returned on the next cycle
     - proved (abc pdr)
     - 11 to 14 s each
   * - inbuf bmc
     - the above, and the marked flit read exactly once, whole and in VC
       order, occupancy, ready flags and header summary
     - bounded, depth 12
     - 890 s
   * - inbuf_mc bmc
     - the multicast properties of section 7.1
     - bounded, depth 7
     - 162 s
   * - inbuf_mc cover
     - a release while another live branch is ahead, and a second packet in
       one region
     - both reached by step 6
     - 31 s
   * - router safety
     - credit invariant on every port, framing per VC, minimal output for
       every header, marked packet once and in order on one output and VC
     - bounded, depth 8
     - not timed
   * - router drain
     - a packet through an idle router leaves within 4 cycles of its header
     - bounded, depth 7
     - not timed

The input buffer harness ``fv_inbuf`` has 3 unicast VCs, 8 slots, 128-bit
flits and packets of 1 to 3 flits. The router harness is one router of a 2x2
torus with 512-bit flits, which give the smallest buffers, one VC per class,
no multicast VCs, 2 shared packets, packets of 1 to 2 flits and traffic on the
local, east and north inputs. The bounded depths let one or two packets
through, and the 2x2 network is not yet proved.

7.1 Multicast input buffer
--------------------------

The harness ``fv_inbuf_mc`` takes the smallest buffer in which multicast
matters: 512-bit flits, so a region has 5 slots, unicast VC 0 with 3 shared
slots, and the multicast pair on VCs 1 and 2 (13 slots in all). Packets have
1 to 5 flits and a multicast header any non-empty branch set. Unicast traffic
shares the credit port and the stage-2 register with the regions, and only
its credits are checked here, because ``fv_inbuf`` covers the list order. The compared
data are the header length, branch set and packet type and a 4-bit signature
above the header, and the other data bits are tied to zero. The data array
starts at zero in the proof so that the unused bits drop out. A read of a
wrong or unwritten slot still shows, because the signature is free.

The environment keeps the rules of the router and of the upstream port:

* a multicast header is sent only to a region whose whole reservation has
  been credited back, and a unicast header only against the shared credits;
* ``vc_held_i`` holds only live branches, is clear in the header's arrival
  cycle, stays set until the branch reads the tail, and is set for every
  branch that has read a flit;
* a read names a ready VC, and for a multicast VC a non-empty subset of
  ``vc_pick_o``, or of the live branches without a VC when ``vc_pick_o`` is
  empty.

The checker ``fv_inbuf_mc_check`` keeps a reference model of each region from
the port specification alone: the packet length, the flits arrived, the live
bits, a cursor per branch, the flits released (those below every live cursor)
and the compared bits of every flit. A flit on ``in_flit_i`` arrives in the
input register one cycle later. The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Rule
   * - ``f_mc_credit``
     - ``credit_o`` carries a credit, for the right VC, exactly one cycle after
       each unicast read and each multicast read that the last live branch at
       the lowest cursor takes part in, and at no other time. A region flit is
       therefore never freed before every live branch has read it, no credit
       is lost or invented, and at most one credit leaves per cycle.
   * - ``f_mc_occupancy``
     - ``occupancy_o`` plus the credit on ``credit_o`` equals the flits
       received minus the credits returned
   * - ``f_mc_model``
     - upstream credits plus unsent flits of open packets plus flits received
       and not credited equal ``Depth``
   * - ``f_mc_branch``
     - ``vc_branch_o`` equals the model's live branches from the header's
       arrival on, and is zero on unicast VCs, as is ``vc_pick_o``
   * - ``f_mc_pick``
     - ``vc_pick_o`` is exactly the held live branches whose next flit has
       arrived, at the lowest cursor among them
   * - ``f_mc_ready``
     - ``vc_ready_o`` of a multicast VC is high exactly when ``vc_pick_o`` is
       non-empty, or the header has arrived and a live branch holds no VC
   * - ``f_mc_flags``
     - ``vc_head_o`` and ``vc_tail_o`` of a ready multicast VC mark the flit
       at the readers' cursor
   * - ``f_mc_data``
     - the stage-2 flit of a multicast read is flit *k* of the packet, with
       its VC, flags and compared bits, where *k* is the readers' cursor. With
       the cursor rules this makes every branch read every flit of its packet
       exactly once and in order.
   * - ``f_mc_free``
     - while the upstream sees a region fully credited, no branch is live, every
       arrived flit is released and no credit is pending. The region is free
       only after every branch has read the tail.

Each property is a clocked ``assert property`` of one expression for the
proof, and a concurrent assertion in simulation, where the environment rules
become assertions on the neighbours.

Within depth 7 the cover job reaches a release while another live branch is
ahead of the readers (step 4) and a second header in a freed region (step 6).
The reads of that second packet lie beyond the bound. The bounded run with all
properties passed. The same run continued to a larger depth took 201 s to
clear step 6 and had not cleared step 7 three minutes later. The job
``inbuf_mc:prove`` runs abc pdr on all properties, and each job
``inbuf_mc:prove_<name>`` on one. The credit, branch and free rules were each
run alone for 23 minutes, and all properties together for 17 minutes, and
none was decided, so the rules are not proved unbounded and these jobs are
left out of both targets.

7.2 Checkers in simulation
--------------------------

``make formal-sim`` builds the input buffer testbench (section 5) with
``dv/formal/fv_bind_inbuf.sv``, which binds ``fv_inbuf_check`` into every
``wn_inbuf`` without multicast VCs and ``fv_inbuf_mc_check`` into the others,
and runs it. The last run of its six configurations passed, three of them with
multicast VCs and between 2,565 and 5,488 multicast reads each. A build with
``a_mc_branch`` inverted in a copy of the checker failed at cycle 45, which
shows that the bound checker runs. ``dv/formal/fv_bind_router.sv`` binds
``fv_router_check`` into every ``wn_router`` in the same way. It was run
earlier with the single-router tests without multicast VCs, and was not run
with multicast VCs.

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
