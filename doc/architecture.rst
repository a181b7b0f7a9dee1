Oujda-VLSU architecture
=======================

Oujda-VLSU is the load-store unit of a RISC-V vector unit with VLEN = 512. Since a register and a memory line are both 64 bytes, we move data a line at a time: one line request per cycle leaves the address side, one AXI beat per cycle comes back, and one 512-bit VRF write per cycle goes out. Loads run speculatively and out of order. Stores capture their operands and check their pages before commit, and write memory only after commit. Every op is tracked by its 6-bit tag from dispatch until it is committed or killed.

Units
-----

.. code-block:: none

   dispatch --> disp --> ord ==(next pass)==> agu --> xlat --> rtrk --> AXI AR/R
                 |        |  \                 |  \      |        |
                 |        |   \--checks------->|   \     |        v
                 |        |                    |  fills  |       wb --> VRF write
                 |        v                    v     \   v        |
                 |       st <--port B, port A--+      \-> st --> AXI AW/W/B
                 v        |                                       |
            completion arbiter <-------------------------------- (loads)

.. list-table::
   :header-rows: 1

   * - Unit
     - What it does
   * - ``ojv_disp``
     - dispatch queue, decode and legality, element counts, tag table with dispatch order, kill mask
   * - ``ojv_ord``
     - op table of eight ops, page checks of contiguous stores, holds of loads behind older stores, commit gating, choice of the next AGU pass
   * - ``ojv_agu``
     - contiguous engine (walks an op's lines, active bytes from the mask) and element engine (strided, indexed and segment field elements, four lanes per cycle, cut into line pieces and coalesced into lines), agnostic fills, destination restore of trapped indexed loads, the port-A arbiter
   * - ``ojv_xlat``
     - page cache of eight pages, TLB port with four credits, in-order release of lines, fault binding
   * - ``ojv_rtrk``
     - 64 read IDs, descriptors, AR, R acceptance into the reassembly buffer, discard bits for killed tags
   * - ``ojv_wb``
     - places each returned line into one or two registers, merges consecutive lines through a carry register, counts lines per tag and completes loads
   * - ``ojv_st``
     - store data slots and operand images, line assembly, AW and W, write tracker, B handling
   * - ``ojv_regs``
     - APB registers, error log and interrupt

The interfaces between the units are fixed in the Unit interfaces chapter; the ports of the block are in the Interface specification.

Life of a load
--------------

A load leaves the dispatch queue into ``ord`` when an entry is free. If an older store is still in ``ord``, the load waits until the store's page check has ended, and then translates its own one or two pages through the check port so that both physical ranges are known. When they overlap, the load waits until the store has left ``ord``. Its pass later reads those pages with the frames the check returned, or traps on a page whose check faulted, and never translates them again, so the range that was compared is the range that is read. Once it is free to go, ``ord`` names it as the next pass and the AGU walks its lines. Take ``vle64.v`` with LMUL 8 at base 0x1008: its 512 bytes cover nine lines, the first carrying elements 0 to 6 and the last carrying part of element 63. Each line goes through ``xlat``, gets a read ID in ``rtrk`` and leaves on AR. The beats come back in any order. ``wb`` rotates each line by 8 bytes and writes it into registers ``vd + j - 1`` and ``vd + j``; when line j + 1 follows line j, the two halves of register ``vd + j`` are merged into one write. The load completes when its pass has ended and every line it issued has been written.

Life of a store
---------------

A store reserves its data slots and operand images when it enters ``ord``. ``st`` copies the data group through VRF port B and the mask through port A while ``ord`` checks the store's pages with store permission. When both are done the store completes, with a trap at the lowest active element on a faulting page if there is one. After commit, ``ord`` names its perform pass: the AGU walks the lines again using the physical pages saved by the check, ``st`` assembles each line from the slots and sends AW and W together. A line whose strobes overlap a write still waiting for its B response waits too. The store leaves ``ord`` when its pass has ended and every B has returned, so a store that sends nothing still leaves.

Kill
----

A kill names a tag. ``disp`` knows the dispatch order of every held tag and, one cycle later, broadcasts the set of killed tags. Loads are dropped by tag everywhere; their read IDs are marked discarded and drain in the background, so no ID is reused before its beat is back. Stores are dropped by op-table entry, and only while uncommitted, because a committed store must still write memory even after its tag has been given to a newer op.

Numbers
-------

The block runs at 425 MHz on ASAP7. Each 64-bit add, page-cache lookup and wide shift has a pipeline stage of its own. The throughput targets and the figures measured so far are in the README.
