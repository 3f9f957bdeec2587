========================
Waratah-NoC Verification
========================

1. Environment
==============

The top-level testbench ``tb_noc`` instantiates ``wn_noc`` in a configuration
chosen at build time. A C++ harness runs the network clock at 450 MHz and the
tile clock at 300 MHz unless the build or test sets another period (the
network clock when ``tile_sync`` is set), and calls each tile's models through
DPI-C at every tile clock edge: an AXI4 manager and traffic generator, an SRAM model with latency, random ready, error ranges and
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
       AW before W, unbroken W bursts (except a pause of a write that starts
       early, interface specification, section 7, counted by the cover point
       ``w_pause_early``), ``targ_outstanding``, register reset
       values, unmapped access, ``ERR_STATUS`` and ``irq_o``
   * - injection
     - flits entering each router's local input against the token bucket
       bound while a QoS window is armed (section 3.2)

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
   * - random_full
     - every size and burst type, backpressure on every AXI channel, SLVERR
       and DECERR ranges, decode errors, three IDs per source and two resets
       of both domains in traffic, each asserted once half of its phase's
       transactions have completed, so the schedule follows the run length
       of every build
   * - widths
     - every burst type, size and length from aligned and unaligned starts,
       sparse and random strobes, narrow reads of each lane
   * - reset_open_time
     - short resets of a busy target with the port opening judged (section
       3.6)
   * - w_early
     - W beats offered up to eight cycles before their AW; a W beat taken
       before its AW fails any test
   * - mcast_table_change
     - a window rewritten over APB while the later packets of its 2 KB burst
       are still sent, which must reach the set taken at decode
   * - reset_mcast_target
     - a tile reset while broadcasts from two sources and unicast writes reach
       it; one B per broadcast, the tile's window table cleared, and accesses
       in the first cycle after the reset
   * - err_capture
     - ``ERR_STATUS``, ``ERR_ADDR`` and ``ERR_INFO`` after single- and
       multi-packet errors and around each reset (section 3.3)
   * - regs, regs_short
     - every register (two multicast entries in regs_short): reset values,
       each writable bit, reserved bits, byte strobes, writes to read-only
       registers, unmapped and misaligned addresses; error capture, ``ERR_INFO``, ``irq_o`` under ``IRQ_EN`` and
       write-one-to-clear after a DECERR and an SLVERR
   * - qos_rate, qos_off, qos_priority, qos_priority_load, qos_starve,
       qos_tile_reset
     - each regulator enabled under saturating neighbour writes or reads, both
       disabled with a low rate programmed; high- and low-priority sources at
       two and at eight requests outstanding per direction; a few low-priority
       requests beside a saturating high class
   * - perf_latency, perf_uniform, perf_transpose
     - the targets of the interface specification, section 13

In simulation from a random state, a flop whose reset net starts low sees no
reset event and takes its reset value at the first clock edge, so the strict
port check of ``power_on`` starts at the second edge.

3.1 Builds
----------

The parameter range is covered by the builds below, each a set of defines in
``dv/configs``. Every value of the configuration fields of the requirements
appears in at least one build, and each AXI width meets each flit width in an
asynchronous build. The tile clock of an asynchronous build runs at the period
given (``+tile_period_ps``, or ``tile_period`` in a test file) against the
2222 ps network clock, so tile clocks slower than, faster than and in no simple
ratio to the network clock are all run.

.. list-table::
   :header-rows: 1
   :widths: 10 8 8 10 9 7 7 13 28

   * - Build
     - Flit
     - AXI
     - VCs a/e/m
     - Packets
     - Links
     - ID bits
     - Tile clock (ps)
     - Tests
   * - 8x8
     - 256
     - 512
     - 2/1/1
     - 4
     - 0
     - 6
     - 3334
     - power_on, smoke, reorder, random_short, random_full
   * - 4x4
     - 256
     - 512
     - 2/1/1
     - 4
     - 0
     - 4
     - network
     - smoke, strobes, narrow, decerr, slverr, reorder, same_id, reset,
       random_uniform, random_transpose, qos_*
   * - 1x7
     - 128
     - 64
     - 1/1/1
     - 3
     - 1
     - 8
     - 3334
     - power_on to random_mixed (15 tests)
   * - 3x5
     - 512
     - 512
     - 2/2/2
     - 8
     - 2
     - 5
     - 3334
     - smoke, narrow, fixed_long, multi_packet, decerr, slverr, reorder,
       backpressure, random_neighbour, random_mixed, regs_short
   * - 16x16
     - 256
     - 256
     - 2/1/1
     - 4
     - 0
     - 6
     - network
     - random_short
   * - 2x2
     - 128
     - 128
     - 2/1/1
     - 4
     - 0
     - 3
     - 3334
     - power_on to random_mixed (18 tests), regs, qos_rate
   * - 1x1
     - 256
     - 512
     - 2/1/1
     - 4
     - 0
     - 16
     - network
     - power_on to random_mixed (13 tests), regs
   * - 5x1
     - 128
     - 256
     - 1/2/0
     - 2
     - 1
     - 4
     - 1500
     - smoke, widths, reorder, backpressure, random_uniform, random_mixed,
       regs_short
   * - 2x3
     - 128
     - 512
     - 2/1/2
     - 3
     - 2
     - 6
     - 2903
     - smoke, widths, same_id, random_mixed
   * - 3x2
     - 256
     - 64
     - 1/2/1
     - 8
     - 0
     - 2
     - 5000
     - smoke, widths, slverr, random_mixed
   * - 1x3
     - 256
     - 128
     - 1/1/1
     - 4
     - 1
     - 6
     - 1300
     - smoke, widths, random_mixed
   * - 2x1
     - 256
     - 256
     - 1/1/1
     - 2
     - 0
     - 6
     - 2903
     - smoke, widths, random_mixed
   * - 1x2
     - 512
     - 64
     - 2/1/1
     - 2
     - 2
     - 6
     - 3334
     - smoke, widths, random_mixed
   * - 3x1
     - 512
     - 128
     - 1/1/0
     - 3
     - 0
     - 6
     - 1777
     - smoke, widths, random_mixed
   * - 1x4
     - 512
     - 256
     - 1/1/1
     - 2
     - 1
     - 6
     - 2500
     - smoke, widths, random_mixed
   * - perf8x8
     - 256
     - 512
     - 2/1/1
     - 4
     - 0
     - 6
     - network
     - perf_latency, perf_uniform, perf_transpose

The 2x2 build sets ``targ_outstanding`` to 4 and 1x1 to 32, the others keep
16. ID widths run from 2 to 16 bits, address widths from 32 to 64 bits and
local widths from 16 to 32 bits, and 1x1 and 1x7 place the network region at
a non-zero ``net_base``. The perf8x8 build leaves the design's assertions out,
because the simulator runs them on a far slower engine.

3.2 Quality of service
----------------------

The QoS tests count the flits that enter each router's local input from the
observation points of the interface specification, section 11. The input
buffer counts a flit until its credit leaves the credit register, which holds
a credit for one cycle, so the flits received in a cycle are the change of
``in_occupancy_o[0] + in_credit_o[0].valid`` plus the credit of the cycle
before. More than one flit in a cycle fails the test.

For an enabled regulator the testbench keeps a bucket by the rule of the
interface specification, section 10, started full when the check is armed
after the registers are written. It must never fall below minus one packet,
which is the same as at most ``DEPTH + RATE * c / 256 + max_pkt`` flits in
every window of *c* cycles (``DEPTH`` raised to ``max_pkt``). The
specification gives no lower bound, so the testbench only requires a
saturated source to reach half its programmed rate, which catches a regulator
that starves its port. A disabled regulator with a low rate programmed must let
every busy source past that bound. In ``qos_priority`` the sources whose
x + y is even issue AxQOS 15 and the others 0, and the mean request latency
(handshake at the source to AR or AW valid at the target) of the high class
must be below that of the low class. At saturation (``qos_priority_load``) it
must be below the low class's mean by 10 %, the margin the reference model
states (``kSaturationMarginPct``). In ``qos_starve`` the high sources send
40 writes and reads each and the low sources 6 each, all to the middle tile,
and every low request must reach its target within 2,000 network cycles of
its handshake (``qos_low_bound``). The class means are not compared there,
because the classes carry unequal loads. The margin is that of the interface
specification, section 10. The bound is a choice of the test, because the
specification bounds a low packet only at each port choice (at most four high
packets pass it) and gives no end-to-end bound for a low-priority request.

``qos_tile_reset`` enables the request regulators of every tile at a low rate,
resets one tile, and then saturates every tile with neighbour writes. The
other tiles must stay within the bound, and the reset tile, whose ``QOS_EN``
the reset clears, must pass it.

3.3 Registers
-------------

``regs`` writes and reads every register of the map from the specification's
values, typed into ``dv/model/reg_map.h``, with random PPROT. The test of
``sw/wn_regs.h`` (``dv/sw/wn_regs_check.c``, part of ``make test-top``)
compiles the header as C99 with warnings as errors and compares each offset
and field with the same file.

