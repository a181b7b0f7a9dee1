Formal proofs
=============

Four harnesses run in SymbiYosys. The read tracker (``ojv_rtrk``) and writeback (``ojv_wb``) together own the read-ID lifecycle, the kill drain, load completion and the handling of buffer errors, so we prove them as a pair in ``formal/ojv_rtrk_wb_formal.sv``. Exactly-once completion belongs to dispatch (``ojv_disp``) and the completion arbiter (``ojv_cpl_arb``), which we prove in ``formal/ojv_cpl_formal.sv`` with the completion offers of ``ord`` and ``wb`` left free. Each harness wires its units as ``ojv_lsu`` does and leaves every other input free, constrained only by the environment contracts below. The store side has a harness of its own (Store side, below), and so have the setup entries of the AGU's element engine (Setup IDs of the element engine, below).

Each property is written in the harness as an immediate assertion, which is what Yosys takes through ``read_slang``, and again as concurrent SVA for Verilator, either in the bound checkers of ``dv/chk/`` or in ``formal/ojv_formal_sva.sv``. ``make formal`` runs every proof into ``build/formal/``, at most one task per core, and fails on any failed, undecided or timed-out proof.

Size
----

.. list-table::
   :header-rows: 1

   * - Parameter
     - Proof
     - Product
   * - ``VLEN``
     - 128
     - 512
   * - ``NUM_RIDS``
     - 4
     - 64
   * - Tags (``OJV_TAG_W``, ``OJV_NUM_TAGS``)
     - 2 bits, 4
     - 6 bits, 64
   * - ``QUEUE_DEPTH`` of ``ojv_disp``
     - 4
     - 8
   * - ``PA_W``, ``AXI_ID_W``
     - 48, 6
     - 48, 6

The tag count is not a module parameter, so the proofs read ``formal/ojv_formal_defs.vh`` in place of ``ojv_defs.vh``. It includes the product header and redefines only ``OJV_TAG_W`` and ``OJV_NUM_TAGS``. With 64 tags a first bounded run took about three minutes to reach 12 cycles. Nothing in these units depends on the tag width beyond the array sizes. A queue of four holds every op that four tags allow, so a full queue is reachable in the completion proof.

How the read harness follows a line
-----------------------------------

The harness must know which tag and which pass each AR belongs to without looking inside the design. It encodes them in the line address, which neither unit interprets: bits 1:0 of ``ld_line`` carry the tag, bit 2 the pass generation (toggled whenever the tag is killed or completes), bit 3 marks one watched line and bit 4 is ``ld_ord``. The AR address then tells the harness the tag, pass, watched flag and ordering of every read ID.

The R data of the watched line is the byte ``0x5A`` repeated, and every other beat is zero. ``ojv_wb`` only moves, rotates and merges bytes, and the harness ties ``fl_data`` to all ones, so a byte ``0x5A`` under an asserted byte enable on ``m_vrfw_*`` can only come from the watched line. This holds for list lines too, whose pieces are free inputs: wherever a piece puts the watched bytes, they still carry the mark. One watched fill is marked the same way by bit 6 of its register number, which no line uses because line registers are held to 1 to 15. For example, a watched line with ``ld_reg`` = 5, ``ld_rot`` = 3 and bytes 0 and 1 active must show up as bytes 13 and 14 of register 4 and nowhere else.

Buffer errors are injected between the two units. Every read of the reassembly buffer (``rb_rd_en``) picks up to two bit positions per 72-bit granule, data or check bits, and the read data and check bits carry those flips until the next read, as they would from a bad RAM cell. One flip is corrected by the decoder, two make the granule uncorrectable. Overlapping list pieces OR their bytes together, so two flipped data bytes could forge the mark. The ``bytes`` proof therefore flips check bits only, which still reaches both the correction and the double-bit path without touching the data. The ``kill`` proof runs without flips (see Results).

The ``dbe`` proof follows the watched line by position instead of by value. The watched line writes registers 15 and 14 and nothing else does, so every byte written there is one of its bytes. Line byte k lands at position ``16 + k - rot`` of the two registers taken as one (positions 0 to 31), and position p belongs to element ``ld_elem + (p >> EEW) - (p0 >> EEW)``, where p0 is the position of the first active byte. The trap element is that of the lowest active byte in a bad granule. For example, with ``rot`` = 4, EEW = 2 (4-byte elements), ``ld_elem`` = 1, bytes 4 to 15 active and granule 1 (bytes 8 to 15) bad, the first active byte lands at position 16 (element 1), the first bad byte at position 20 (element 2), so the line may write positions 16 to 19 only and the pass traps at element 2.

How the completion harness follows a tag
----------------------------------------

``formal/ojv_cpl_formal.sv`` keeps its own model of the tags: held from the cycle after acceptance until commit, or until the cycle after the kill that removes it, the program order of the held tags, whether a completion has been seen, and which unit owns the completion. A kill of a held tag removes it, every held tag accepted after it and a tag accepted in the same cycle. A kill that names the tag accepted in its own cycle removes that op alone, because every held op is older. An op handed to ``ord`` (``op_valid`` and ``op_ready``) belongs to ``ord`` when it is a store and to ``wb`` when it is a load. Illegal ops and no-ops complete from ``disp`` itself.

A completion may appear in the kill cycle of its tag but never later. The core discards a completion that meets the kill of its tag, so the property is written to hold whether or not the RTL suppresses the completion in that cycle. The present RTL does not always suppress it. ``m_cpl_valid`` is the output register of ``ojv_cpl_arb`` gated only by ``rst_n``, so a completion already in that register is presented in the kill cycle, and ``kill_now`` only keeps a pick of that cycle out of the register.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Proof
     - Harness assertions
     - Concurrent SVA for Verilator
   * - ``life``
     - A new AR uses an ID below ``NUM_RIDS`` that the harness does not hold as allocated, and belongs to a pass that is still live. An AR stays valid and stable until ARREADY and has single-beat format. At most ``NUM_RIDS`` IDs are allocated. An ID is freed only when it was allocated and its beat has returned. RREADY is high. A new AR of an ordered line comes only when every earlier ordered read, killed or not, has had its beat. A timeout entry comes at most once per AR, for an allocated and discarded ID.
     - ``ojv_rtrk_chk``: ``a_ar_id_free``, ``a_free_allocated``, ``a_ids_conserved``, ``a_ar_stable``, ``a_ar_format``, ``a_alloc_not_killed``, ``a_rready_reset``, ``a_ord_one_out``, ``a_ord_at_most_one``. ``ojv_formal_sva``: ``a_alloc_live_pass``.
   * - ``kill``
     - From the cycle ``kill_valid`` names the watched line's tag on, no VRF write carries a byte of that line, whether it is a contiguous or a list line. The same holds for the watched fill.
     - ``ojv_rtrk_chk``: ``a_kill_marks``, ``a_discard_holds``. ``ojv_formal_sva``: ``a_vrfw_not_killed``, ``a_dead_line_dropped``, ``a_killed_carry_dropped``, ``a_killed_fill_dropped``. ``ojv_wb_chk``: ``a_list_live``.
   * - ``cpl``
     - ``cpl_valid`` is raised only for a pass that has had its end pulse and whose issued lines have all been consumed by ``wb``. A line is consumed at its timeout entry or, without one, when ``wb`` frees its ID. The pass ends at the completion that is taken, so a second completion or one for a killed pass fails. Consumed lines never outnumber issued ones. Passes may mix contiguous and list lines, so a list line that stays in ``wb`` for several writes is counted once.
     - ``ojv_wb_chk``: ``a_cpl_ready_state``, ``a_cpl_not_killed``, ``a_end_once``, ``a_count_no_underflow``, ``a_used_leaves``, ``a_list_last_leaves``. ``ojv_formal_sva``: ``a_cpl_lines_consumed``, ``a_free_issued``.
   * - ``bytes``
     - Every active byte of the watched line is written exactly once, in the right register and byte, before its pass completes and never after. A line with a read error, a timeout or an uncorrectable granule on an active byte writes nothing of its bad part (``dbe`` covers what it may write). The watched fill is written once with its byte mask and all ones, before completion. Contiguous lines only.
     - ``ojv_formal_sva``: ``a_bytes_not_twice``, ``a_bytes_before_cpl``.
   * - ``progress``
     - With no kill and no fill, only unordered contiguous lines, ARREADY and ``cpl_ready`` high and each beat back within 8 cycles of its AR, every pass completes within 16 cycles of the later of its end pulse and its last beat.
     - ``ojv_formal_sva``: ``a_cpl_in_time``, with the window restarted by any fill or a low ``cpl_ready`` and a limit of 2 x ``NUM_RIDS`` + tags + 8 cycles (20 at the proof size).
   * - ``dbe``
     - A contiguous line with an uncorrectable granule on an active byte writes no byte of an element at or above its trap element, writes each byte below it exactly once, and writes nothing at all after a read error or a timeout. When its pass completes, every byte below the trap element has been written, and the completion is a trap with cause 19 and ``vstart`` equal to the trap element, or, for a fault-only-first load with the trap element above 0, done with ``vl`` equal to it. When another line or the end pulse of the pass also reports an error, ``vstart`` (or ``vl``) is at most the trap element.
     - ``ojv_wb_chk``: ``a_dbe_elem`` and ``a_dbe_keep`` (contiguous lines), ``a_dbe_keep_pieces`` (list lines), ``a_dbe_recorded``.
   * - ``once``
     - A completion on ``m_cpl_*`` names a held tag that has had none, so a tag never completes twice and never after its kill cycle. ``disp`` broadcasts exactly the kill set of the model one cycle after the kill. ``disp`` hands each op on once, to ``ord`` or to its own completion. Every held op without a completion is in exactly one place: a queue entry, the decode stage, ``ord`` or ``wb`` before their offer is granted, or the output register of the arbiter. A granted offer is on ``m_cpl_*`` in the next cycle unless a kill in the grant cycle or the next one removes it.
     - ``ojv_lsu_chk``: ``a_cpl_held``, ``a_cpl_once``, ``a_kill_set``, ``a_handoff_once``, ``a_disp_cpl_once``, ``a_ord_offer``, ``a_wb_offer``, ``a_grant_out``. ``ojv_disp_chk`` checks the queue against its reference queue.

