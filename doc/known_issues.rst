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
     - Multicast writes are not built at the initiator: a write to a
       multicast window is answered with SLVERR and sends no packet.
     - Table decode, set expansion, the split into two halves, trunk and
       row branches and ack counting at the top level are later work.
   * - 2
     - Multicast replication in the router is synchronous: every branch of a
       packet moves in the same cycle, so one stalled tile stalls its sibling
       branches.
     - Branches that retry alone need a read cursor per branch and a
       per-slot branch count in ``wn_inbuf``. Each branch also uses the
       packet's own dateline bit instead of one computed per branch.
   * - 3
     - The reset of one domain alone (port guard, reset epochs, flush
       handshake, SLVERR completion after a network reset, target bursts
       finished after a network reset) is not built.
     - The rules are specified in the microarchitecture, section 7. Only a
       reset of both domains together is supported and tested.
   * - 4
     - Packets that follow each other on one downstream VC leave one cycle
       apart, so one VC carries at most L / (L + 1) flits per cycle (0.9 for
       9-flit packets, 0.5 for one-flit packets).
     - A VC stays busy until its tail leaves stage 2. Removing the gap needs
       the tail grant fed to the output port one stage earlier.
   * - 5
     - A packet longer than one flit and shorter than the maximum waits for
       room for a maximum-size packet.
     - The registered admit flags exist for one flit and the maximum length
       only, to keep stage 1 short.
   * - 6
     - Age is compared only among the headers of one input; across inputs the
       allocators use a least-recently-served order.
     - An age compare across inputs does not fit the 450 MHz stage, and an
       all-or-nothing multicast admission needs the same order at every
       output. A header past the age threshold ranks high, so the service
       bound of the microarchitecture, section 4.3, holds.