The reference model keeps ``ERR_STATUS``, ``ERR_ADDR`` and ``ERR_INFO`` of
every tile. An error is captured only while the model's ``ERR_STATUS`` is
zero. A decode error and a multicast read give AxADDR of the burst. An error
response gives the network address of a failing packet's first beat, with
that packet's status. Packets of one burst may return in any order, so when
several of them fail, each of their addresses and statuses is accepted. A
transaction ended by a network reset gives address 0, ID 0 and SLVERR. A tile
reset and a reset of both domains clear all three registers of the tile, a
network reset alone leaves them, and clearing ``ERR_STATUS`` leaves
``ERR_ADDR`` and ``ERR_INFO``. The model sets a kind when the response
reaches the initiator's bus functional model, so the tests separate errors
whose order matters with ``sync``. The address of an error from a multicast
ack is not checked, because the answering tile is not fixed.

``err_capture`` raises DECERR and SLVERR at the target in reads and writes of
one to three packets, unaligned starts included, and decode errors of
multi-packet bursts in both directions. It reads the registers after each
error, after a second error that must leave the first capture in place, in
the first cycle after a tile reset and after a network reset, and after a
reset of both domains. It also issues failing accesses in the first cycle
after a tile and a network reset, and ends transactions with a network reset
to capture ``NET_RESET``, and captures a multicast read and a write to an
empty set. Every case but one has exactly one failing packet, so its expected
value is unique. Capture when several errors report in one cycle and
``MC_MAP`` words of more than 15 tiles are not exercised at the top level.

3.4 Performance checks
----------------------

The four performance tests run in ``make test-top`` and alone in
``make perf``, which also runs ``perf_latency`` on the asynchronous 8x8 build
as a figure only. A met target is a check that fails the test: latency of
reads, one-word and full 256-byte writes above 3H + 6, transpose throughput
below 0.45, a broadcast crossing other than its tree's links, and a broadcast
reaching its last tile after more than 48 cycles. Uniform throughput below
0.6 fails ``perf_uniform`` in the same way. A test file can name a missed
target with ``known_miss`` (``throughput``, ``full_write`` or ``broadcast``),
which prints its figure as a known miss instead of failing. No test names one
at present, because every target is met.

``perf_mcast_stream`` runs in ``make perf`` only, on perf8x8. Tile 0 streams
256-byte broadcasts through a window that holds every tile, with 32 writes
outstanding and 16 IDs, and then every tile does the same. Each run warms up
for 1,000 cycles and counts the packets that reach the target ports over the
next 4,000. A broadcast leaves one packet at every tile, so the packets over
the number of tiles give the broadcasts accepted. The specification sets no
target for this rate, so the test prints a figure and judges nothing.

3.5 Run time
------------

Nearly all of a top-level run is spent in the simulator's model of the design.
A profile of ``perf_uniform`` on perf8x8, with its warm-up and window cut to
1,000 and 2,000 cycles (3,829 network cycles in all), put about 96 % of the
samples in the simulator's model and run-time code and under 4 % in the
harness, the reference model and the tile models together. The falling clock
edges take under 1 % of the evaluation time. Without assertions the 8x8
network simulates about 65 network cycles per processor second when idle and
25 to 29 under saturating traffic, so each throughput run of about 23,000
cycles costs 13 to 15 processor minutes. With assertions the simulator moves
to its assertion engine, which runs the 8x8 network at about 9 cycles per
processor second (``smoke`` on 8x8, 760 cycles in 88 s).

The table below gives what each option or change did to the processor time
of the same run or build. The machine was shared at load averages of 14 to 30
during these runs, which moves a processor time by up to about 10 %, so only
larger differences are taken as real. Runs marked as side by side ran at the
same time on one load. Every changed run, except the probe that switches the
stall monitor off, gave the same log as the run before it, line for line.

.. list-table::
   :header-rows: 1
   :widths: 30 26 14 14 16

   * - Option or change
     - Run or build (make target)
     - Before (s)
     - After (s)
     - Result
   * - ``--timing`` left out
     - profiling run, ``top-build-perf8x8``
     - 162
     - 151
     - noise, kept
   * - ``-O3`` instead of ``-O2``
     - profiling run, ``top-build-perf8x8``
     - 162
     - 151
     - noise, kept ``-O2``
   * - build cache of the simulator
     - ``top-build-perf8x8``
     - 276
     - 266
     - none, not used
   * - stall monitor switched off (probe only)
     - profiling run, ``top-build-perf8x8``
     - 162
     - 146
     - bound on its cost
   * - one DPI call per tile and edge, stall window as a testbench input
     - profiling run with a 300-cycle window, ``top-build-perf8x8``, side by
       side
     - 47.6
     - 46.3
     - adopted
   * - no model optimisation with assertions
     - ``top-build-8x8``
     - 196
     - 10
     - adopted
   * - no model optimisation with assertions
     - ``smoke`` on 8x8, side by side
     - 89.7
     - 87.5
     - adopted
   * - no model optimisation with assertions
     - ``random_mixed`` and ``reset_net`` on 2x2, side by side
     - 10.1, 6.8
     - 8.9, 6.4
     - adopted
   * - harness objects shared through ccache
     - ``top-build-2x2`` without optimisation
     - 42
     - 7
     - adopted
   * - no model optimisation without assertions
     - profiling run with a 300-cycle window, ``top-build-perf8x8``, side by
       side
     - 47.1
     - 51.2
     - perf8x8 keeps ``-O2``
   * - no model optimisation without assertions
     - ``random_mixed`` and ``qos_rate`` on 2x2 without assertions
     - 2.7, 8.1
     - 2.7, 8.1
     - no change
   * - assertions left out (probe only)
     - ``random_mixed`` and ``qos_rate`` on 2x2, side by side
     - 8.8, 31.1
     - 2.7, 8.1
     - cost of the assertion engine

The ``--threads 2`` option was tried but not timed to the end, because at a
load of 28 its threads waited on each other. CI fills every core with jobs,
so it would not lower the processor total. The perf8x8 build keeps ``-O2``,
because its runs are the longest jobs of CI and took 9 % longer without it.
The 16x16 build keeps it too, because its build without it has not finished
(section 9).

The builds and their CI tests are listed below. Every build except perf8x8
runs with the design's assertions.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Build
     - CI tests
     - Model optimisation and notes
   * - 8x8
     - 8
     - none, asynchronous tile clock
   * - 16x16
     - 2
     - ``-O2``, synchronous tile clock, AXI width 256
   * - perf8x8
     - 4
     - ``-O2``, no assertions, the four performance tests of section 3.4
   * - 4x4, 1x7, 2x2
     - 27, 26, 37
     - none
   * - 3x5, 1x1
     - 17, 14
     - none
   * - 5x1, 4x3, 7x1
     - 7, 6, 6
     - none
   * - 2x3, 3x2, 1x2, 1x3, 1x4, 2x1, 3x1
     - 3 or 4 each
     - none

The table above predates the tests below, whose processor times were measured
on the same loaded machine. Together they add about 9 processor minutes to
``make test-top``. ``perf_mcast_stream`` runs in ``make perf`` only and took
470 processor seconds.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Build
     - Processor time (s)
   * - random_full
     - 4x4, 3x5
     - 19, 21
   * - err_capture
     - 4x4, 3x5, 1x7, 2x2
     - 93, 204, 40, 16
   * - qos_starve
     - 4x4
     - 60
   * - reset_mcast_target
     - 4x4
     - 45
   * - w_early
     - 2x2, 1x7
     - 4, 6
   * - mcast_table_change, qos_tile_reset
     - 2x2
     - 7, 7
   * - reset_open_time
     - 2x2
     - 2 (fails at its first error); 131 on 1x7, where it passes and is not
       in the CI list

3.6 Single-domain resets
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

Every test measures the opening of the ports after each reset and prints the
longest, and a test that names ``open_time`` judges it (``reset_open_time``,
``err_capture``, ``reset_mcast_target``, ``qos_tile_reset`` and ``w_early``).
After the release of a tile reset, a network reset or both, at a tile with no
transaction left open, the first AR or AW handshake of a request that waited
from the first cycle must be seen within 4 network cycles
of the later reset input with ``tile_sync`` set, and within 8 network and 7
tile cycles without it. A register access started in the first cycle after a
tile reset must complete within 4 tile cycles. These bounds are those of the
interface specification, section 4 (a reset ends at the second edge of its
clock, and the port opens in the first cycle after, or within 6 network and 3
tile cycles), plus the edge at which the bus functional models sample. Once
PREADY has been seen high, any later wait state fails the test, because the
register port inserts none, in every test. ``reset_open_time`` repeats the
stimulus of ``reset_response_crossing``, short resets of a target that every
tile reads, with the opening judged.

3.7 Multicast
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