We chose 16 cycles as our estimate of the worst case in ``progress``: up to four lines of other passes ahead in the beat queue, two write slots per line when a carry of another tag goes first, the two readiness stages, and the completions of the other three tags queued ahead. A limit of 8 already fails 14 cycles after reset. A double-bit error needs no extra write slot, because a line that keeps no byte leaves the rotated-line stage without one, so the same limit holds with buffer flips.

In simulation ``a_ord_offer`` and ``a_wb_offer`` check that the real ``ord`` and ``wb`` keep the contract that the ``once`` proof assumes of them. The place invariant reads the queue of ``ojv_disp`` and has no SVA of its own; in simulation its parts are the handoff, offer and grant assertions above and the reference queue of ``ojv_disp_chk``.

Environment
-----------

These are assumed in the read harness, and nothing else:

- Reset is asserted in the first cycle only.
- ``ld_*`` holds its payload while ``ld_ready`` is low unless the tag is killed. ``wbe_issue`` fires with every accepted line (xlat raises both in one cycle).
- Per tag, a pass sends lines and fills, then one end pulse, and nothing more until it completes or is killed. The end pulse may come with the last line.
- A kill may name any set of tags (held or not) and may meet a line, fill or end pulse of a killed tag in the same cycle.
- An R beat arrives only for an ID whose AR has been accepted, once per AR, with ``rlast`` set. ``RRESP`` and the read watchdog limit ``rd_wdog_limit`` are free in every proof.
- A reassembly buffer read carries at most two flipped bits per granule, in check bits only for ``bytes`` and none for ``kill``.
- Lines have a nonzero byte mask and registers 1 to 15. ``ld_eew`` is free. Error elements take 2-bit values.
- ``ld_list``, ``ld_ord`` and ``ld_pieces`` are free, held with the rest of the line while it waits. Fills have a nonzero byte mask and all-ones data, and no restore runs (``ri_valid`` and ``rs_req_ready`` are tied low, ``fl_restore`` is tied low).
- ``bytes`` only: contiguous lines, and the lines of one pass share their rotation and use distinct registers, so no two lines of a pass write the same register byte (true for every contiguous walk of the AGU).
- ``dbe`` only: contiguous lines, the watched line uses register 15 (and 14 for its low part), every other line uses registers 1 to 13 and no fill writes register 14 or 15.
- ``progress`` only: the restrictions named in its row above.

These are assumed in the completion harness:

- Reset is asserted in the first cycle only.
- A tag is dispatched only when it is not held, or in the cycle in which it is committed. Commit names the oldest held tag, only after its completion has been seen, and never a tag that a kill of the same cycle removes. A kill never names a tag that has been committed since its dispatch (the core never kills a committed tag, Interface specification, Contracts with the neighbors), unless the tag is dispatched again in the kill cycle, when the kill names the new op. A kill may name the op accepted in its own cycle whether or not other tags are held. Kills of tags that are neither held nor accepted in that cycle are otherwise free.
- ``op_ready`` is free.
- ``ord`` offers a completion only for a held store that it owns, ``wb`` only for a held load, and neither offers a tag again once its offer has been granted. In the cycle in which ``kill_valid`` names a tag, its offer may still be up.
- Ops are unit-stride with SEW 8 and LMUL 1, and the width, ``vill``, ``vl`` (0 to 3), ``vstart`` (0 to 3) and the data register (0 to 15) are free. These take every route out of decode (illegal, no-op, load and store with work). The decode itself is checked in simulation by the reference decode of ``ojv_disp_chk``.

Results
-------

Depth counts clock cycles from the reset cycle on, so a depth of 15 checks cycles 0 to 14. Each task has a 500-second limit in its ``.sby`` file, which includes building the model, and ``make formal`` adds a 600-second limit around each and runs at most as many tasks at once as the machine has cores. For a failing ``abc bmc3`` run SymbiYosys replays the trace through ``smtbmc`` (yices) to write the VCD.

The table gives the run of ``make formal`` inside ``.ci/run`` in a clean clone, on the RTL of commit 69dd964, on an 8-core machine, with all ten tasks of the three harnesses started together (eight at a time). The ``progress`` row is the exception described below. Wall time is that of SymbiYosys for the task, model build included.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Depth
     - Wall time
     - Result
   * - ``life``
     - abc bmc3
     - 15
     - 74 s
     - pass
   * - ``kill`` (no buffer flips)
     - abc bmc3
     - 14
     - 90 s
     - pass
   * - ``cpl``
     - abc bmc3
     - 12
     - 77 s
     - pass
   * - ``bytes``
     - abc bmc3
     - 12
     - 72 s
     - pass
   * - ``progress``
     - abc bmc3
     - 26
     - 58 s
     - pass
   * - ``dbe``
     - abc bmc3
     - 12
     - 57 s
     - pass
   * - ``once``
     - abc bmc3
     - 14
     - 109 s
     - pass
   * - ``st_commit``
     - abc bmc3
     - 28
     - 72 s
     - pass
   * - ``st_wid``
     - abc bmc3
     - 28
     - 65 s
     - pass
   * - ``st_once``
     - abc bmc3
     - 28
     - 80 s
     - pass

The whole target took about two minutes there. In the clean-clone ``.ci/run`` of commit e702d9b on two cores (README, CI time), where the ten tasks run two at a time, it took 416 s. The clean-clone ``.ci/run`` of commit e6d0121, whose RTL is that of this release, passed every task of ``make formal`` on 8 cores, and its times per task are not given here. ``once`` and ``once_late_reuse`` were run again after the completion harness let a kill name the op accepted in its own cycle, alone on the shared 8-core machine at a load average near 10. ``once`` passed at depth 14 in 80 s (``make formal FORMAL_JOBS=ojv_cpl.sby:once FORMAL_PAR=1``), and ``once_late_reuse``, which is not in ``make formal``, passed at depth 14 in 31 s (``sby`` as under Running).

The ``progress`` row is from a later run with buffer flips, on the RTL and harness of commit bbcbf29, which holds the fix described under A fault found by ``progress`` (commit a998e71). It was run alone with ``sby`` as under Running, on the shared 8-core machine at a load average near 23, and took 58 s of wall time and 48 s of CPU. The other rows are from the run on 69dd964, before that fix. On the RTL of a998e71 ``life``, ``kill``, ``cpl``, ``bytes`` and ``dbe`` were run again the same way at the depths above and passed in 65, 160, 142, 105 and 182 s at load averages of 20 to 30.

