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