3.8 Allocation under load
-------------------------

The tests below load VC allocation, the release of downstream VCs and the
per-input switch order of the microarchitecture, sections 4.1 to 4.3. A
single-beat read of 8 bytes is a header-only request and a response of a
header and one data flit. A one-word write is a request of two flits and a
header-only ack. Streams of either keep one-flit packets following each other
on one VC at every hop, which is where a VC admitted and released in one
cycle must be free again in the next. A test passes when every response and
every target burst match the reference model, the checkers of section 2 hold
and each group drains before its ``deadline`` and within the watchdog.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - read_stream
     - every tile writes 512 bytes to itself, then reads them back in 8-byte
       single beats from its east neighbour (64 reads per source), from the
       far tile (64), from the middle tile with every source at once (32), and
       from its north and west neighbours together (32 each), up to 64 reads
       outstanding per source
   * - write_stream
     - every tile streams 64 one-word writes each to its east, north and far
       tile in turn, one 256-byte block per write, then reads all 192 words
       back at once
   * - saturate_mixed
     - every tile writes one block at every tile and waits for the acks, then
       queues 40 transactions: 256-byte writes to uniform random tiles, 20 %
       multicast 256-byte writes (half to window 0, which holds every tile,
       half to seven random windows) and 15 % 256-byte reads of the blocks
       written first, with up to 64 writes and 64 reads outstanding

On the 1x7 ring the east and west neighbours are the tile itself, so those
streams stay in the tile's own router. ``saturate_mixed`` is made by the
``saturate`` command of the test file. Each
source keeps to 256-byte blocks of its own at every tile, cycling its unicast
writes per destination and its multicast writes through a further quarter of
them. No source then waits on another's block lock, and every source has a
write ready while its outstanding limit allows. The harness does not observe
buffer occupancy, so whether every buffer fills is not checked.

The table below gives the processor time of each test, measured as in
section 3.5 on a shared machine. A test is in the CI set where it takes under
two minutes. ``read_stream`` on 4x4 and 3x5 is run by hand through its result
file (``$(BUILD)/top/4x4/read_stream.result``).

.. list-table::
   :header-rows: 1
   :widths: 14 14 24 24 24

   * - Build
     - VCs a/e/m
     - read_stream (s)
     - write_stream (s)
     - saturate_mixed (s)
   * - 2x2
     - 2/1/1
     - 21
     - 14
     - 14
   * - 1x7
     - 1/1/1
     - 50
     - 32
     - 56
   * - 3x5
     - 2/2/2
     - 208
     - 93
     - 84
   * - 4x4
     - 1/1/1
     - 137
     - 62
     - 90

3.9 Statements without a test
-----------------------------

The statements of the interface specification listed below have no top-level
test. Every other port, register field, error and reset outcome it names is
checked by a test of this section.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Section
     - Statement
     - Reason
   * - 2
     - A configuration value outside its range stops elaboration.
     - No build is made to fail on purpose.
   * - 2, 10
     - A header that waited ``age_threshold`` cycles ranks as high.
     - Not visible at the ports.
   * - 3.2
     - The ports of ``wn_tile`` on their own (straps and link ports).
     - Exercised only inside ``wn_noc``.
   * - 10
     - At each port choice a waiting low packet is passed by at most four high
       packets.
     - The choice is inside the port. ``qos_starve`` bounds the latency of low
       requests instead, with a bound of its own.
   * - 10, 12
     - QoS settings reach the network domain two to three network cycles
       after the write, and the bucket after a network reset.
     - Sub-cycle timing inside the crossing.
   * - 12
     - Precedence when several errors are reported in one cycle, and capture
       against a clear written in the same cycle.
     - The cycle of a report inside the port is not visible, so a test cannot
       place two reports in one cycle.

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

The directed tests are listed in the table below. Random traffic runs on
rings and tori of every configuration from 128-bit to 512-bit flits, two VCs
per class, eight shared packets and two link stages.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case and check
   * - ``single:race``
     - two inputs race for one output whose shared space fits one packet
   * - ``single:priority_body``, ``single:priority_head``
     - a low-priority packet against saturating high-priority headers, bound
       79 cycles
   * - ``single:stream``
     - back-to-back streaming, contiguous packets at every output
   * - ``single:starve``
     - one-flit packets against a waiting full-size packet
   * - ``single:one_flit_train``
     - forty one-flit packets on one input VC to one output, each admitted and
       granted the switch in the same cycle. Every packet takes the adaptive
       VC, and packets that arrive in consecutive cycles leave in consecutive
       cycles.
   * - ``single:mc_order``
     - a multicast copy whose late branches re-read from the header, more than
       ``max_pkt`` reads without its tail, while a unicast VC of the same input
       has flits waiting. At most ``max_pkt`` multicast reads fall between a
       unicast flit's arrival plus the zero-load latency and its departure.
   * - ``ring8x1:ring_escape``, ``ring1x8:ring_escape``
     - escape saturation on rings in both directions

Every run also carries the router's assertions, among them that a downstream
VC is busy exactly while an input VC holds it, from admission until its tail
wins the switch.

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
       target port in both clock modes against an SRAM model with
       out-of-order responses, with W gaps allowed only where the payload came
       more slowly than the network delivers it at zero load
   * - ``test-route``, ``test-xbar``, ``test-link``
     - every source and destination pair for sizes 1 to 16, escape paths hop
       by hop, header rewrite, 0 to 2 link stages
   * - ``test-csr``, ``test-qos``, ``test-ram``
     - every register, error capture and interrupt, multicast sets from
       bitmaps and wrapping rectangles; the token bucket against a model;
       every RAM shape
   * - ``test-mctree``
     - the multicast split, lookahead route and header rewrite walked hop by
       hop through a real crossbar against a reference tree, on 31 sizes and
       flit widths: every destination exactly once, the tree's links, trunks
       in Y and branches in X, dateline VCs per direction
   * - ``test-cdc-reset``, ``test-targ-netrst``
     - each reset alone in mid-packet on the four crossings in both clock
       modes, an access in the first cycle after each reset, the guard
       counts, epoch discard and write hold, target error responses and the
       hold of new requests behind them, target bursts finished across a
       network reset, the multicast queue credits
   * - ``test-cdc-reset-cut``
     - the error response case with the tile's answer cut in mid-packet behind
       complete ones, which fails and is listed in the known issues
   * - ``formal-sim``
     - the formal checkers of the input buffer bound into its testbench, with
       and without multicast VCs

6. Mutants
==========

``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each row gives one RTL
line, its old and new text and the test that must catch it. ``make mutants``
applies every row to a copy of the repository and runs the row's test there,
so the product tree is never changed. A run fails when more than two rows
survive. A failure reported by the testbench, an assertion or the cycle
watchdog is a kill. A build error or a run that reaches the wall-clock limit
is not.

The rows were drawn by ``dv/mutants/draw.py`` with ``shuf`` and a fixed
random source, half in control logic, with the fault picked from a fixed list
of operators. Each draw was committed before its first run. Later draws only
add rows, and a row leaves only when its mutant does not build or its line is
gone. The first draw gave M001 to M038 across the units. The second gave
M039 to M050 in the multicast split, route and header rewrite, in the ack
counting of the reorder buffer (``--units wn_rob_wr:81-176``, a line range
of the draw) and in the two port guards. The third gave M051 to M060 in the
router's allocation and multicast logic. It was made as four draws, one per
part, so that every part got rows, and its draws are listed in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 40 48 12

   * - Part
     - Units and line ranges
     - Rows
   * - pending read, list update, free list and multicast regions of the
       input buffer
     - ``wn_inbuf:130-518``
     - 4
   * - per-branch admission and the output port's request outcomes
     - ``wn_vcalloc:161-189+279-287+442-471``, ``wn_outport:211-272``
     - 2
   * - switch grants and per-input VC order
     - ``wn_swalloc:90-186``
     - 2
   * - release decode and next state of the output port
     - ``wn_outport:274-317``
     - 2

Each row names the shortest test found to catch it. A row of the router suite
names the one run that kills it, as a ``ROUTER_RUNS`` setting beside
``test-router`` (M029 ``single:starve``, M031 and M032 ``single:random``). The
multicast route and rewrite rows M039, M040, M042 and M044 run against
``test-xbar``, which drives headers that no split produces and catches each in
seconds. ``test-mctree`` also caught M039, M042 and M044, M039 after 215
processor seconds. M043 runs against ``test-rob-3x5`` because the 3x5 torus
has halves of unequal height. M038 runs against ``test-xbar``, which catches
it in 2 s. Under this mutant ``test-mctree`` runs about 58 times as long as
without it before it fails. Of the third draw, M056 and M057 run
against ``single:random:1:150`` and M060 against ``single:race:1:0``.