``progress`` with flips stays at depth 26 because each further cycle costs about three times the one before. In a run at depth 28 at a load average near 30, ``abc bmc3`` finished steps 24 to 27 after 28, 66, 285 and 966 s, and the task took 997 s of wall time. It passed, but depth 27 would leave little room inside the 500-second limit on a busy machine, and depth 28 does not fit. The first run at depth 28 failed at cycle 27, with and without flips. That was a harness fault: when the timeout entry of a read ID was popped in the same cycle as its late beat arrived, the harness counted the line's beat as returned twice, so the wait of its pass started while another line of the pass had not even sent its AR. The harness now counts the timeout entry only when the beat of that ID does not arrive in the same cycle, and the depth-28 run above is on the corrected harness.

``kill`` runs without flips. With flips in data and check bits it fails at cycle 9 in a harness fault: the flipped data bytes of a list line whose pieces overlap OR together into the watched byte ``0x5A``, although no watched line exists, as for ``bytes`` above. With flips in check bits only, as in ``bytes``, ``abc bmc3`` at a load average near 25 finished step 9 after 314 s and step 10 after 316 s, and had not finished step 11 when it was stopped 11 minutes later. It reached depth 11, and depth 14 does not fit in the limit.

No proof of the read-side and completion harnesses is unbounded. The ``_pdr`` tasks of both ``.sby`` files run the same properties in abc pdr. ``life``, ``kill``, ``cpl`` and ``progress`` ran to the 290-second limit without converging in an earlier run (``bytes`` and ``dbe`` were not tried), and ``once_pdr`` also ran to its limit without converging, so they are not part of ``make formal``. ``smtbmc`` with yices, bitwuzla or boolector reached fewer steps than ``abc bmc3`` in the same time, also for ``once``.

The depths cover these cases. A line accepted in the first cycle after reset completes at the earliest in cycle 10, so ``cpl``, ``bytes`` and ``dbe`` cover passes of one or two lines with kills and other tags' traffic around them, and ``dbe`` reaches the completion of a pass whose line has a bad granule. ``life`` is deep enough for all four IDs to be used and a freed one to be issued again. In ``once`` an op accepted in cycle 1 completes from ``disp`` in cycle 4 and from ``ord`` or ``wb`` in cycle 5 at the earliest, so depth 14 covers four ops in flight with a full queue, a kill among them, a tag dispatched again in the cycle after its kill and the completion of that second op.

``once`` found a fault in the kill filter of the earlier RTL, and ``progress`` with buffer flips a hang in ``wb``, both described below. The other counterexamples met while the harnesses were written were harness faults, including the two named above.

To show that the bounded proofs can fail, we applied one fault at a time to a copy of the RTL and ran the proof. The first five rows are from before list lines and ordered reads were added, at depth 14 (``life``), 13 (``kill``) or 12 (the others).

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Found at cycle
   * - ``ojv_rtrk``: ``in0_killed`` tied low, so killed lines still get an ID
     - ``life``
     - 3
   * - ``ojv_wb``: ``m_vrfw_valid`` not gated by a kill of ``vrfw_tag_reg``
     - ``kill``
     - 2
   * - ``ojv_wb``: ``ready_w`` without the zero-count check
     - ``cpl``
     - 10
   * - ``ojv_wb``: ``ready_w`` ignores a carry of the same tag
     - ``bytes`` (``cpl`` passes)
     - 10
   * - ``ojv_wb``: merge selects bytes by ``s2_hi_be_reg``
     - ``bytes``
     - 9
   * - ``ojv_wb_dbe``: ``keep_bmask`` is the whole byte mask
     - ``dbe``
     - 9
   * - ``ojv_wb_dbe``: the contiguous trap element one too high
     - ``dbe``
     - 11
   * - ``ojv_disp``: ``kill_on_push`` tied low, so a kill misses the op accepted in its own cycle
     - ``once``
     - 2

A fault found by ``once``
-------------------------

The first runs of ``once`` failed at cycle 6, on the RTL before the kill path of the completion output changed (review row L6). The case, with tags 0 and 3:

- Cycle 1: tag 3 is dispatched; cycle 3: its completion is granted; cycle 4: it is on ``m_cpl_*``.
- Cycle 3: tag 0 is dispatched, younger than tag 3.
- Cycle 5: the core commits tag 3 and dispatches tag 3 again in the same cycle, which the interface allows. The arbiter grants the completion of tag 0. ``disp`` registered the set of tags whose kill would remove the picked completion from ``held_reg`` of this cycle, which still held the old tag 3.
- Cycle 6: ``s_kill_valid`` names tag 3, now the new op, which is younger than tag 0. The output filter looked up tag 3 in that stale set and suppressed the completion of tag 0, which had already left ``disp`` and was never offered again. Tag 0 never completed, so the core would have hung on it.

The change of L6 took that filter out: the output register drives ``m_cpl_*`` directly, and a pick is kept out of the register by the kill set of its own cycle (``kill_now``), which ``disp`` forms from the held tags, their ages and the op accepted in that cycle. ``once`` passes on the present RTL. ``once_late_reuse`` in ``formal/ojv_cpl.sby`` repeats the proof without the reuse of a tag in its commit cycle, and is not part of ``make formal``.

The harness assumes the core's rule that it never kills a committed tag. With the present RTL such a kill names a tag that is no longer held and has no effect, as the Interface specification says (Commit, kill and fence), but the proof does not cover it. When the tag is dispatched again in the kill cycle, the kill names the new op and removes it, and that case is in the proof.

A fault found by ``progress``
-----------------------------

With buffer flips, ``progress`` failed at cycle 22 on the RTL before the fix below. The trace, replayed with ``yosys-smtbmc`` from the ``abc bmc3`` witness, runs as follows:

- Cycle 2: a line of tag 0 is accepted, with bytes 0, 2, 10 and 15 active, rotation 3 and 2-byte elements. Cycle 3: the end pulse of tag 0. In cycle 4 ``ojv_wb_cpl`` checks tag 0 for its end pulse and finds one line outstanding.
- Cycle 5: the beat of tag 0's line arrives. In cycle 6 ``wb`` reads its slot, and the read carries two flipped bits in granule 0, which holds the first active byte. The trap element is that of byte 0, so ``ojv_wb_dbe`` keeps no byte of the line.
- Cycle 8: a misaligned line of tag 1 leaves its upper part in the carry register. Cycle 9: tag 0's line is in the rotated-line stage, and the write slot takes the branch for a carry of another tag. The carry is written with a readiness check for tag 1, and tag 0's line is counted off in the same cycle without a check of its own tag.
- Nothing touches tag 0 again. Its count is zero and its pass has ended, but it is never queued for completion, so the load hangs. The wait counter of tag 0 reaches 16 in cycle 22.

The flips in this trace come from one read of the slot, as a bad RAM cell would give them, and no other assumption is involved, so the fault is in the RTL. Without a double-bit error a contiguous line always has a byte for the carry or for its own write, which is why the proof without flips did not see it.

The fix in ``ojv_wb_place`` sends a line that has nothing left to write through the branch of aligned lines, ahead of any carry. That branch checks the line's own tag and leaves the carry in place for its own tag's check. The top-level test ``ecc_rb_empty_behind_carry`` reproduces the case at the ports: the beat of a load whose first element lies in a granule with a double-bit error is made due one cycle after the first beat of a misaligned load of another tag. Before the fix it failed in its first round (the load was still held after 2,000 cycles), and after it all eight rounds pass, each with a trap of cause 19 and one log entry.

Known issues
------------

``kill`` is not proved with buffer flips, as said under Results.

The SVA twin of ``progress`` (``a_cpl_in_time`` in ``formal/ojv_formal_sva.sv``) restarts its window in every cycle in which the completion arbiter does not raise ``wcpl_ready``, and the arbiter raises it only with a grant. A load that never offers its completion therefore never fails the assertion. In the run of ``ecc_rb_empty_behind_carry`` on the RTL before the fix the load hung and the assertion stayed silent, and the test found the hang by its own time limit. Restarting only on an offer that is not taken would need limits for list lines, restores and held AGU requests that the top-level tests have not been run against.

What is not proved
------------------

