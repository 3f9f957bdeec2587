===========================
Waratah-NoC Protocol Models
===========================

1. Design
=========

The ordering protocol and the admission rule were model-checked in Murphi
before their RTL was written. ``make model`` runs every configuration of
``dv/murphi/models.tsv`` with rumur and fails on an error, a deadlock, a run
past five minutes, or a configuration that does not give its required verdict.
It is not part of CI. A configuration that holds the plan's rule as first
written must fail with the stated error, so each fix is shown to be needed.

2. Ordering model
=================

``rob_order.m`` holds one initiator with two AXI IDs and three reorder slots, a
network that reorders freely and two targets. Bursts are one or two packets,
and a multicast write goes to both targets. The model checks the order of B
responses per ID, exactly one response per request, the landing order of
writes to one block and deadlock freedom. Resets of the initiator tile, the
network and a target tile occur at any point, up to a fixed number per run.
The results of ``make model`` are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Configuration
     - States
     - Result
   * - two initiator tile resets
     - 1,030,516
     - pass
   * - network reset
     - 1,473,367
     - pass
   * - target tile reset
     - 1,876,830
     - pass
   * - all three resets, one AW per ID
     - 2,603,091
     - pass
   * - old writes not held after a tile reset
     - 739
     - fails as required: stale write lands last
   * - guard header retired when written to the crossing
     - 543
     - fails as required: response lost
   * - epoch advanced when the tile leaves reset
     - 503
     - fails as required: response blocks ejection

The model leaves out reads, trunk and branch multicast copies, DECERR, the wrap
of the 2-bit epoch and more than one request inside a target's tile domain.
All three resets with two AWs per ID take about four minutes and are not part
of ``make model``.

3. Admission model
==================

``vct_ring.m`` steps three routers on a one-way ring, cycle by cycle, with one
adaptive VC and one dateline pair, registered admit flags, whole-packet
charges and credits returned to shared space first. A VC is released when its
tail moves through the switch, and a header can be admitted and move in the
same cycle, so the VC of a one-flit packet is admitted and released on one
edge. It checks the credit invariant, overflow and deadlock freedom. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Configuration
     - States
     - Result
   * - ring with an adaptive VC
     - 100,251
     - pass
   * - one link stage, no adaptive VC
     - 122,171
     - pass
   * - no adaptive VC, rotating arbiter
     - 80,367
     - pass
   * - VC0 and VC1 share one reservation
     - 37,379
     - fails as required: deadlock
   * - claim rule (``vct_claim.m``)
     - 45
     - pass
   * - no claim rule
     - 74
     - fails as required: full-size packet starved

The ring model uses two-flit packets travelling two hops, a fixed-priority
arbiter when the adaptive VC is present, and no link stage with the adaptive
VC, so that every run ends within five minutes. The claim model decides the
claim from the admit flag of the cycle in which the header waits, as a
waiting header checks its registered target (Waratah-NoC Microarchitecture,
section 4.1). With the claim rule a full-size packet waits at most 12 cycles
in the claim model.

4. Decisions
============

The models settled the rules below, which the microarchitecture, section 7,
records for the single-domain resets.

- The initiator port holds writes while any older epoch still expects a
  response, so an old write can never land after a newer one.
- The epoch advances when the tile enters reset, and every response that
  arrives during the reset is discarded.
- A target guard entry retires only when the network side has sent the
  response's tail into the router; every other entry gets an error response
  on a target tile reset.
- A non-last head slot of a burst retires only when the burst's next packet
  already holds a slot, and passes its status on.
- The hazard hold compares the block only, for any tile, when either request
  is a multicast write.

5. Reduction window model
=========================

``red_window.m`` checks the window and slot protocol of in-network reduction
(Waratah-NoC Interface Specification, sections 14.5 to 14.7) on the smallest
tree where inputs collide. Members M1 and M2 contribute to one group with
V = 2 and ``red_slots`` = 4. M1 is a child of the root R, and M2 sends its
partial through the pass-through node P. The root forwards each sequence as
two copies, one step each, and frees its slot after the second. Partials on
one link and results at one member can be delivered in any order and held
for any time, which covers a copy held at the root's local input while the
other copy is delivered. A member bursts one or two packets and is refused
when the room is short. An abort disables the group in every tile in any
order, and each tile is then enabled with the next generation while packets
of the old one are still in flight.

Every packet in flight carries its true generation as well as the header's
generation modulo ``GENS``. The model checks the properties below:

- a result holds exactly one contribution of its sequence and generation from
  every member, and no packet of an earlier generation is accepted;
- each member takes each result exactly once, against an outstanding record;
- no input finds its slot holding another sequence or outside the node's
  window, and no packet of the current generation is dropped;
- a member never has more than V contributions outstanding, and each B
  follows its result;
- no deadlock (stuttering check).

5.1 Results
-----------

The configurations of ``dv/murphi/models.tsv`` and the results of ``make
model`` are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 14 10 36

   * - Configuration
     - States
     - Time (s)
     - Result
   * - one abort, root not a member
     - 2,172,825
     - 21
     - pass
   * - root a member, no abort
     - 36,864
     - 1
     - pass
   * - ``red_slots`` = V
     - 159
     - below 1
     - fails as required: slot holds another sequence
   * - room counted by missing results
     - 212
     - below 1
     - fails as required: record slot busy
   * - ACTIVE awaited in members only, root a member
     - 8,409
     - below 1
     - fails as required: current packet dropped
   * - one generation, root a member
     - 3,009
     - below 1
     - fails as required: packet of an earlier generation accepted

The root takes part as a member only without an abort. The interface
specification requires the root to be a member (section 14.1), but a root
that is not one keeps the same slots, copies and replay, so the abort
configuration leaves the root out of the set to finish within five minutes.
With the root a member and one abort, the check passed 28 million states in ten minutes
without finishing, so it is not part of ``make model``. The failing
configurations with the root a member stop at their first error. Their state
counts vary from run to run, because the verifier runs on several threads.

The model leaves out data values and lanes (a sum is the set of
contributions in it), SLVERR and mismatched inputs, tile and network resets,
the engines of the leaf members (M1 and M2 send their partials directly),
more than one group, and the lag of the counts brought to the tile clock,
which only makes the room smaller. Sequence numbers are taken modulo 8, twice
the slots, so a wrong slot is always seen. The alias of the 2-bit generation
after four aborts is shown with one generation and one abort.

5.2 Decisions
-------------

The model settled the rules below.

- The room of a window is V less the contributions from the oldest result not
  yet arrived. Counting only the missing results admits a sequence into a
  record slot whose older result is still missing.
- A root frees a slot after its last copy has been read, so it can hold V + 1
  sequences of a group. ``red_slots`` = V fails at the root, and 2V is kept.
- Partials from one child may arrive out of order. A node takes every input
  whose sequence lies in the ``red_slots`` sequences from its oldest slot not
  yet freed, and forwards in sequence order.
- A result of the current generation that finds no outstanding record is an
  error, not a drop. Only packets of an aborted generation are dropped in
  correct operation.
- An abort answers the records that are still outstanding. A record whose
  result has arrived is completed by that result alone.
- Software waits for ``ACTIVE`` in every tile of the tree, pass-through tiles
  included, before any member contributes.
- The generation must not repeat while a packet of an earlier one can still
  be delivered, because the header carries nothing else that tells an old
  packet from a new one.