The outcome of the last run is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - Rows
   * - killed by the catching test
     - 38
   * - proved equivalent (``make mutants-equiv``)
     - M030, M041, M048, M055 and M059 (eqy), and M009, M021, M022, M036,
       M050, M054 and M058 (SymbiYosys miter, abc pdr)
   * - killed by a new check
     - M018, by the check of unused request header fields in ``test-rob``,
       M035, by ``test-xbar``, M045, by the error response case of
       ``test-cdc-reset``, and M053, by the check of the multicast-only ports
       of unicast VCs in ``test-inbuf``
   * - removed, line gone
     - M002, whose line left the input buffer when its occupancy began to
       count credits, and M024, whose line in the target port changed when
       the first W beat of a burst began to issue in the cycle that starts it
   * - waived
     - M004 and M028

The rows per unit are listed below, with removed rows left out.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 16 12

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Waived
   * - ``wn_inbuf``
     - 7
     - 5
     - 1
     - 1
   * - ``wn_route``
     - 2
     - 2
     - 0
     - 0
   * - ``wn_link``
     - 1
     - 1
     - 0
     - 0
   * - ``wn_xbar``
     - 2
     - 1
     - 1
     - 0
   * - ``wn_vcalloc``
     - 6
     - 3
     - 2
     - 1
   * - ``wn_swalloc``
     - 2
     - 1
     - 1
     - 0
   * - ``wn_outport``
     - 3
     - 2
     - 1
     - 0
   * - ``wn_mc_route``
     - 2
     - 2
     - 0
     - 0
   * - ``wn_mc_next``
     - 6
     - 6
     - 0
     - 0
   * - ``wn_mc_split``
     - 4
     - 2
     - 2
     - 0
   * - ``wn_qos``
     - 1
     - 1
     - 0
     - 0
   * - ``wn_rob_wr``
     - 3
     - 2
     - 1
     - 0
   * - ``wn_rob_rd``
     - 2
     - 2
     - 0
     - 0
   * - ``wn_rob_list``
     - 1
     - 1
     - 0
     - 0
   * - ``wn_ni_init_geom``
     - 2
     - 2
     - 0
     - 0
   * - ``wn_ni_init_rd``
     - 1
     - 1
     - 0
     - 0
   * - ``wn_ni_targ_rdata``
     - 1
     - 1
     - 0
     - 0
   * - ``wn_cdc_pack``
     - 1
     - 1
     - 0
     - 0
   * - ``wn_cdc_inj``
     - 2
     - 0
     - 2
     - 0
   * - ``wn_cdc_ini_guard``
     - 1
     - 0
     - 1
     - 0
   * - ``wn_cdc_targ_guard``
     - 3
     - 3
     - 0
     - 0
   * - ``wn_csr``
     - 2
     - 2
     - 0
     - 0
   * - ``wn_ram_1r1w``
     - 1
     - 1
     - 0
     - 0
   * - total
     - 56
     - 42
     - 12
     - 2

Two survivors are waived. M004 sets the input register's tail flag to one in
reset. The flag is read only together with the valid flag, except on a read
of an empty VC, which the router never issues. A miter proof with that
assumption did not finish within eight minutes. M028 turns a header high one
cycle after its age reaches ``age_threshold`` instead of at that cycle. No test
observes the cycle at which a header turns high, and the service bound of the
microarchitecture, section 4.3, holds either way.

The waived rows and their reasons are listed in ``dv/mutants/waivers.tsv``.
``make mutants`` does not run a waived survivor, because its run cannot
change the outcome. It prints the row as waived and not run, with its reason,
and counts it against the two survivors allowed. ``make mutants-waived`` runs
the waived rows alone.

The run of the whole table (``make mutants MUTANT_JOBS=1``, one row at a time
on the shared machine) is given below, before and after the waived rows were
left out and M038 moved to ``test-xbar``. Both runs hold the same 56 rows
with the same outcomes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Run
     - Processor (s)
     - Wall (s)
   * - every row but the proved ones
     - 1,121
     - 1,443
   * - waived rows left out, M038 on ``test-xbar``
     - 213
     - 236

In the first run, M028 took 499 processor seconds and M038 took 391.

The rows of the second draw proved equivalent are explained below.

- M041 runs the reach scan of the multicast split one slot past its end. The
  extra step reads past the pending bits and writes a reach bit that does not
  exist, so nothing that is used changes.
- M048 widens the header slice of a response in the initiator guard. The
  header function takes only the header's own bits.
- M050 gives the write side of the reorder buffer an all-ones retire slot
  when no slot is granted. Every use of that slot is qualified by the retire
  flag, which is set only with a grant. The proof cuts every register into a
  shared input and a compared output, so it holds from any state. It took
  144 s, where eqy with a partition per bit had not finished after twenty
  minutes.

M045 lets a request into a tile that is back up from reset while the last
error response of that reset still waits in the guard's error register.
``test-cdc-reset`` now holds the response credits until the tile's answers
stall, resets the tile and presents a new request once the tile is up. It
then returns one credit every 20 cycles and checks at the target guard's
ports that the request passes into the tile only after every error response
of the reset has left the guard (microarchitecture, section 7.3).

The table below gives the run of each row of the second draw, measured one
row at a time on a shared machine. The processor time counts the make of
the copy and everything it starts. The proofs ran with two jobs and give wall
time only.

.. list-table::
   :header-rows: 1
   :widths: 10 34 26 10 10 10

   * - Row
     - Line
     - Test
     - Outcome
     - Wall (s)
     - CPU (s)
   * - M039
     - ``wn_mc_next.sv:65``
     - ``test-xbar``
     - killed
     - 2
     - 1
   * - M040
     - ``wn_mc_route.sv:87``
     - ``test-xbar``
     - killed
     - 3
     - 1
   * - M041
     - ``wn_mc_split.sv:174``
     - ``mutants-equiv-M041``
     - equivalent
     - 32
     - \-
   * - M042
     - ``wn_mc_next.sv:53``
     - ``test-xbar``
     - killed
     - 1
     - 0
   * - M043
     - ``wn_mc_split.sv:79``
     - ``test-rob-3x5``
     - killed
     - 2
     - 1
   * - M044
     - ``wn_mc_next.sv:87``
     - ``test-xbar``
     - killed
     - 2
     - 1
   * - M045
     - ``wn_cdc_targ_guard.sv:135``
     - ``test-cdc-reset``
     - killed
     - 4
     - 1
   * - M046
     - ``wn_cdc_targ_guard.sv:140``
     - ``test-cdc-reset``
     - killed
     - 1
     - 1
   * - M047
     - ``wn_cdc_targ_guard.sv:91``
     - ``test-cdc-reset``
     - killed
     - 1
     - 1
   * - M048
     - ``wn_cdc_ini_guard.sv:160``
     - ``mutants-equiv-M048``
     - equivalent
     - 75
     - \-
   * - M049
     - ``wn_rob_wr.sv:165``
     - ``test-rob-acks``
     - killed
     - 3
     - 2
   * - M050
     - ``wn_rob_wr.sv:130``
     - ``mutants-equiv-M050``
     - equivalent
     - 144
     - \-

In the third draw, M054 survived ``test-inbuf`` and M055, M058 and M059
survived ``single:random:1:150`` before they were proved equivalent. The
reasons are given below.

- M054 resets the tail slot of every unicast list to all ones. The tail slot
  is read only as the link address of a flit that joins a list whose front is
  valid, and a list takes its front and its tail slot from the same arriving
  flit. The proof keeps the tail slots and front valid flags of both copies
  as registers from reset and cuts every other register into a shared input
  and a compared output. The registers are named before the cut, because
  the muxes that model the asynchronous reset leave them unnamed.
- M055 runs the claim release scan of the VC allocator one output past its
  end. The extra step sets a release flag of a claim that does not exist.
- M058 counts a switch read toward the per-input VC order also when no VC
  that holds its downstream VC requests. The input arbiter then grants no VC,
  so the count is not changed either way. eqy takes the arbiter's grant as a
  free input of the count's partition and cannot prove this, so the proof is
  a SymbiYosys miter that cuts every register as for M050.
- M059 runs the next-state loop of the output port one VC past its end,
  which writes only state that does not exist.

M053 drives every branch bit high on the unicast VCs of the input buffer.
The router reads these bits only for multicast VCs, but the microarchitecture
(section 3.2) gives the multicast ports as zero on unicast VCs. ``test-inbuf``
now checks every cycle that the branch, pick and tail ports of each unicast
VC are zero.

The table below gives the run of each row of the third draw, measured as for
the second draw. Rows proved equivalent give the wall and processor time that
the proof tool reports, and eqy ran with two jobs.