- Anything beyond the depths above. In particular a tag reused twice after kills, or a pass with more lines than the depth allows, is reached only by simulation.
- The product sizes: 64 read IDs, 64 tags, VLEN 512 and a queue of eight.
- Placement of list lines, and the trap element and kept pieces of a list line with a bad granule. ``bytes`` and ``dbe`` take contiguous lines only. The rtrk unit testbench runs list lines through rtrk and wb against element-level expectations, and ``a_dbe_keep_pieces`` checks the kept pieces in every simulation.
- The exact trap element when another error of the same pass comes first, which ``dbe`` bounds from above only.
- The destination restore: the request, the restore fills and the trap after them. The harness ties ``ri_valid`` low, so no restore runs. The bound checker of ``wb`` holds the restore assertions and the rtrk unit testbench runs them.
- Progress with ordered or list lines, which ``progress`` excludes, and progress of ops in ``disp`` and of the offers of ``ord`` and ``wb``, which ``once`` assumes rather than proves.
- Byte order within a line. Every data byte of the watched line carries the same value, so a permutation of bytes inside the line would pass. The top-level tests compare the VRF with the reference model.
- Error reporting other than that of a bad granule (translation faults, read errors and timeouts set cause and ``vstart`` without a proof).
- Progress with fills, kills or completion backpressure. Fills take the write slot ahead of lines, so a fill in every cycle would stall lines. The AGU bounds fills to one per destination register.
- Decode legality and element counts in ``disp``, other than as routes out of decode.
- The neighbours: the harnesses assume the xlat, ord, AXI and core behaviour listed above instead of proving it.

Store side
----------

Commit gating sits in ``ojv_ord`` and the writes leave from ``ojv_st``, so we prove the two together. The harness ``formal/ojv_st_formal.sv`` wires them as ``ojv_lsu`` does, with ``st``'s three parts (``ojv_st_cap``, ``ojv_st_asm``, ``ojv_st_wtrk``) unchanged. The core, ``disp``, the AGU, ``xlat``, the VRF ports and the AXI slave are free inputs, held to their contracts by the assumptions listed under Store environment. The tasks are in ``formal/ojv_st.sby``.

Store size
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Proof
     - Product
   * - ``VLEN``
     - 128
     - 512
   * - ``NUM_OPS`` (op-table entries)
     - 2
     - 8
   * - Tags
     - 4
     - 64
   * - ``NUM_SLOTS`` (data slots)
     - 8
     - 32
   * - ``NUM_IMGS`` (operand images)
     - 8
     - 16
   * - ``NUM_WIDS`` (write-tracker entries, AWIDs)
     - 2
     - 32

Two entries are the fewest with which a committed store still performing meets a newer store that reuses its tag. Eight slots are the fewest ``ojv_st_cap`` elaborates with, because its 4-bit reservation counts are padded to the width of the free-slot count, and a store of eight registers needs all of them. With two tracker entries the tracker fills up and an AWID is reused within the proof depth. The tags come from ``formal/ojv_formal_defs.vh``, as on the read side. ``disp`` is not in the harness, so the record's six-bit tag field carries the two-bit tag with zeros above it.

How the harness follows a store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness builds the line address of every store item (``sl_line``) so that an AW names its store. Bit 0 is the op-table entry, bit 1 the entry's generation (toggled at every allocation of the entry), bit 2 marks one watched line and bits 4:3 are free. So when an AW goes out, the harness knows which store of which entry it belongs to without looking inside the design. Note that lines of different stores never share an address in this proof. The hold on a tracked write with common strobes is therefore exercised only by lines of one store, for example a scatter that writes one line twice.

A shadow of every entry is kept from port events alone: its allocation (``st_alloc``), the completion taken for its tag, its commit (the first commit of its tag while it is uncommitted), a kill (``kill_valid`` with its tag in ``kill_mask`` while it is uncommitted) and its end (``st_done``). A second shadow follows every AWID from its AW to its B.

``formal/ojv_formal_ram.v`` replaces the RAM wrapper in these proofs. Every read returns a free word, so the data slots and the operand images can show any number of flipped bits on every read, double-bit errors included. This covers every error that a stored word can have, and no write is kept. The assembly's SECDED decoders are the product's, so whether a line is suppressed is decided by the RTL from the free word.

Store properties
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Proof
     - Harness assertions
     - Concurrent SVA for Verilator
   * - ``st_commit``
     - ``kill_ent`` is exactly the set of live, uncommitted entries whose tag is in ``kill_mask``, so a kill never removes a committed store, even one whose tag a newer store already holds. A perform pass is named only for a live, committed store. Every new AW carries a line of a live, committed store of the current generation of its entry, so no killed or uncommitted store reaches AW and no line of an earlier occupant goes out after the entry is reused. AW and W of a line are first presented in the same cycle, so W carries only the lines that AW does. ``st_done`` comes only for a committed store whose end item has been taken.
     - ``ojv_ord_chk``: ``a_kill_exact``, ``a_perform_committed``, ``a_kill_uncommitted``, ``a_nxt_perform``, ``a_st_done``. ``ojv_st_chk``: ``a_aw_store_live``, ``a_sl_store_live``, ``a_kill_not_performing``, ``a_aw_with_w``, ``a_sl_not_killed``. ``ojv_st_commit_chk``: ``a_sl_committed``. ``ojv_sl_gen_chk``: ``a_sl_stamped``, ``a_sl_gen_current``.
   * - ``st_wid``
     - A new AW has an AWID below ``NUM_WIDS`` that has no AW without its B. An AW holds its ID and address until AWREADY. The AWs without a B never outnumber ``NUM_WIDS``. BREADY is high.
     - ``ojv_st_chk``: ``a_aw_id_idle``, ``a_in_flight``, ``a_aw_hold``, ``a_aw_fields``, ``a_bready``, ``a_freed_by_b``.
   * - ``st_once``
     - The watched line leaves at most once: either one AW with its address and a WSTRB equal to its byte mask, or one error report of ``asm_err_*`` with its line and cause 4 and no AW. One of the two has happened before ``st_done`` of its store.
     - ``ojv_st_chk``: ``a_push_in_order``, ``a_aw_in_order``, ``a_done_drained``, ``a_suppressed_no_strobe``, ``a_suppressed_reported``.

The harness asserts these on its own shadows, while the SVA split them along the unit boundary. In simulation ``ojv_ord_chk`` shows that a kill names exactly the uncommitted entries and that only committed stores get a perform pass. ``ojv_st_chk`` follows each op-table entry by its generation, a count of its allocations (``st_alloc``), and keeps for the entry's current store whether it has been killed, has reported capture done, has had an item taken and has had its end item taken. Every line item is stamped again with the generation of its entry when ``st`` takes it. ``a_sl_store_live`` requires the entry's current store to have completed its capture, not to have been killed and not yet to have had its end item taken, and ``a_aw_store_live`` requires that at AW the item's generation is still the entry's current one and that this store is live, completed and never killed. A kill never names a store whose perform items have started. With an in-order queue of the line items, each item leaves the assembly once with its own line and mask and then goes out once with its own strobes unless its strobes were cleared for a bad byte. ``st`` sees no commit, so ``ojv_st_commit_chk``, bound into ``ojv_lsu``, checks with ``a_sl_committed`` that every item ``st`` takes names an entry that ``ord`` holds as a committed store whose perform pass has started. Together these give the SVA form of the AW assertion of ``st_commit``: every AW carries a line of a live, committed store of the current generation of its entry.

The bytes of an AW are tied to its store through the data slots. The checker stamps every capture read with the generation of its store when it is issued, on port B (``m_vrfb_valid``) and on port A (the request handshake), and requires a slot or image write (``a_slot_write_live``, ``a_img_write_live``) to come from a store of that generation that is live, not killed in that cycle or before, and owns the slot or image. It keeps the store and generation that last wrote each slot and image. ``a_slot_read_owned`` requires every slot read of the assembly for a line with strobes to hit a slot that the line's store owns and that this store's capture wrote in its current generation, and ``a_img_read_owned`` requires of every image read of the AGU that the entry's current store wrote the image. It does not ask for ownership, since a released image still holds its store's data until another store writes it. So a read or port-A response left over from a killed store fails at its write, whether or not the entry has been reused, and before any AW. The bytes that the assembly takes from its carry register are not followed, and neither are addresses.

The link from a pass to its items, that the AGU and ``xlat`` pass on only the items of the pass that ``ord`` named, is assumed by the proofs. In simulation ``ojv_agu_chk`` checks that a pass is taken only while it is named and that the items of one pass are consecutive, and ``ojv_xlat_chk`` that ``xlat`` releases the items it took. Neither can tell an item of the entry's current store from one left over from an earlier store of the entry, taken while the current store is itself in its perform pass, because a store item carries its entry and not its generation. Such an item passes every assertion above.

``ojv_sl_gen_chk``, bound into ``ojv_lsu``, carries the generation along the line stream. It counts the allocations of each entry as ``ojv_st_chk`` does, and when the AGU takes a pass it stamps the pass with its entry, tag and kind and, for a store, that count. An item takes the stamp of its pass in the register where it is made, and from there the stamp moves with the item. Every register that holds items has a shadow in the checker, which loads in the same cycle and from the same place as the register it follows:

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Stage
     - Held there
     - How the stamp moves
   * - Contiguous engine
     - passes in setup stages 1 to 6 and in the walker, items in the walker's line item register
     - by pass ID and order. The engine gives each pass a 3-bit ID at the take and carries it to the walker. The checker queues the stamps in take order with their IDs, and the shadow of the line item register loads the stamp of the oldest queued pass with the walker op's ID whenever the walker sends a line or end item. A pass leaves the queue on the walker's last item or a kill. The ID can come round again while the walker still holds its pass: at most four passes wait in setup (``a_setup_slots``), but the passes taken behind a stalled walker can be killed, and eight takes later the next one gets its ID (``random_quick`` seed 7279, where loads behind a store pass were killed and taken again).
   * - Element engine
     - passes in the setup entries, the walker and the address pipe, up to the piece stream
     - by pass order. Passes leave the engine in the order they were taken, so a beat belongs to the oldest pass that no kill has removed, and the beat with ``ps_last`` closes that pass.
   * - Coalescer
     - beats in the beat and skid registers, items in the eight ring slots and the output register
     - a slot's shadow loads from the beat register's when the slot opens, and the output register's from the head slot's at every pop
   * - ``xlat``
     - items in the line input register and the eight slots of the line queue
     - the input register's shadow loads at acceptance and a queue slot's at the push into it. A release reads the shadow of the head slot.
   * - ``st``
     - items in the assembly and the line queue, up to AW
     - the in-order queues of ``ojv_st_chk``

Kills, faults and pass ends need no rule of their own. An item that a stage drops leaves its stamp in the shadow, as it leaves its payload in the register, and nothing reads it again. Three assertions check that the shadows keep up with the design: ``a_walk_in_pass`` that the walker op is the oldest pass alive under its ID, ``a_ps_in_pass`` that every beat the coalescer takes belongs to the oldest pass of the element engine, and ``a_lq_stamped`` that every item on the line stream carries the stamp of a pass of its own entry, tag and kind (a perform pass for a store item without ``lq_check``). Two tie the item to its store where ``st`` takes it: ``a_sl_stamped`` requires that it was made for a perform pass of its own entry, and ``a_sl_gen_current`` that this pass's generation is the entry's current one. From the take on, ``ojv_st_chk`` stamps the item again with the entry's current generation, which ``a_sl_gen_current`` has just shown to be the item's own, and ``a_aw_store_live`` compares that stamp at AW.

Two parts are followed by pass only, not item by item. In the element engine the pass IDs of the setup entries and the walker are not used, because an ID is free again once the walker has moved on while beats of its pass can still be in the address pipe, so the ID of a beat does not always name its pass. In both engines the checker follows which pass is where, not the state that the engine keeps for the pass, up to the register where items are made. An item that the walker or the address pipe builds for a later pass of the same entry from state left over from an earlier pass gets the later pass's stamp and passes. It shows as a wrong address or byte mask, which only the reference model sees.

We planted one fault to see these assertions fire. It is a deliberate test bug, applied to a copy of ``rtl/`` and never to the product.

.. list-table::
   :header-rows: 1

   * - Line
     - Old text
     - New text
     - Effect
   * - ``ojv_st_cap_img.v`` 245
     - ``pq_pop_live = pa_st_rsp_valid & ~pq_drop_reg[pq_head_reg] & ~killed[pq_head_ent];``
     - ``pq_pop_live = pa_st_rsp_valid & ~killed[pq_head_ent];``
     - a port-A response that arrives after its store was killed is written to the store's former image and counted for its entry

On this copy ``a_img_write_live`` stopped 13 of 16 top-level runs: ``random_kills`` seeds 1 to 10, ``scatter_kill`` seed 1 and ``random_scatter`` seeds 1 and 2. The first failure of ``random_kills`` seed 1 is at 1635 ns (cycle 164), image 0 of entry 2. ``kill_inflight``, ``store_tag_reuse`` and ``scatter_waits_through_kills`` passed, so no stale response reached an image in them. With the checker's errors counted instead of stopping the run (``+verilator+error+limit+100000``), the same 13 runs fired it 147 times, 2 to 23 times each, and every one of them still ended with PASS, so the reference model does not see this fault in these runs. Built with the st checker as it was before the generation checks, the copy passes all 13.

In all of these firings the entry still held the killed store. A response comes two cycles after its request, and ``ord`` gives a killed entry to a new store in the cycle after the kill at the earliest, which the checker sees one cycle later. A stale response therefore meets a reused entry only when it was requested in the kill cycle and the entry is given to a new store in the very next cycle, which no run showed. So the generation compare of these assertions has not fired on a planted fault. The kill bit fired first every time.