.. list-table::
   :header-rows: 1
   :widths: 10 34 26 10 10 10

   * - Row
     - Line
     - Test
     - Outcome
     - Wall (s)
     - CPU (s)
   * - M051
     - ``wn_inbuf.sv:467``
     - ``test-inbuf``
     - killed
     - 2
     - 1
   * - M052
     - ``wn_inbuf.sv:476``
     - ``test-inbuf``
     - killed
     - 2
     - 1
   * - M053
     - ``wn_inbuf.sv:192``
     - ``test-inbuf``
     - killed
     - 7
     - 4
   * - M054
     - ``wn_inbuf.sv:330``
     - ``mutants-equiv-M054``
     - equivalent
     - 236
     - 182
   * - M055
     - ``wn_vcalloc.sv:459``
     - ``mutants-equiv-M055``
     - equivalent
     - 389
     - 219
   * - M056
     - ``wn_outport.sv:263``
     - ``single:random:1:150``
     - killed
     - 2
     - 1
   * - M057
     - ``wn_swalloc.sv:128``
     - ``single:random:1:150``
     - killed
     - 2
     - 1
   * - M058
     - ``wn_swalloc.sv:162``
     - ``mutants-equiv-M058``
     - equivalent
     - 21
     - 7
   * - M059
     - ``wn_outport.sv:299``
     - ``mutants-equiv-M059``
     - equivalent
     - 271
     - 179
   * - M060
     - ``wn_outport.sv:309``
     - ``single:race:1:0``
     - killed
     - 2
     - 1

7. Formal proofs
================

``make formal`` runs every SymbiYosys job listed in ``FORMAL_JOBS`` of
``dv/formal/formal.mk``, and ``make formal-ci`` runs the jobs that finish in
a few minutes each on one core. A failed, undecided or timed-out job fails
either target. Each harness drives its unit from an environment that obeys
the credit protocol and whole-packet admission. The jobs are listed below
with the results and wall times of their last runs. The times were taken on a
shared machine of 8 cores under a load average of 20 or more, so they are
upper bounds.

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
     - bounded, depth 8
     - 120 s
   * - inbuf_mc cover
     - a release while another live branch is ahead, a second packet in one
       region, and its header read in its arrival cycle
     - all reached by step 6
     - 4 s
   * - router bmc
     - every property of section 7.2, traffic on three inputs
     - bounded, depth 6
     - 38 min
   * - router pair
     - every property of section 7.2, traffic on the local and north inputs
     - bounded, depth 6
     - 13 min
   * - router cover
     - a marked and a lone multicast packet of two or more branches leave
       completely, and a marked multicast flit is freed while a branch is
       still to send
     - all reached by step 5
     - 17 min
   * - net bmc
     - every property of section 7.3 and of the four routers
     - not decided (see below)
     - over 45 min

The input buffer harness ``fv_inbuf`` has 3 unicast VCs, 8 slots, 128-bit
flits and packets of 1 to 3 flits. The router and network harnesses are
described in sections 7.2 and 7.3. The three network properties of the
requirements are covered as follows:

* no loss or duplication, by the copy counts and the followed packets of the
  router (section 7.2), and on the network by its marked packet (section
  7.3, not yet decided);
* multicast release only after every branch, by ``f_mc_credit`` and
  ``f_mc_free`` of the input buffer (section 7.1) and by the release checks of
  the router;
* delivery within the bound of the microarchitecture, section 4.3, rule 4, by
  the lone-packet checks of the router, and on the network by its lone-packet
  checks (not yet decided).

The router and network proofs are bounded. Their depths and what they leave
out are given in section 7.3 and in the known issues.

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
* ``offer_i`` is one-hot or zero and names ``rd_vc_i`` in every cycle with a
  read, and in a cycle without a read it can name any VC, ready or not, or
  none;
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
ahead of the readers (step 4), and a second header in a freed region that is
read in its arrival cycle (step 6). The bounded run to depth 8 therefore
checks the stage-2 flit of that read, and passed. A run to depth 9, beside
two other runs, had not cleared step 8 after five minutes. The job
``inbuf_mc:prove`` runs abc pdr on all properties, and each job
``inbuf_mc:prove_<name>`` on one. The credit, branch and free rules were each
run alone for 23 minutes, and all properties together for 17 minutes, and
none was decided, so the rules are not proved unbounded and these jobs are
left out of both targets.

7.2 Router
----------

The harness ``fv_router`` is one router of a 2x2 torus with one VC per
class (one adaptive VC, one escape pair and one multicast pair, five VCs per
input), 512-bit flits and two shared packets, the smallest buffer the
configuration allows (35 flits per input). Packets have 1 or 2 flits and
traffic enters on the local, east and north inputs, which is enough for two
inputs to meet on every output. Only the header fields that the router reads
and the mark and index bits are free. Registers without a reset start at
zero, so the tied-off data bits stay constant. A start from a random
register state is left to the simulation runs.

The checker ``fv_router_check`` keeps the environment at the ports:

* a unicast header carries the escape route of the interface specification,
  section 9.4, and arrives on a port one productive hop from its neighbour;
* a multicast header uses a multicast VC and names any non-empty set of
  outputs other than its input port;
* a multicast header is sent only into a region whose flits have all been
  credited back, and a unicast header only when its VC reservation and the
  shared flits can take the whole packet;
* a downstream port returns a credit only for a flit it holds, and may hold
  credits for ever.

The properties are listed below. Each is one expression, asserted in the
proof and as a concurrent assertion in simulation.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Rule
   * - ``f_out_credits``, ``f_in_credits``, ``f_in_credit_vc``
     - credits plus flits on the link plus flits held downstream equal the
       buffer size on every output, the same on every input against the
       upstream count, and a credit names a VC that holds a flit
   * - ``f_out_frame``, ``f_out_route``
     - packets on each output VC are whole and in order of head, body and
       tail, and every unicast header leaves on a minimal output
   * - ``f_copies_dup``, ``f_copies_lost``
     - a flit owes one copy for every output of its set (one for a unicast
       flit, the branch count for a multicast flit). Copies never exceed what
       is owed, and nothing is owed after the buffers have been empty and no
       flit has entered for four cycles.
   * - ``f_mc_release``
     - every multicast credit of an input, weighted by the branch count of its
       packet, is matched by as many multicast copies on the outputs by the
       cycle after the credit
   * - ``f_mark_order``, ``f_mark_lost``
     - the marked packet (one at a time, under any load) leaves on every
       branch, or on one candidate output for a unicast packet, with each flit
       exactly once, in index order, framed and on one VC per output, and has
       left completely once the router has drained
   * - ``f_mark_release``
     - a credit for flit *k* of a marked multicast packet is returned only
       after every branch has read it, seen as flit *k* on every branch output
       by the cycle after the credit
   * - ``f_lone_order``, ``f_lone_release``, ``f_lone_bound``
     - a packet whose header enters an idle router alone is followed until
       another header enters. Its flits leave as for the marked packet, and
       each flit leaves every output of its set within three cycles of its
       arrival (microarchitecture, section 4.3, rule 4).

The lone-packet checks need no mark, because every output flit while the
packet is followed is one of its copies, so they also run in simulation.

The router jobs run with every property. The three-input harness passed
steps 0 to 5 (depth 6) in a run to depth 8 that was stopped during step 6,
after 22 minutes in step 5 alone. The two-input harness passed the same steps
in 19 minutes and had not finished step 6 after a further 31 minutes. The
cover job reached both multicast packets leaving completely in step 4 and a
freed flit with a branch still to send in step 5, before and after the
registered read update of the input buffer (14 minutes the second time). The
two-input job was also rerun to depth 6 after that change and passed in 13
minutes. By step 5 a header that
entered in step 1 has left its first output and a second flit can follow, so
these depths check the first hop of one or two packets and the bound of the
header flit, but no reuse of a multicast region and no full buffer.

7.3 2x2 network
---------------

The harness ``fv_net`` connects four routers of the configuration of section
7.2 with links of no stages, as ``wn_noc`` does. Each tile injects unicast
packets and multicast trunk copies as the source sends them in a torus of
two rows (a plus copy for its own row, a minus copy for the other row, each
with a non-empty map) and takes every flit from its ejection port, returning
credits freely. Each router carries its own ``fv_router_check``, which
assumes the rules of section 7.2 on the tile ports only and asserts them on
every network port (``f_env_in``, ``f_env_out``), so the lookahead route,
admission and framing of every hop are checked. ``fv_net_check`` adds the
properties below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Rule
   * - ``f_link_credits``
     - on every one of the 16 links, the upstream credit count plus the flit
       on the link plus the downstream buffer occupancy plus the credit on the
       link equal the buffer size
   * - ``f_net_order``, ``f_net_lost``
     - the marked packet (one in the network at a time) is ejected at every
       tile of its set and at no other, each flit exactly once and in order,
       and has been ejected everywhere once the network has drained
   * - ``f_net_lone_order``, ``f_net_lone_bound``
     - a packet injected alone into an idle network is ejected as above, each
       flit within 9 cycles of its injection (section 4.3 of the
       microarchitecture, three cycles for each of up to three routers)

The job ``net:bmc`` has not checked a step yet. Reading and flattening the
four routers took 32 minutes under the machine's load, and a first run was
stopped while the model was being prepared. A second run had not finished
reading the routers after 16 minutes. A packet needs at least eight steps to
cross one link and be ejected, so none of these properties is proved on the
network.

7.4 Checkers in simulation
--------------------------

``make formal-sim`` builds the input buffer testbench (section 5) with
``dv/formal/fv_bind_inbuf.sv``, which binds ``fv_inbuf_check`` into every
``wn_inbuf`` without multicast VCs and ``fv_inbuf_mc_check`` into the others,
and runs it. The last run of its six configurations passed, three of them with
multicast VCs and between 2,565 and 5,488 multicast reads each. A build with
``a_mc_branch`` inverted in a copy of the checker failed at cycle 45, which
shows that the bound checker runs.

``dv/formal/fv_bind_router.sv`` binds ``fv_router_check`` into every
``wn_router`` of the router testbench (``make test-router``) and of every
top-level build, request and response networks alike. The environment rules
become assertions on the neighbours, and every property of section 7.2 runs
as a concurrent assertion except the marked-packet ones, because no
testbench marks a packet. The lists ``ROUTER_CHECKERS`` and ``TOP_CHECKERS``
hold the two files and can be emptied to build without them.

With the checker bound, all 63 runs of ``make test-router`` passed, among
them the multicast runs of every router configuration. Copies of the checker
with the hop bound lowered to two cycles, and with the multicast release
compared one cycle earlier, failed ``single:race``, ``single:mc_order`` and
``single:mc_random``, which shows that the lone-packet bound and the release
check are exercised and are tight.

Of the top-level builds, only the 4x4 build was run with the checker. The 23 of its 27
tests that were run all passed, among them every multicast test but
``mcast_hold``, two single-domain resets, ``saturate_mixed`` and ``random_uniform``. These ran before
the registered read update. The rest of its
list and the other builds were not run with it. After the registered read update of the input buffer, seven ``single``
router tests (``random``, ``race``, ``reset`` and four multicast tests) and
``make formal-sim`` passed with the checkers. Of the router jobs, the
three-input bmc job was run only on the RTL before that change.

8. Coverage
===========

Line and branch coverage of ``rtl/`` is measured with Verilator, because the
simulator counts none. When ``coverage`` is one of the goals of make, as in
CI, the builds of ``make test`` listed below are made by Verilator with line
and branch counters instead of by the simulator, in ``build/cov/``. Each of
their runs passes or fails ``make test`` as before and also writes its data
file, so no test runs a second time for coverage. Every other build keeps the
simulator. ``make coverage`` merges the data with ``verilator_coverage`` and
writes ``build/cov/coverage/report.txt``, and ``make coverage-report`` writes
the report again from the data that is there. Testbench files carry no
counters, and a point shared by several instances or parameter sets counts
once.

The builds with counters and their runs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Build
     - Runs
   * - unit testbenches
     - ``test-ram``, ``test-link``, ``test-qos``,
       ``test-csr``, ``test-mctree``, ``test-cdc``, ``test-targ-netrst`` in
       both clock modes, and ``test-rob`` on the 2x2 configuration with its
       throughput run
   * - router suite
     - the 15 runs of the single configuration
   * - top level
     - the 14 tests of the 1x1 build

A build with counters costs many times the processor time of the simulator's
build (section 8.5), so only the builds above carry them. The route,
crossbar and input buffer unit builds, the other configurations of
``test-rob`` and its multi-ack test reached no point that these miss. ``test-cdc-reset`` and
``test-targ`` keep the simulator (Known Issues, item 12). The builds with
counters compile their C++, the Verilator runtime included, without
optimization, because their runs are short and the compile takes most of
their processor time. ``test-mctree`` keeps ``-O1``, because its run is long.

The report gives lines and branches per file, per unit group and in total,
every line and branch that was not hit, the exclusions, and the cover points of
the test plan per top-level build (section 8.4). The target fails when a run
fails or leaves no data (a top-level test listed in ``TOP_KNOWN_FAIL``
excepted), a module of ``rtl/`` that is not excluded has no data, a data
file, log, result, exclusion or plan line cannot be parsed, lines or branches
are below 90 % in total, or a cover point is not hit in a build that must hit
it.

8.1 Results
-----------

The last CI run, on the builds of section 8 as they are now, gave 98.4 % of
lines and 98.1 % of branches in total, with every cover point hit in its
builds (``make coverage``). The tables below are from the earlier run that
section 8.5 describes.

The figures below were measured by ``make coverage-report`` on the data of
the runs in the table above, all passing. The ``test-inbuf``, router and 1x1
builds were made and run again after the input buffer's registered read
update was merged, and the other builds with counters hold no file that it
changed. Both totals are above the 90 % target. The table below gives them per
unit group.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit group
     - Lines
     - Branches
   * - common
     - 47 of 47 (100.0 %)
     - 42 of 42 (100.0 %)
   * - router
     - 530 of 531 (99.8 %)
     - 311 of 312 (99.7 %)
   * - initiator port
     - 395 of 395 (100.0 %)
     - 271 of 272 (99.6 %)
   * - target port
     - 159 of 159 (100.0 %)
     - 144 of 146 (98.6 %)
   * - crossings
     - 178 of 200 (89.0 %)
     - 181 of 194 (93.3 %)
   * - registers and QoS
     - 119 of 119 (100.0 %)
     - 40 of 40 (100.0 %)
   * - Total
     - 1428 of 1451 (98.4 %)
     - 989 of 1006 (98.3 %)

The files below 90 % are all crossing files whose missing points are the reset
paths of section 8.3. The table below lists them.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``wn_cdc_ini_guard.sv``
     - 22 of 25 (88.0 %)
     - 25 of 28 (89.3 %)
   * - ``wn_cdc_inj_queue.sv``
     - 2 of 4 (50.0 %)
     - 24 of 26 (92.3 %)
   * - ``wn_cdc_ramfifo.sv``
     - 10 of 19 (52.6 %)
     - 16 of 18 (88.9 %)
   * - ``wn_cdc_targ_guard.sv``
     - 57 of 65 (87.7 %)
     - 30 of 34 (88.2 %)
   * - ``wn_cdc_tile_inj.sv``
     - 12 of 12 (100.0 %)
     - 5 of 6 (83.3 %)

8.2 Exclusions
--------------