We planted a second fault to see ``a_sl_gen_current`` fire. It is also a deliberate test bug, applied to a copy of ``rtl/`` and never to the product. The line item register of the contiguous walker keeps its last item after the item has gone out. On the copy, when the walker is about to send a line of a store pass while that register still holds the last item of a store pass of the same entry and tag, and the old item's lowest element is not above the new line's, the register offers the old item once more, with its last flag cleared, and the new line waits a cycle:

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Line
     - Old text
     - New text
   * - ``ojv_agu_walk.v`` 278
     - (none, and a declaration of ``replay`` at 220)
     - ``replay = out_free & walk_valid_reg & ~walk_killed & walk_store_reg & (lines_left != {NLINE{1'b0}}) & out_store_reg & ~out_valid_reg & out_last_reg & (out_ent_reg == walk_ent_reg) & (out_tag_reg == walk_tag_reg) & (out_elem_reg <= line_elem);``
   * - ``ojv_agu_walk.v`` 278 and 280
     - ``emit_line = out_free & ...``, ``emit_end = out_free & ...``
     - ``emit_line = ~replay & out_free & ...``, ``emit_end = ~replay & out_free & ...``
   * - ``ojv_agu_walk.v`` 357
     - (none)
     - ``if (replay) begin out_valid_next = 1'b1; out_last_next = 1'b0; end``

The walker sends nothing in the replay cycle, so the shadow of its line item register keeps the old item's stamp. We ran the whole top-level list (197 runs) on this copy with the checkers' errors counted instead of stopping the run (``+verilator+error+limit+100000``). The replay happened in 19 runs, and ``a_sl_gen_current`` fired in each of them three cycles after the replay, when ``st`` took the old item. In ``random`` seed 4, for example, it fired at 102,325 ns (cycle 10,233) on an item of entry 0 stamped with generation 27 while the entry was at generation 28. It fired first in 15 runs. In the other 4 the old item was an end item, and with its last flag cleared ``a_end_shape`` of ``ojv_agu_chk`` fired one cycle after the replay. In 14 of the 15, ``a_slot_read_owned`` of ``ojv_st_chk`` fired two cycles after ``a_sl_gen_current``, on a slot read of the assembly. In ``random_ecc`` seed 1 no other assertion fired in the whole run. There ``a_sl_gen_current`` fired at 228,405 ns (cycle 22,841) on an item of entry 0 at generation 83 with the entry at 84, and the run ended when the reference model, which checks every AXI write as it comes, saw a strobe on a byte that no committed store still had to write. The 178 runs without a replay passed. These runs were made with the checker as it was before it queued the contiguous passes in take order, and were not repeated with the queue.

The conditions on tag and element are in the bug so that it gets past the older checks. Two plainer forms were run first, on a list of 46 top-level runs chosen for their stores. A replay without them, in 11 runs, broke the element order of the new pass, and ``a_elem_order`` of ``ojv_agu_chk`` fired first every time. A register that kept the old item in place of the only line of a one-line store pass, in 4 runs, was caught by ``a_lq_stamped`` one cycle after the replay, because the old item's tag differed from the stamp of the walker's new pass. With the checkers as they were before ``ojv_sl_gen_chk``, three of those four runs showed no assertion and failed on the same check of the reference model, and ``random_quick`` seed 1 failed ``a_slot_read_owned``. Had the two tags been equal, that form would have passed ``ojv_sl_gen_chk`` too, because the shadows follow when a register loads and not what it holds.

Store environment
~~~~~~~~~~~~~~~~~

Each assumption gives its source in the specification. Nothing else is assumed.

- Reset is asserted in the first cycle only.
- Dispatch (Unit interfaces, disp to ord and Op record): only stores are dispatched. An op holds its record until ``op_ready`` unless a kill comes. ``NREGS`` is 1 to 8, and ``NIMG`` is one for a mask plus ``2^IEMUL`` for an indexed store. ``EVL`` is above zero and ``VSTART`` below ``EVL``, since ``disp`` completes other ops itself (Interface specification, Micro-op dispatch). The other record fields are free.
- Tags (Interface specification, Contracts with the neighbors): a dispatched tag is not the tag of a live, uncommitted store. A commit names a tag whose live, uncommitted store, if there is one, has had its completion taken, and never a tag that ``kill_mask`` holds in the same cycle (Interface specification, Commit, kill and fence). Commits need not come in program order.
- Kill (Unit interfaces, Kill broadcast): ``kill_mask`` may be any set of tags, held or not, which is more than ``disp`` ever sends.
- AGU (Unit interfaces, ord and the AGU, and List stores): ``nxt_take`` comes only while ``nxt_valid`` is high. ``pchk`` and ``poison`` come once each, only for a live entry whose check pass was taken, never in the cycle its entry is killed, and ``poison`` not after ``pchk``. ``pass_done`` names a live entry. Image reads are free.
- xlat (Unit interfaces, Page checks, xlat outputs and Line stream): a check answer comes only for a request in flight and not in the cycle its entry is killed. A store item comes only for a live entry whose perform pass has been taken and whose end item has not been taken yet. The items of two passes do not interleave, every pass ends with one item with ``sl_end``, and a line item has a byte in ``sl_bmask``. An item holds until ``sl_ready``. ``sl_ord`` comes only with ``sl_list``. ``sl_rel``, ``sl_rot``, ``sl_list`` and ``sl_pieces`` are free. In ``st_wid`` a store item may name any entry at any time, whether or not its perform pass has been taken and whatever items came before it, and the generation bit of its line address is free, so the tracker sees more traffic within the depth.
- VRF (Interface specification, VRF ports): port A data comes exactly two cycles after the grant. The data of both ports is free.
- AXI: a B comes only for an AWID whose AW and W have both been taken and that has had no B since, with any BRESP. AWREADY and WREADY are free, and so is the write watchdog limit, so timeouts and late B responses are reached.
- RAM: every word read from the data slots and operand images is free, as described above.

Store results
~~~~~~~~~~~~~

Depth counts clock cycles from the reset cycle on, as on the read side. The three tasks that ``make formal`` starts pass at depth 28; their times are in the table under Results. On a machine at a load average of 40 to 80 with its memory nearly full, ``st_commit`` and ``st_once`` needed 425 s and 439 s of wall time (about 75 s of CPU each), and ``st_wid`` ran into its limit twice before it passed on a quieter machine.

``st_commit`` and ``st_once`` need about 75 s of CPU each. In the clean-clone ``.ci/run`` of commit e702d9b on two cores, the ten tasks of ``make formal``, these three among them, took 416 s together (README, CI time). On the loaded machine each further cycle of depth cost ``st_commit`` and ``st_once`` about 1.5 to 2 times the one before: in a run at depth 32, which ran into the 500-second limit, ``st_commit`` finished step 28 after 139 s and step 29 after 244 s of ``bmc3`` alone, and ``st_once`` step 29 after 293 s. Depth 28 leaves room for a busier machine.

The ``st_reach_*`` tasks assert that a goal never happens, so each of them fails at the first step where the environment can reach its goal. This shows that the assumptions leave the interesting traffic possible and tells how much of it fits in the depth. Goals 1 to 7 were run on the earlier harness whose RAM model kept each written word with free flipped bits, and goal 8 on the harness as committed. The present RAM model allows every word that the earlier one did, so no goal can come later now.

.. list-table::
   :header-rows: 1

   * - Task
     - Goal
     - First step
   * - ``st_reach_1``
     - the watched line's AW
     - 20
   * - ``st_reach_2``
     - the watched line suppressed and logged
     - 19
   * - ``st_reach_3``
     - ``st_done`` of a store whose watched line went out
     - 23
   * - ``st_reach_4``
     - ``st_done`` of a store whose watched line was logged
     - 21
   * - ``st_reach_5``
     - a kill of a store whose tag a committed store in the other entry still holds
     - 13
   * - ``st_reach_6``
     - an AWID issued again after its B
     - 23
   * - ``st_reach_7``
     - both tracker entries in flight
     - 22
   * - ``st_reach_8``
     - a write timeout reported by the tracker
     - 27

The shortest life of a store is therefore 23 cycles: it is accepted in cycle 1, captured and checked, completes and is committed by cycle 11, its perform pass is taken in cycle 13, its line item goes through the four assembly stages and the line queue, the AW leaves in cycle 20, the B can come in cycle 21 and ``st_done`` follows in cycle 23. Depth 28 covers that whole path from capture through commit to B and ``st_done``, every goal above, and up to four cycles of stalls or other traffic on the way (AWREADY or WREADY low, a held item, a kill or the other entry's capture). It does not cover a second store that reuses an entry after a store has gone all the way to ``st_done``.

No counterexample in the design was found. The counterexamples met while the harness was written were harness faults: the record's tag field first carried free bits above the two-bit tag, so ``ojv_ord`` looked up a different tag in ``kill_mask`` than the harness did.

No store proof is unbounded. ``st_wid_pdr`` ran ``abc pdr`` on an earlier ``st_wid`` environment, in which store items came only in perform passes as in the other two proofs, for its 500-second limit. It proved four of the five assertions of ``st_wid`` and left one undecided (SymbiYosys does not report which), so it is not part of ``make formal``. ``st_commit_pdr`` and ``st_once_pdr`` have not been run, and neither has any ``_smt`` task.

A store fault outside the harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``st_commit`` and ``st_once`` could not reach the fault of review row L8. It sat in the setup entries of the AGU's element engine, which the store harness leaves out. There the AGU and ``xlat`` are free inputs, a store item is assumed to come from the perform pass taken for its entry, and its pieces and line address are free, the address being built by the harness from the entry and its generation. The wrong writes of that fault did belong to the right store: a live, committed store of the current generation of its entry, in its own perform pass, each line going out once with its own strobes. Both proofs accept such writes, and ``a_aw_store_live`` let them pass in simulation for the same reason. What was wrong was the addresses, made from another op's indices or stride, and these proofs follow neither addresses nor data.

No property of ``formal/ojv_st_formal.sv`` can express the case, because that harness has nothing that turns a store's index images into its items' addresses. The harness of ``ojv_agu_elem_setup`` alone (Setup IDs of the element engine, below) proves without a bound what ``ojv_agu_chk`` now checks in simulation, ``a_setup_id_distinct`` and ``a_setup_landing_owned``, and on the RTL before the fix both fail: the bounded tasks at step 10, and the unbounded ones with ``abc pdr`` traces of 19 and 22 steps (Setup results, below).

Store: what is not proved
~~~~~~~~~~~~~~~~~~~~~~~~~

- Anything beyond the depths above. In particular a second store in an entry after a store that has gone all the way to its end, and a write held by a tracked write of another store.
- The product sizes: eight entries, 64 tags, 32 slots, 16 images, 32 tracker entries and VLEN 512.
- Loads. The harness dispatches only stores, so the load holds of ``ord`` and the check pre-translation of loads are not in these proofs.
- Data. The proofs follow strobes and lines, not byte values, so a line with the right strobes and wrong data would pass. Single-bit correction is not checked either. The top-level tests compare memory with the reference model.
- Progress. Nothing here shows that a committed store ever reaches AXI or that ``st_done`` ever comes.
- The neighbours: the harness assumes the core, ``disp``, AGU, ``xlat``, VRF and AXI behaviour listed above instead of proving it.
- That a store's items carry the addresses of its own operands (see A store fault outside the harness). The setup proofs cover the IDs that steer its operands to it, not the operands themselves.

Setup IDs of the element engine
-------------------------------

A pass taken by the AGU's element engine waits in one of the three setup entries of ``ojv_agu_elem_setup`` until its mask and first index register have landed and the walker is free (Unit interfaces, Element engine). Every landing, and the stride preparation of the cycle after the take, finds its entry by the 3-bit ID that the pass got at its take. Review row L8 was a fault in the choice of that ID, so we prove the two assertions that ``ojv_agu_chk`` checks for it in simulation on ``ojv_agu_elem_setup`` alone. The harness is ``formal/ojv_agu_setup_formal.sv`` and the tasks are in ``formal/ojv_agu_setup.sby``.

The unit is built at its product size: VLEN 512, eight op-table entries and 64 tags, with the product ``rtl/ojv_defs.vh``. The harness reads the entries, the grant pipe and the landing through hierarchical references, as the bound checker does.

When the entries move to the front, the RTL writes each record through a shifter whose offset is a 32-bit loop count times the record width. These shifters come out as some 300,000 and-gates in the model, and a first bounded run of ``setup_landing`` built that way reached only step 20 within its 500-second limit. The script therefore runs Yosys's ``abc`` pass over the flattened design before SymbiYosys builds its model. Its SAT sweep finds that the offsets take three values only, and the model shrinks from 772 to 88 flip-flops and about 2,500 and-gates. The pass is a combinational resynthesis, so it keeps the function of every net that leaves the logic between the flip-flops.

Setup properties
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Proof
     - Harness assertion
     - Concurrent SVA for Verilator
   * - ``setup_distinct``
     - The valid setup entries hold distinct IDs, and while ``walk_free`` is low none of them holds the ID on ``walk_rd_id``.
     - ``ojv_agu_chk``: ``a_setup_id_distinct``
   * - ``setup_landing``
     - A landing of a mask or index read for an entry (``land_valid`` with an owner other than the walker) finds at most one valid entry with its ID, and that entry has had the read granted and has not had its data.
     - ``ojv_agu_chk``: ``a_setup_landing_owned``

Setup environment
~~~~~~~~~~~~~~~~~

The walker is modelled by two registers in the harness. Every other input is free in every cycle. These are all the assumptions:

- Reset is asserted in the first cycle only. Every control register of the unit is reset and the data registers start from free values, so this reaches the states that a reset in mid-traffic leaves.
- Walker (Unit interfaces, Element engine, and ``ojv_agu_elem_walk``): it holds a pass from the cycle after ``head_load`` until a cycle in which it raises ``walk_free``, and ``walk_free`` is high in every cycle in which it holds none. It drives the ID of its last ``head_load`` on ``walk_rd_id`` in every cycle, 0 after reset, and raises ``walk_rd_valid`` only while it holds a pass. When it ends a pass, at its last group or at a kill, is free, and so are the fields of its reads.
- The pass: ``pass_valid``, ``pass_rec``, ``pass_ent``, ``pass_limit`` and ``pass_check`` are free and need not hold until the take, which is more than the AGU top gives.
- Kill: ``kill_valid``, ``kill_ent`` and ``kill_mask`` are free, so any set of entries and tags can be killed in any cycle, which is more than ``ord`` and ``disp`` send.
- Port A and images: ``pa_req_grant`` is free, with or without a request, and so are the port-A data, the image data and the bad-granule bits. ``lf_ready`` is free.
- A select past the end of a vector reads a free value, as in the other harnesses.

Setup results
~~~~~~~~~~~~~

Both properties are proved without a bound by ``abc pdr``, and ``make formal`` runs the two proofs. The table gives a run of ``make formal`` restricted to them (``FORMAL_JOBS`` set to the two jobs, ``FORMAL_PAR=2``), started under ``nice`` on the shared 8-core machine at a load average near 20. The whole target used 63 s of CPU, so a task needs about half a minute on an idle core. Most of the wall time went to building the model at a small share of the machine. The bounded rows are from runs of the ``_bmc`` tasks with ``sby`` as under Running, two at a time on the same machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Wall time
     - Result
   * - ``setup_distinct``
     - abc pdr
     - unbounded
     - 279 s (pdr 19 s)
     - pass
   * - ``setup_landing``
     - abc pdr
     - unbounded
     - 288 s (pdr 42 s)
     - pass
   * - ``setup_distinct_bmc``
     - abc bmc3
     - 40
     - 210 s
     - pass
   * - ``setup_landing_bmc``
     - abc bmc3
     - 40
     - 281 s
     - pass

In runs of the ``_bmc`` tasks with a depth of 400 and a 30-minute limit, ``abc bmc3`` had checked steps 0 to 227 of ``setup_distinct_bmc`` and 0 to 278 of ``setup_landing_bmc`` without a failure when the limit stopped them. Those runs ended undecided, so they count only for the steps they finished.

The ``setup_reach_*`` tasks fail at step 12 (eight takes while one pass stays in the walker) and step 10 (eight takes while one pass stays in entry 0), so the fault's case fits well inside the bounded depth.

To show that the proofs catch the fault of review row L8, we ran them on a copy of ``ojv_agu_elem_setup.v`` from before the fix, the parent of commit dd858d7, in which the ID is the next value of a 3-bit counter. The copy and a ``.sby`` file that reads it are placed under ``build/``, for example:

.. code-block:: sh

   mkdir -p build/setup_old
   git show dd858d7~1:rtl/ojv_agu_elem_setup.v > build/setup_old/ojv_agu_elem_setup.v
   sed 's#^rtl/ojv_agu_elem_setup.v#build/setup_old/ojv_agu_elem_setup.v#' \
       formal/ojv_agu_setup.sby > build/setup_old/ojv_agu_setup.sby
   sby -f -d build/setup_old/setup_distinct_bmc build/setup_old/ojv_agu_setup.sby setup_distinct_bmc

Both ``_bmc`` tasks fail at step 10, the first step at which the case can occur, and ``setup_distinct`` and ``setup_landing`` fail too, with ``abc pdr`` traces that end at steps 19 and 22 (pdr does not look for the shortest trace). The traces of the ``_bmc`` tasks:

- ``setup_distinct``: a pass takes ID 0 in cycle 1 and enters the walker in cycle 3. A pass is taken in every cycle from 2 to 9, and kills remove most of them. The take of cycle 9 gets ID 0 again, so in cycle 10 an entry and the walker, which has not ended its pass, both hold ID 0.
- ``setup_landing``: a pass takes ID 0 in cycle 1 and waits in entry 0, because port A grants its index read only in cycle 8. Passes are taken in cycles 2 to 9 behind it and most of them are killed, and the take of cycle 9 gets ID 0 again. In cycle 10 the index read of entry 0 lands and finds two entries with ID 0, one of which never asked for it.

Setup: what is not proved
~~~~~~~~~~~~~~~~~~~~~~~~~

- The data. The proofs follow IDs and request bits, not values, so they do not show that the data an entry keeps, or hands to the walker with ``head_load``, is that of its own read.
- The stride preparation has no assertion of its own. That it finds only its own entry follows from the ID choice, which ``setup_distinct`` covers for entries and the walker but not for the preparation register.
- The walker: its own landings, which the setup entries never take, and the behaviour assumed above. The fill generator's ID (``lf_id``), which the address pipe compares, is not among the IDs that the unit keeps clear, and nothing here checks it.
- Everything after the walker, so a store's addresses are still not tied to its own operands end to end.

Running
-------

``make formal`` needs SymbiYosys, Yosys with ``read_slang`` and yosys-abc. Each task leaves its work folder and log in ``build/formal/<task>``, and a failed task leaves its counterexample trace there as ``engine_0/trace.vcd``. The depths are set in ``formal/ojv_rtrk_wb.sby`` and ``formal/ojv_cpl.sby``. Their file paths are relative to the project root, so a single task, such as one of the ``_pdr`` tasks, is run from there with ``sby -f -d build/formal/<task> formal/<file>.sby <task>``.

``formal/ojv_formal_sva.sv`` is bound into ``ojv_lsu`` and read with the bound checkers of ``dv/chk/ojv_chk.f`` in every top-level test.

Equivalence of the module splits
--------------------------------

Several modules were split, or had part of their logic moved into a new module, without a change of logic. We check each such change with eqy, with the RTL before the change as gold and the RTL after it as gate, at the product parameters. Both designs are flattened at the boundary of the unit, so a moved register keeps its name below the instance it moved into, and each configuration maps those names back to the gold names. Every register of the gold design is matched to one of the gate design. eqy cuts both designs at the matched nets and proves each partition with its ``sat`` strategy, temporal induction of up to 5 steps. A proved partition holds from every state, so a run that proves every partition shows the two designs equivalent without a bound.

``make eqy-splits`` extracts the RTL of the gold commits with ``git archive`` into ``build/eqy/gold/``, then runs the configurations below one at a time, each with two eqy jobs and a 30-minute limit (``EQY_JOBS``, ``EQY_TIME``), and prints the proved partitions of each run. It fails when a run does not prove its designs equivalent, a stopped run included. ``EQY_RUNS`` picks runs by name (``make eqy-splits EQY_RUNS="ord xlat"``). Each run leaves its log in ``build/eqy/<run>.log`` and its work folder, with the trace of any failed partition, in ``build/eqy/<run>/``. The target is not part of ``make ci`` and needs a clone that holds the commits named below. Except for ``xlat_pend`` and ``agu_link``, the gate is the RTL of commit d95127f, which holds every split, which the target extracts too, so a later change of logic in one of these modules does not show up as a difference of its split. The runs in the table below read the same RTL from the work tree of that commit.

The table gives one run of ``make eqy-splits`` on the 8-core machine, shared with other jobs at a load average near 30.

.. list-table::
   :header-rows: 1

   * - Run
     - Change
     - Gold
     - Partitions proved
     - Wall time
   * - ``wb``
     - ``ojv_wb`` split into ``ojv_wb``, ``ojv_wb_place`` and ``ojv_wb_cpl`` (``formal/eqy/ojv_wb_split.eqy``)
     - 8ba3e49
     - 1,769 of 1,769
     - 565 s
   * - ``ord``
     - ``ojv_ord`` split into ``ojv_ord``, ``ojv_ord_range`` and ``ojv_ord_cpl`` (``formal/eqy/ojv_ord_split.eqy``)
     - 8ba3e49
     - 901 of 901
     - 212 s
   * - ``xlat``
     - ``ojv_xlat`` split into ``ojv_xlat``, ``ojv_xlat_rel`` and ``ojv_xlat_check`` (``dv/eqy/xlat.eqy``)
     - 8ba3e49, ``ojv_xlat.v`` only
     - 794 of 794
     - 121 s
   * - ``xlat_pend``
     - queue state of ``ojv_xlat`` moved into ``ojv_xlat_pend`` (``dv/eqy/xlat_pend.eqy``), gate 219149e
     - eb64a99
     - 477 of 477
     - 75 s
   * - ``st_cap``
     - ``ojv_st_cap`` split into ``ojv_st_cap``, ``ojv_st_cap_data`` and ``ojv_st_cap_img`` (``dv/eqy/st_cap.eqy``)
     - 8ba3e49
     - 256 of 256
     - 221 s
   * - ``agu_contig``
     - stages 3 to 6 of ``ojv_agu_contig`` moved into ``ojv_agu_contig_image`` (``dv/eqy/agu_contig.eqy``)
     - 8ba3e49
     - 1,988 of 1,988
     - 346 s
   * - ``agu_elem_pipe``
     - named piece fields in ``ojv_agu_elem_pipe`` (``dv/eqy/agu_elem_pipe.eqy``)
     - 8ba3e49
     - 846 of 846
     - 107 s
   * - ``agu_link``
     - pass routing and output muxes of ``ojv_agu`` moved into ``ojv_agu_link`` (``dv/eqy/agu_link.eqy``), gate b5de7b2
     - 9aca61d, ``ojv_agu.v`` only
     - 106 of 106
     - 41 s
   * - ``wtrk_tick``
     - tick counter of ``ojv_st_wtrk`` moved into ``ojv_wdog_tick`` (``formal/eqy/ojv_st_wtrk_tick.eqy``)
     - 8ba3e49
     - 186 of 186
     - 477 s
   * - ``rtrk_tick``
     - tick counter of ``ojv_rtrk`` moved into ``ojv_wdog_tick``, 16 bits wide before and 14 after (``formal/eqy/ojv_rtrk_tick.eqy``)
     - 8ba3e49
     - 1,874 of 1,874
     - 381 s

Earlier runs of most of these did not finish or left partitions unproved. The configurations now do more than match names where that failed, as listed below with the counts of those earlier runs.

- ``ord`` had proved 173 of 885 partitions at its time limit. After flattening, the copies of the page status in ``ojv_ord_cpl`` (``u_cpl.status0`` and ``u_cpl.status1``) sort before the status registers of ``u_range`` and gave them their names, so those 16 registers had no match. The gate hides those copies.
- ``agu_contig`` matched the registers only and stopped at 641 of 2,670. Each 512-bit image of stage 3 then fell into one partition of several megabytes of netlist. The image nets (``s3_act``, ``s3_fill`` and the other full-width results of stages 3 to 6) are now matched, which gives one small partition per byte. A still earlier run left 24 partitions unproved, the lowest elements of the ninth line and the walker logic after them. There ``s6_elem`` and the walker's ``ready_elem`` are one net with two names, driven from opposite ends in the two designs, so each partition saw the other name as a free input. Both designs are now purged of such aliases, with the ports of ``u_image`` hidden first so that every register keeps its own name. Loop temporaries such as ``s6_offset`` stay unmatched.
- ``xlat`` stopped while partitioning, because ``chk_rsp_ent`` and the read of the check queue in ``u_check`` were two names for one net. Both designs are now purged of aliases, and the queue pointers, the state in ``ojv_xlat_pend`` and the check input register are matched as well. Its gold also read ``ojv_xlat_miss`` of 8ba3e49, which differs from ``rtl/`` by the later TLB credit change, so the gold now takes every file but ``ojv_xlat.v`` from ``rtl/``.
- ``xlat_pend`` had no configuration in the repository, and a run of an earlier one left 75 of 1,333 partitions unproved. The queue payloads are now mapped to flops on both sides, because the kill reads every entry and the two designs list those read ports in a different order, which eqy pairs by position. The head tag, kind and check entry reach the kill of the head through outputs (``ld_tag``, ``chk_rsp_ent`` and others) that are cut points of their own, so a partition could give them values that the payload does not hold. ``amend`` gives every partition that reads them their definition from the payload.
- ``st_cap`` left the bits 2 and 3 of the loop index ``i`` unproved (286 of 288). No logic reads ``i``, and its value after the last loop differs because the loops now sit in three modules, so it is not compared.
- ``rtrk_tick`` is new. The old counter has 16 bits and the new one 14, so eqy cuts neither and proves the tick and the low 14 bits by induction within one partition. The top two bits of the old counter are zero one cycle after any state, because the count rises only while it is below a quarter of the 16-bit limit.

``agu_link`` is not flattened whole. Its gold and gate read the other parts of the AGU (``ojv_agu_contig``, ``ojv_agu_elem``, ``ojv_agu_coal``, ``ojv_agu_lfill``, ``ojv_agu_elem_rest`` and ``ojv_agu_porta``) from the gate commit as black boxes, and only ``u_link`` is flattened in the gate. Each design is then about a hundred cells of ``ojv_agu``'s own logic and the six instances, and eqy compares the nets that feed every input of a part as well as the ports, so a part connected to the wrong net fails the proof. Control runs on copies of the gate with ``ps_check`` or the restore's start condition changed, or with a pass input of ``u_elem`` connected to another net, each found the partition not equivalent. A copy whose element-engine grant was tied straight to the arbiter's grant stopped with an error instead, because its partition then reached into ``u_porta``, which has no model, and the run fails either way. The ``agu_link`` row of the table above is a run on the same machine at a load average near 25, beside simulation jobs.

``wtrk_tick`` had proved 167 of 186 partitions when one of its processes was killed. Its configuration is unchanged.

eqy reads both designs with the Yosys Verilog front end, not with slang or Verilator, and it counts an undefined gold value as matching any gate value, so the cycles before the first reset are not compared. The other logic changes since 8ba3e49 (the input-to-output path removals, the TLB credit and the identification register) are not refactorings and are not in these runs.