Each exclusion in ``dv/coverage/exclusions.txt`` carries its reason, and the
report repeats them. The table below lists them.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Pattern
     - Reason
   * - ``rtl/macro_models/*.sv``
     - simulation models of the PDK register files, replaced by the macros in
       layout
   * - ``rtl/top/wn_tile.sv``
     - instances and continuous assignments only, which carry no line or
       branch points
   * - ``rtl/top/wn_tile_top.sv``, ``rtl/top/wn_noc_top.sv``
     - synthesis and lint tops holding one instance, not used by the
       testbenches
   * - ``rtl/top/wn_noc.sv`` lines 51 to 78
     - neighbour and port functions, evaluated only at elaboration for the
       link wiring
   * - ``rtl/common/wn_ram_1r1w.sv`` lines 43 to 57
     - macro choice functions, evaluated only at elaboration
   * - ``rtl/ni/wn_csr.sv`` lines 84 to 90
     - flit width code function, evaluated only at elaboration for ``CONFIG``
   * - ``rtl/common/wn_fifo.sv`` lines 52 to 55
     - flush branch, unreachable because every instance ties ``flush_i`` low
   * - every file, the blocks under ``ifndef SYNTHESIS``
     - assertions and their helper logic, which synthesis leaves out. Their
       failure arms are never taken in a passing run. The guard removed 51
       lines and 30 branches from the count, two of those branches not hit.

8.3 Lines and branches not hit
------------------------------

Every line and branch that the runs with counters did not reach was read. The
table below gives each with its reason. The crossing paths of a reset in
mid-packet are the scope of ``test-cdc-reset`` (section 5), which runs on the
simulator because its Verilator build fails (Known Issues, item 12), so they
are not measured.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File, lines or branches
     - Reason
   * - ``wn_cdc.sv`` branch 314 (if)
     - count of old multicast packets decremented after a link reset with
       multicast packets held, in the scope of ``test-cdc-reset``
   * - ``wn_cdc_ini_guard.sv`` lines 135, 136 and 217, branches 137, 179 and
       222 (if)
     - padding of a request cut by a tile reset in mid-packet, the pass flag
       of a response when the tile goes down, and the stale epoch of a
       network reset, in the scope of ``test-cdc-reset``
   * - ``wn_cdc_inj_queue.sv`` lines 103 and 104
     - header slot given back when a packet is dropped in mid-packet, in the
       scope of ``test-cdc-reset``
   * - ``wn_cdc_ramfifo.sv`` lines 29 to 34 and 83 to 88
     - drop of a whole queue and rewind of the write pointer by a dropped
       packet, in the scope of ``test-cdc-reset``
   * - ``wn_cdc_targ_guard.sv`` lines 276, 277, 288 to 290 and 320 to 322,
       branches 291, 297, 323 and 326 (if)
     - flush of a response cut by a tile reset, and the error responses that
       the guard makes for requests owed across a reset, in the scope of
       ``test-cdc-reset``
   * - ``wn_cdc_tile_inj.sv`` branch 129 (if)
     - tile port closing inside a packet, in the scope of ``test-cdc-reset``
   * - ``wn_ni_init_wr.sv`` branch 572 (then)
     - a write already refused by decode, and so carrying its own response,
       that is still buffered when a network reset alone starts. No run with
       counters makes the two meet.
   * - ``wn_ni_targ.sv`` branch 430 (else)
     - response header waiting in ``EmitHdr`` because the response crossing
       refuses it. The runs with counters never fill that crossing.
   * - ``wn_ni_targ_wdata.sv`` branch 384 (if)
     - write drain that starts without issuing its first beat in the same
       cycle. Every start in the runs with counters issued at once.
   * - ``wn_mc_next.sv`` line 97
     - empty default arm of the case on the ``Port`` parameter. Only the
       local output's instance takes it, and the empty arm's counter stays at
       zero there.
   * - ``wn_vcalloc.sv`` branch 68 (if)
     - compare of a second adaptive VC's free count on a network output,
       which exists only with two adaptive VCs. The single router
       configuration has one, the 1x1 build sends nothing on network outputs,
       and the router configurations with two carry no counters.

8.4 Cover points
----------------

The cover points of the test plan are the harness's own counters, which every
top-level run prints in the COVER section at the end of its log. They are
listed in ``dv/coverage/cover_points.txt``, each with the builds that must hit
it, and counted per build over the CI tests of the builds 1x7, 2x2, 2x1, 4x3,
4x4 and 7x1, which ``make test`` runs in any case. The burst types must be hit
in 1x7, 2x2, 2x1 and 4x4, whose AXI widths are 64, 128, 256 and 512 bits, the
one-wide points in 1x7, 2x1 and 7x1, and the two halves of a multicast in
4x3, whose halves hold two rows and one. Every other point must be hit in at
least one of the six builds. A failed run counts no point. The 2x1, 4x3 and
7x1 runs were made after the input buffer change was merged, and the 1x7, 2x2
and 4x4 runs before it. The table below gives, for each point, the test
that hits it most often in each build that must hit it, or in the first build
that hits it where any build may.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Point
     - Builds
     - Build and test that hit it most
   * - ``write_INCR``
     - 1x7, 2x2, 2x1, 4x4
     - 1x7/write_stream, 2x2/write_stream, 2x1/widths, 4x4/write_stream
   * - ``write_FIXED``
     - 1x7, 2x2, 2x1, 4x4
     - 1x7/reset, 2x2/reset_long_hold, 2x1/widths, 4x4/reset
   * - ``write_WRAP``
     - 1x7, 2x2, 2x1, 4x4
     - 1x7/random_uniform, 2x2/reset_long_hold, 2x1/widths, 4x4/reset
   * - ``read_INCR``
     - 1x7, 2x2, 2x1, 4x4
     - 1x7/read_stream, 2x2/read_stream, 2x1/widths, 4x4/write_stream
   * - ``read_FIXED``
     - 1x7, 2x2, 2x1, 4x4
     - 1x7/reset, 2x2/reset_long_hold, 2x1/widths, 4x4/reset
   * - ``read_WRAP``
     - 1x7, 2x2, 2x1, 4x4
     - 1x7/mcast_random, 2x2/reset_long_hold, 2x1/widths, 4x4/reset
   * - ``narrow``
     - any
     - 1x7/reset
   * - ``unaligned``
     - any
     - 1x7/reset
   * - ``multi_packet_write_one_b``
     - any
     - 1x7/mcast_random
   * - ``multi_packet_read_one_rlast``
     - any
     - 1x7/mcast_dateline
   * - ``decerr_write``
     - any
     - 1x7/saturate_mixed
   * - ``decerr_read``
     - any
     - 1x7/decerr
   * - ``b_DECERR``
     - any
     - 1x7/saturate_mixed
   * - ``b_SLVERR``
     - any
     - 1x7/reset_net
   * - ``error_beat_zero_data``
     - any
     - 1x7/reset_net
   * - ``same_id_read_returns_reversed``
     - any
     - 1x7/random_mixed
   * - ``err_capture_decode``
     - any
     - 2x2/regs
   * - ``err_capture_resp``
     - any
     - 2x2/regs
   * - ``x_one_wide``
     - 1x7
     - 1x7/write_stream
   * - ``y_one_wide``
     - 2x1
     - 2x1/widths
   * - ``mcast_x_one_wide``
     - 1x7
     - 1x7/mcast_random
   * - ``mcast_y_one_wide``
     - 7x1
     - 7x1/mcast_random
   * - ``reset_in_traffic``
     - any
     - 1x7/reset
   * - ``tile_reset``
     - any
     - 1x7/reset_tile_targ
   * - ``tile_reset_initiator_in_traffic``
     - any
     - 1x7/reset_tile_targ
   * - ``tile_reset_target_in_traffic``
     - any
     - 1x7/reset_tile_targ
   * - ``tile_reset_mid_write``
     - any
     - 1x7/reset_tile_init
   * - ``tile_reset_reads_outstanding``
     - any
     - 1x7/reset_tile_init
   * - ``tile_reset_sram_busy``
     - any
     - 1x7/reset_tile_targ
   * - ``request_to_tile_in_reset``
     - any
     - 1x7/reset_tile_targ
   * - ``net_reset``
     - any
     - 1x7/reset_net
   * - ``net_reset_target_busy``
     - any
     - 1x7/reset_net
   * - ``net_reset_target_mid_write``
     - any
     - 1x7/reset_net
   * - ``net_reset_burst_finished``
     - any
     - 1x7/reset_net
   * - ``net_reset_ended_transactions``
     - any
     - 1x7/reset_net
   * - ``orphan_performed``
     - any
     - 1x7/reset_tile_targ
   * - ``reset_read_slverr``
     - any
     - 1x7/reset_net
   * - ``qos_limited_request``
     - any
     - 2x2/qos_rate
   * - ``qos_limited_response``
     - any
     - 2x2/qos_rate
   * - ``mcast_write``
     - any
     - 1x7/mcast_random
   * - ``mcast_broadcast``
     - any
     - 1x7/mcast_random
   * - ``mcast_broadcast_every_tile``
     - any
     - 1x7/saturate_mixed
   * - ``mcast_both_halves``
     - 4x3
     - 4x3/mcast_random
   * - ``mcast_band_several_rows``
     - any
     - 1x7/mcast_random
   * - ``mcast_branch_dateline``
     - any
     - 2x2/mcast_random
   * - ``mcast_trunk_dateline``
     - any
     - 1x7/mcast_random
   * - ``mcast_multi_packet``
     - any
     - 1x7/mcast_storm
   * - ``mcast_rect_wrap``
     - any
     - 1x7/mcast_random
   * - ``mcast_error_ack``
     - any
     - 1x7/mcast_random
   * - ``mcast_read_slverr``
     - any
     - 1x7/mcast_random
   * - ``mcast_empty_set_slverr``
     - any
     - 1x7/mcast_random
   * - ``hold_others_complete``
     - any
     - 4x4/mcast_hold

A half sent as several bands needs 128-bit flits and a half longer than the
band limit, which no CI build has. The harness counts it
(``mcast_half_several_bands``), but the plan does not require it at the top
level, and the split of such halves is checked by ``test-mctree`` and by the
bands configuration of ``test-rob``.

8.5 Processor time
------------------

The builds with counters replace builds of the simulator, and their runs
replace the simulator's runs of the same tests. The cover points come from
logs that ``make test`` writes in any case. The cost that coverage adds to CI
is therefore the difference between the two kinds of build and run. Each
piece was timed with ``/usr/bin/time`` in the working tree's ``build/`` on the
shared 8-core machine, each build and its runs together, and the processor
times (user and system) are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build and its runs
     - Simulator (s)
     - Counters (s)
   * - ``test-ram``
     - 0.4
     - 23
   * - ``test-inbuf``
     - 3.3
     - 92
   * - ``test-link``
     - 0.4
     - 20
   * - ``test-qos``
     - 0.6
     - 21
   * - ``test-csr``
     - 1.0
     - 217
   * - ``test-mctree``
     - 16.1
     - 1,016
   * - ``test-cdc``
     - 8.4
     - 292
   * - ``test-targ-netrst``
     - 0.6
     - 83
   * - ``test-rob-2x2``
     - 1.8
     - 65
   * - router suite, single configuration (15 runs)
     - 14.2
     - 217
   * - 1x1 top-level build
     - 42.1
     - 384
   * - 1x1 top-level tests (14)
     - 16.4
     - 11.3
   * - Total
     - 105
     - 2,441

The table gives the runs before the input buffer change was merged. After it,
under a heavier load, the ``test-inbuf``, router and 1x1 builds with their runs
took 103, 285 and 399 processor seconds. Merging the data and writing the
report took 1.5 processor seconds. Coverage
adds about 2,340 processor seconds to CI, most of it in the C++ compiles of the
Verilator builds, or about 20 minutes on a two-core machine. The multicast
tree test alone takes 1,016 s, because of the size of its task bodies.

The table above was measured with the C++ of these builds at ``-O1`` and the
Verilator runtime at ``-Os``. Both are now compiled without optimization. The
table below gives the processor times of the same targets after the change,
measured one build at a time with ``/usr/bin/time`` at load averages of 17 to
26, beside the figures above. The 1x1 build and its tests are given apart,
because the tests run slower without optimization.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build and its runs
     - ``-O1`` (s)
     - Without optimization (s)
   * - ``test-ram``
     - 23
     - 27
   * - ``test-inbuf``
     - 92
     - 3.3 on the simulator, without counters
   * - ``test-link``
     - 20
     - 20
   * - ``test-qos``
     - 21
     - 23
   * - ``test-csr``
     - 217
     - 174
   * - ``test-mctree``
     - 1,016
     - not measured
   * - ``test-cdc``
     - 292
     - 270
   * - ``test-targ-netrst``
     - 83
     - 103
   * - ``test-rob-2x2``
     - 65
     - 76
   * - router suite, single configuration (15 runs)
     - 217
     - 191
   * - 1x1 top-level build
     - 384
     - 300
   * - 1x1 top-level tests (14)
     - 11.3
     - 81
   * - Total
     - 2,441
     - 2,282 with ``test-mctree`` at 1,016

Built again at ``-O1`` beside the new builds, at the same load,
``test-cdc``, ``test-targ-netrst`` and ``test-rob-2x2`` took 344, 111 and 102
processor seconds, against 270, 103 and 76 without optimization. The smaller builds changed by less than
the spread between runs. The four files of the Verilator runtime, compiled
alone, took 23.5 processor seconds at ``-Os`` and 16.0 s without optimization,
which every build saves once. ``test-inbuf`` no longer carries counters,
because the other builds with counters reached all of its points.

``test-mctree`` keeps ``-O1`` and was not timed again. Without optimization
its build took 412 s of wall time at two jobs, and its run was stopped after
more than 4 processor minutes (16 s on the simulator). Its build holds 170 MB of C++ in 171
files (the 1x1 build 117 MB), because the test instantiates the route,
crossbar and multicast modules once for each of its 31 configurations. Two of
its files compiled alone took 6.1 and 5.4 processor seconds at ``-O1`` and 7.5
and 3.9 s without optimization, so the level does little for its compile.
It keeps its counters. The other builds with counters miss two branches of
``wn_mc_next.sv`` (lines 55 and 112) and five of ``wn_mc_split.sv`` (lines
74, 127, 128, 176 and 196), which section 8.3 does not list, so only
``test-mctree`` reaches them. With ``test-mctree`` at its earlier figure,
coverage now adds about 2,180 processor seconds to CI. The totals of section
8.1 and the cover points of section 8.4 were not measured again after these
changes, because ``make coverage`` was not run to the end on them.

9. Continuous integration
=========================

CI runs ``.ci/run`` on a clean clone with an empty home folder. The script
installs from Debian's packages any of make, gcc, g++, Python, git, coreutils,
gawk and Verilator that is missing, and ``make tools-check`` then stops the
run when another command that CI needs is not on the path (slang, Yosys with
``read_slang``, yosys-abc, SymbiYosys, eqy, the Yices solver and the tools
named in ``tools/``). Every check then runs in one make with a job per core::

   make -k -j N ci-first lint elab test coverage formal-ci mutants-equiv mutants MUTANT_JOBS=N

``ci-first`` names the two throughput runs and the 16x16 build, so they start
ahead of the many short jobs instead of last. The make of each mutant copy
shares the job slots of this make and stops at its first failure. The rows of
the whole router suite and of ``test-rob`` start first. Simulation models are
built without the simulator's model optimisation, except the throughput build,
which runs without assertions, and the 16x16 build, which did not finish
without it. Both keep ``-O2``. The top-level builds share their compiled
harness files through ccache, which ``.ci/run`` installs when it is missing.

The pieces were timed in the working tree's ``build/`` on the 8-core machine
while other engineers ran simulations and synthesis on it, at the load
averages given in the table. The machine lowers the priority of a job after
some minutes, so under this load the wall times are upper bounds, and
processor times are given beside them. The table below lists the pieces.

.. list-table::
   :header-rows: 1
   :widths: 30 27 28 15

   * - Piece (make target)
     - Before
     - After
     - Load average
   * - proof of M009 (``mutants-equiv-M009``)
     - eqy, 5,637 of 6,391 partitions proved when stopped after 68 minutes
     - SymbiYosys miter, abc pdr, 4 s (12 s at load 110)
     - 2 to 110
   * - ``formal-ci`` and ``mutants-equiv`` at ``-j2``
     - set by M009
     - 505 s, the longest job M030 (eqy) at 415 s
     - 110
   * - router suite (``test-router`` at ``-j8``)
     - 2,334 s, 721 processor s, 13 of 61 runs past their 600 s limit
     - 537 s, 606 processor s, all 61 passed, without the model optimisation
     - 80 to 110, then 45 to 51
   * - killed router mutants M029, M031, M032
     - the whole router suite each
     - 2 to 4 s each
     - 90
   * - ``make -j8 mutants MUTANT_JOBS=8``
     - four rows of the whole router suite, each serial
     - 646 s, 1,145 processor s; M028 645 s, M038 444 s, M014 123 s
     - 90
   * - 2x2 and 4x4 builds (``top-build-4x4``)
     - 58 and 55 processor s
     - 42 and 31 processor s without the model optimisation
     - 80 to 110
   * - 16x16 build (``top-build-16x16``)
     - over 12 minutes, not finished here
     - not finished after 18 processor minutes without the model
       optimisation, so it keeps it
     - 80 to 110
   * - the 16 top-level builds with assertions, one job, clean clone
     - 196 processor s for 8x8 and about 60 for each other build
     - 107 processor s (222 s) with an empty ccache
     - 27
   * - the 37 tests of the 2x2 build with its build, ``-j2``, clean clone
     - 271 processor s for the 20 tests it ran then
     - 546 processor s (668 s), all passed
     - 27
   * - ``perf_uniform``, ``perf_transpose``
     - 11 to 12 processor minutes each (section 3.5)
     - about 3 % less through fewer DPI calls, figures unchanged
     - 14 to 30
   * - ``.ci/run``
     - 51 minutes
     - 41 minutes on a clean clone with an empty home folder
     - 8 to 24

The 41-minute run was taken after the default moved to two adaptive VCs and
four shared packets, and two of its checks failed for that reason. The
stalled-crossing case of ``test-cdc-reset`` sent too few packets to fill the
larger router buffer, and the proof of M030 reached the unroll limit of the
reader with six VCs. The case now sends enough packets for any buffer, the
limit was raised, and both targets pass when run again alone.

Without the model optimisation, a 4x4 run with assertions took the same
processor time (49 s), but a 4x4 run without them took 14 s instead of 6 s.
Runs with assertions on 8x8 and 2x2 gave the same result (section 3.5), so
every build with assertions goes without it, and only perf8x8 and 16x16 keep
it. A second build of 16x16 without it was stopped after 10 minutes at a load
of 28, with 2.5 processor minutes spent and no result.

The last ``.ci/run`` on a clean clone of main with an empty home folder took
46 minutes on the 8-core machine, with the machine otherwise idle for most of
the run, and 254 processor minutes (user and system time of the whole run).
Every check passed except the summary of ``make test``, whose one unlisted
failure (``random_full`` on 3x5) is now listed in ``TOP_KNOWN_FAIL`` and
the known issues. The summary was run again on the same results with that
list and passed. Of the run's 2,756 seconds, the two throughput runs took
1,078 and 965 s and ``mcast_random_short`` on 16x16 about 13 minutes.

A run pinned to two cores (``taskset -c 0,1 .ci/run``) on an earlier commit
of the same work, without coverage's later cost cuts, was stopped after 51
minutes. By then it had run lint, the elaboration check, the perf8x8 and
16x16 builds, the two 16x16 tests, ``perf_latency``, ``perf_broadcast``, the
six ``formal-ci`` jobs, every mutant and 15 of the 63 router runs, and the two
throughput runs had just started. At 254 processor minutes the whole CI needs
at least 127 minutes on two cores, so it does not fit the 90 minutes that a
two-core machine allows (Known Issues, item 8).

The longest pieces that remain are the 16x16 build and the two throughput
runs, each at least 11 processor minutes on one core, the whole router suite
under the waived mutant M028, and M038, under which the multicast tree test
simulates about 58 times as long as without it before it fails. Every
top-level run with assertions runs on the simulator's assertion engine, three
to eight times slower than a run without them, and the top-level tests are
the largest share of the total.
