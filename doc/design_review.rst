Design review
=============

The plan was reviewed before design by reviewers who had only the requirements and the plan, and a second time later by reading the plan against the requirements. Each finding below has a failing case, a severity, the fix (or the reason there is none) and the test or run that covers it. Every name in backquotes in the last column is a top-level test of ``dv/tests/list.txt``, a test of a unit testbench, a proof task, a checker or assertion of ``dv/chk`` or a make target, and ``make test`` fails when one of them no longer exists (``dv/tests/check_review.py``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A ``vle64`` writes a group that a younger ``vluxei64`` uses as its index, or a younger load overwrites a group an older store has not captured yet. Holds compared memory only, so the gather used stale indices.
     - data corruption
     - Register dependences belong to vector issue, which renames onto 128 physical registers. The LSU's bound checker asserts the contract.
     - The core model renames the ops it dispatches in every test but a few that name physical registers directly (``illegal``, the gather, ordered-gather and segment-load performance tests, and the two expected failures), and the bound checker ``ojv_lsu_chk`` asserts the contract in every run. The expected failures ``contract_violation_expected`` and ``contract_war_expected`` must stop on it.
   * - R2
     - An older gather's index read and a younger masked store's mask capture use VRF port A in one cycle; the data comes back with no owner. A store also wrote two images per cycle into one array.
     - data corruption
     - One port-A arbiter in the AGU with a two-cycle owner pipe. Index and mask images live in their own array, data slots in another, one write per cycle each.
     - Masked loads and masked stores in the random tests meet on port A, counted by the AGU checker's contention cover point (``make coverage``). ``porta_contention`` and ``random_scatter`` mix gathers with masked stores and scatters, passing.
   * - R3
     - Virtual pages 0x10000 and 0x50000 map one frame. A ``vse64`` to the first and a younger ``vle64`` from the second have disjoint virtual ranges, so the load read stale bytes.
     - wrong result
     - Ranges are physical. Stores record their per-page ranges from their check, contiguous loads translate their pages before they are released, strided and indexed loads count as wide.
     - top-level tests ``alias`` and ``store_load``
   * - R4
     - A store trapped at element 0, or with an all-zero mask, sends no write and so gets no B. It kept its op-table entry and slots and later loads hung.
     - deadlock
     - A store leaves the op table when its perform pass has ended and it has no write in flight, and its slots are freed at pass end at the latest.
     - top-level test ``store_nothing`` (stores trapped at their first element and all-masked stores, each followed by a load from a random address and a store to the same base), and its scatter form ``scatter_nothing``, where each such scatter is followed by a gather of the same bytes and a strided store
   * - R5
     - An LMUL-8 ``vle64`` stream at base 64m + 8 took two VRF writes per line; ``vse64`` at that base held op k+1's first line for op k's B on the shared line.
     - target missed
     - A carry register in wb merges in-order lines into one write per register. st waits only when strobes overlap.
     - performance tests ``perf_vle64_aligned``, ``perf_vle64_misaligned``, ``perf_vse64_aligned``, ``perf_vse64_misaligned``
   * - R6
     - ``vluxei64`` at LMUL 1 paid the two-cycle VRF read and the scheduling per op: 2.0 elements per cycle against 2.5.
     - target missed
     - ord names the next op during the current pass and the AGU prefetches its mask and first index register.
     - ``perf_gather_8in2_lmul1``, ``perf_gather_8in2_lmul1_masked``, ``perf_gather_8in2_lmul8``, ``perf_gather_8in2_lmul8_masked``, passing (2.55 elements per cycle); the agu_elem unit test ``run_short`` measures short gathers back to back at the piece stream
   * - R7
     - A kill in the same cycle as the killed op's last beat: the beat was queued, missed the one-cycle kill and was applied after the tag was reused. A late beat after a watchdog timeout did the same. A kill also needed 64 reads of a one-port RAM.
     - data corruption
     - Per-ID tag and discard bit in flops. A kill sets the discard bit of every unfreed ID of a killed tag, including an AR waiting for ARREADY, and wb gates writes and counts on it.
     - rtrk unit tests ``kill_with_last_beat`` and ``kill_waiting_ar``; top-level tests ``kill_last_beat``, ``kill_inflight`` and ``kill_arready_low``, and the gather form ``kill_last_beat_reuse``; the rtrk unit test ``timeout_late_beat`` (timeout, late beat, and a kill in between) and ``read_timeout``
   * - R8
     - A load fills the page cache for a read-only page, and a younger store hits that entry and writes without a permission check.
     - data corruption
     - Each page-cache entry records whether a store request filled it; a store lookup hits only such an entry.
     - top-level tests ``ro_store`` and, for scatters, ``ro_scatter``
   * - R9
     - A random gather needs about 0.82 TLB requests per cycle. With credits returned a cycle late, a 4-cycle TLB gives only 0.80.
     - target missed (minor)
     - A credit was reused in the cycle its reply arrives, until row L7 took that back to remove a path from ``s_tlb_valid`` to ``m_tlb_valid``. The target runs use a 2-cycle TLB.
     - ``perf_gather_random`` (0.977 elements per cycle) and ``perf_gather_random_tlb4`` beside it (0.780 to 0.836 on seeds 1 to 8 since L7, no target), passing

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Store S (tag 5) commits but its perform pass is held up by AXI backpressure. The core reuses tag 5 for a load and then kills it. A kill that matches by tag alone also removes S, whose lines are lost.
     - data corruption
     - Kills match only uncommitted ops. Store items are killed by op-table entry, and ord reports an entry as killed only while it is uncommitted; commit selects the uncommitted entry of its tag.
     - top-level test ``store_tag_reuse``
   * - S2
     - ``vluxei64.v v8, (x10), v8`` traps at element 3 after elements 4 to 7 were written, so the resumed instruction reads loaded data as indices.
     - wrong result
     - Vector issue passes the previous physical destination group on ``s_disp_vdold`` and keeps it until commit. Before an indexed load reports a trap at e, wb restores the destination elements at and above e from that group.
     - ``gather_trap_vd_is_vs2`` (trap at element 3, then resumed), passing; ``gather_trap_vd_is_vs2_shared_line``, passing, where the elements above the trap share a line with elements below it, so they are loaded before the trap is reported and the restore must overwrite them (checked byte for byte, then resumed); the rtrk unit testbench also sends list loads that trap on a read error through rtrk and wb, with kills and tag reuse around their restores. The reference model requires the restored values above every indexed-load trap.
   * - S3
     - A committed strided store is translated again at perform time; after an eviction and a page-table change the new walk faults or returns another frame.
     - data corruption
     - A store never translates again after its check. Contiguous stores keep their two physical pages in ord. Strided, indexed and segment stores keep the pages found by their check pass in a page list reserved per store.
     - top-level tests ``store_remap_before_perform`` for contiguous stores and ``strided_store_remap`` for strided stores; ``strided_store_remap_evicted``, passing, where loads held behind an older store translate sixteen other pages between the strided store's check and its perform pass, so that the page cache no longer holds the store's pages
   * - S4
     - An ordered indexed store writes data to line A and a flag to line B; the two writes have different AXI IDs and may be performed in either order.
     - ordering
     - For ordered indexed ops each line is issued only after the previous line's R or B has arrived.
     - ``ordered_gather_no_overtake`` (first R held, each AR after the R before), passing, and the rtrk unit tests ``ordered_chain`` and ``ordered_kill`` and the ``life`` proof on the read side; ``ordered_scatter_b_wait`` (first B held, each AW after the B before) on the write side, passing
   * - S5
     - A killed load's TLB request is still outstanding when a fence is accepted; the late reply refills the page cache with a translation from before the fence.
     - data corruption
     - The fence is accepted only when no TLB request is outstanding, including requests of killed ops.
     - top-level test ``fence_after_killed_miss``
   * - S6
     - A read timeout's error entry waits behind a long wb job while the late beat frees the ID; a new load reuses the ID and gets the false fault, and the timed-out load never completes.
     - hang and wrong trap
     - A timed-out flag separate from the discard bit. The ID is freed only when its late beat has arrived and wb has consumed the error entry, and the error entry counts the line as returned.
     - the rtrk unit test ``timeout_storm``, whose late beats meet their pending timeout entries, and the rtrk testbench's random traffic with about half the reads timed out; the rtrk checker assertion ``a_timed_free`` in that testbench and in every top-level run. No top-level test sets up the case (Test plan, Not driven at the top level).

Protocol model
--------------

The Murphi models (see Protocol model) found no violation of the rules in the unit interfaces, but each counterexample met while building them shows a slip the RTL could make too, so each is a directed test. The gather model showed that the argument of L2 below does not hold on its own (P3).

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A page fault reported by xlat for element 1 overwrites a read timeout already recorded for element 0 of the same load.
     - wrong trap
     - Errors of one op merge by the lowest element, whatever order they arrive in.
     - top-level tests ``late_fault_after_timeout``, where the page fault reaches wb before the timeout, and ``timeout_then_late_fault``, passing, where the TLB holds its reply for the faulting page past the watchdog bound, so the timeout of the lower element comes first
   * - P2
     - A store traps at element 1 after its line with element 0 was sent; a younger load of that line is released while the write still waits for its B.
     - wrong result
     - A store's checked range holds younger loads until the store leaves ord, which is after its last B.
     - top-level tests ``store_trap_partial_load`` and ``store_trap_partial_load_alias``
   * - P3
     - A contiguous load's check faults on page 0, so the page adds no range. The page table then maps page 0 to the frame of an older committed store whose B is held, with no fence. A pass that translates the page again reads that frame before the store's write and completes as done.
     - data corruption
     - A checked load never translates its checked pages again. A page whose check faulted sends no line and traps at its lowest active element in the pass.
     - ``load_fault_at_check_then_mapped`` (case G4 of the protocol model)
   * - P4
     - A gather's restore request waits while the AGU runs another load's pass whose agnostic fill waits for wb. If wb refuses fills while the request waits, the pass never ends and the AGU never takes the request.
     - deadlock
     - wb keeps accepting fills and consuming beats of every tag while a restore request waits.
     - ``pm_g5_restore_with_fill`` and ``gather_fault_with_fill`` (case G5)
   * - P5
     - A tag's restore information outlives its gather, so a unit-stride load that reuses the tag and traps is restored from the old VDOLD. Related slips: completing at the acceptance of the last restore fill, and a restore job that survives the kill of its tag.
     - wrong result
     - wb clears the restore information at completion and kill and completes after the last restore write. The AGU drops a killed tag's restore job, port-A read and offered fill in the kill cycle.
     - ``pm_g6_restore_info_cleared`` and ``restore_tag_reuse`` (G6), ``pm_g7_cpl_after_restore_write`` and the LMUL-2 rounds of ``gather_straddle_fault`` (G7, where the VRF monitor fails any write after the completion), ``pm_g8_killed_restore_reuse`` and ``restore_kill_reuse`` (G8)
   * - P6
     - ord allocates an entry and writes its age row but leaves its column in the other rows, so an older list load is held by a younger store that can never commit first.
     - deadlock
     - Allocation clears the entry's column in every other row.
     - ``pm_g10_younger_store_no_hold`` and ``list_load_between_stores`` (case G10), with ``pm_g11_list_waits_committed_store`` and ``gather_after_held_store`` (G11) for the hold it must keep
   * - P7
     - rtrk clears its ordered-read register on a read timeout or on a kill, so the next ordered line is issued before the outstanding beat.
     - ordering
     - The register is cleared only by the R beat of its ID.
     - ``pm_g1_ordered_timeout_next_ar`` (G1) and ``pm_g2_ordered_kill_reuse`` and ``ordered_gather_kill_reuse`` (G2), passing; the rtrk unit test ``timeout_ordered`` covers G1 at the unit

Later changes
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Change and the case worked through it
     - Severity found
     - Outcome
     - Covered by
   * - L1
     - A contiguous store returns its whole slot reservation at the first slot read of its perform pass, and each slot is free once read, so the next store is admitted and captures while the previous one performs. Cases worked through: the performing store traps and reads fewer slots (the rest are freed at its pass end); a killed store (never in a perform pass, so never released early); the next store's capture waiting for physical slots while the performing store's reads go on (the read port and the perform pass never wait for capture, so no deadlock); a misaligned store, whose slot is held in the carry register after its one read.
     - none
     - adopted; the LMUL-8 ``vse64`` stream went from 0.809 to 0.961 lines per cycle at the time of the change
     - ``perf_vse64_aligned``, ``perf_vse64_misaligned``, the st unit test ``run_batch`` with the st checker's slot assertions ``a_slots_conserved`` and ``a_slot_count``, the random tests
   * - L2
     - A load whose page check faults gets no range for that page. Case: a younger load overlaps an older store only on a page that faults for the load. Its pass takes that page's fault from the check and never translates the page again (L3), so no byte of that page is read.
     - none
     - adopted
     - top-level test ``load_fault_at_check_then_mapped``, which maps the faulted page valid before the pass; the random fault tests
   * - L3
     - A load whose pages were checked reads with the frames and statuses of its check and never translates those pages again, as a store's perform pass does. Before this change its pass translated every line again. Case: older store S writes physical line X, and load L's page P is checked, maps to frame Z and so L is not held. Before L's pass, P leaves the page cache and now maps X (a PTE changed without a fence, or a page whose check faulted is valid on the new walk, because faults are not cached). L then read X before S had written it. Cases worked through: a load checked on one page of two, because the older store left before page 1 was sent (page 1 is translated in the pass, and no older store is left to order against); page 0 faulted and page 1 fine (the pass traps at the lowest active element on page 0, or reads only page 1 when page 0 has no active element); fault-only-first (a fault on page 1 trims ``vl`` to the lowest active element there); a kill during the pass (its items are dropped by tag as before); the element that straddles both pages (its bytes on page 1 are in the first line of page 1, whose lowest element it is, so a page-1 fault binds to it).
     - data corruption
     - adopted
     - the assertions ``a_nxt_load_pages`` and ``a_nxt_load_checked`` in the ord checker and ``a_given_page`` in the xlat checker, in every top-level run; top-level tests ``load_remap_after_check`` (the page is evicted from the page cache and remapped onto the store's frame between check and pass) and ``load_fault_at_check_then_mapped``, both of which failed on the RTL before this change
   * - L4
     - Strided, indexed and segment lines carry a list of up to eight pieces (line offset, length, register, register byte, element) instead of a rotation, and unordered indexed ops merge across a window of eight elements with up to four open lines. Cases worked through: a field element that crosses a line is two pieces in two items, and a fault on either binds to its element because items leave in order of their lowest element; a window whose fifth line closes the oldest open one; a dense line (``vlse8`` with stride 1, or an ``nf`` = 8 segment of bytes) that holds more than eight pieces, which is read once per eight pieces; a duplicate index in one item, where the later piece is the higher element; a kill and an abort in mid-window, where open lines hold only elements above the fault.
     - performance only (a dense line is read up to eight times)
     - adopted; the plan's strided-run descriptor is not built, so dense strided and segment lines cost more reads than the plan assumed, with no target affected
     - the coal unit test ``run_phase`` and the agu_elem unit test ``run_passes``, which check against reference splitters and coalescers written from the unit interfaces; ``strided_load``, ``segment_load``, ``seg8_vstart``, ``indexed_load``, ``random_gather``
   * - L5
     - The completion arbiter filters offers by the registered kill only, and the output register is suppressed in the kill cycle by a cover set that ``disp`` registers for the picked completion. Case: a completion is granted in the cycle its tag is killed; it reaches the output register and is suppressed there one cycle later by ``kill_mask``, and its source has already dropped it, so it is never seen. Case: a tag older than the output completion is committed in the pick cycle and killed in the next; the core never kills a committed tag, so the cover bit is never used.
     - none
     - adopted, to take ``s_kill_tag`` off the grant and off the completion queue pops (``make synth``)
     - ``kill_meets_completion``, ``random_kills``, ``pm_g9_list_beat_in_kill_window``
   * - L6
     - ``m_cpl_valid`` is driven by the output register alone, so the kill filter of L5 no longer reaches the port in the kill cycle. That path, ``s_kill_tag`` through one lookup to ``m_cpl_valid``, kept only the 40% of the period left between the two port delays. A completion in the register when its tag, or an older one, is killed is presented and discarded by the core, the same window the core already has for the VRF write of a removed load. A pick killed in its own cycle is kept out of the register by ``kill_now``. Case: a completion granted in cycle N for tag 7 while the core kills tag 5 (older) in N; ``kill_now`` has tag 7, so nothing is presented in N + 1, when the core may already have dispatched tag 7 again. Case: tag 7 presented in N while tag 5 is killed in N; the core drops it, and the message model with completions allowed in the kill window still finds every op completed at most once and committed only when not killed.
     - none (interface change)
     - adopted; the core and the port checker ``ojv_lsu_chk`` accept a completion in the kill cycle and reject one after it
     - ``kill_meets_completion``, ``random_kills``, ``perf_kill_64_reads``, ``perf_kill_64_reads_gather``; the port-to-port check of ``make synth``, which finds no path on the full netlist of this release; the ``once`` proof of ``make formal``, which failed at cycle 6 on the filter this row replaced (a kill of a tag reused in its commit cycle suppressed an older op's completion for good, Formal proofs, A fault found by ``once``) and passes since
   * - L7
     - The TLB request no longer takes a credit back in the cycle of its reply, because that made ``s_tlb_valid`` reach ``m_tlb_valid`` in the same cycle. This reverses the fix of R9. Case: a TLB that answers in 2 cycles (the target runs) has at most three requests out, so four credits still allow one request per cycle. Case: a TLB that answers in 4 cycles gets at most four requests per five cycles.
     - target missed (minor), only with a TLB slower than 3 cycles
     - adopted; the targets assume a 2-cycle TLB
     - ``perf_gather_random``, ``perf_gather_random_tlb4`` (reported beside it, no target); the port-to-port check of ``make synth``, as for L6
   * - L8
     - A pass taken by the element engine gets the lowest read ID that no setup entry, read in flight, stride preparation or walker pass holds, instead of the next value of a 3-bit counter. Failing case, found by ``random_scatter`` with seeds 527, 567 and 682: the perform pass of a committed list store waits in a setup entry while the walker spends thousands of cycles (about 3,700 in seed 527) on an ordered scatter whose writes go out one at a time. Younger stores are taken for their check passes and killed behind it, and the eighth take after it gets its ID again. The newer pass's mask and index landings and its stride preparation then write the waiting entry too, so the waiting store walks with another op's indices, mask or stride and writes its data to wrong bytes of the frames its own check found. Seed 527 took ID 4 again in cycle 28405, its index landing overwrote the waiting scatter's index register in cycle 28409, and the first wrong AW left in cycle 31216. In seed 567 the preparation overwrote a waiting strided store's triple stride, so every fourth element went astray. Cases worked through: the read of an entry killed before it lands (its ID stays held until the landing has passed), a walker read in flight when the walker loads its next pass, the preparation of an entry killed in the cycle after its take, and the fill generator's ID, which can only hold back the last beat of a pass with the same ID, never release it early.
     - data corruption
     - adopted; at most six IDs are held when a pass is taken, so one of the eight is always free
     - ``scatter_waits_through_kills`` and ``random_scatter`` with seeds 527, 567 and 682, which failed before the change; the AGU checker assertions ``a_setup_id_distinct`` and ``a_setup_landing_owned`` in every top-level run, and their unbounded proofs ``setup_distinct`` and ``setup_landing`` in ``make formal``. On the RTL before the change the bounded tasks ``setup_distinct_bmc`` and ``setup_landing_bmc`` fail at step 10, and the unbounded proofs fail with pdr traces of 19 and 22 steps (Formal proofs, Setup results).

Error handling
--------------

The SECDED, watchdog and error-log rules were worked through against the requirements and the write model (Protocol models, Write model) before their RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A write times out and its tracker entry is freed at the timeout. A later write with a common strobed byte to the same line then goes out while the timed-out one is still in flight, and AXI may apply them in either order; with the ID freed as well, the entry's ID is reused before its B.
     - data corruption
     - The entry keeps its line, strobes and ID until the late B; only the store's count of writes in flight drops at the timeout.
     - ``pm_w1_timeout_holds_overlap`` (cases W1 and W2 of the write model)
   * - E2
     - A store counts a timed-out write until its late B, or the fence waits for every tracker entry. When the B never comes, the store never leaves the op table and every later fence waits for ever.
     - deadlock
     - The count drops at the timeout, and a timed-out read or write no longer holds the fence.
     - ``pm_w3_timeout_b_never``, ``fence_after_timeout`` (cases W3 and W5)
   * - E3
     - A late B with SLVERR after a timeout is logged a second time.
     - wrong result
     - A late B only frees its entry.
     - ``pm_w4_late_error_b`` (case W4)
   * - E4
     - A line suppressed for a double-bit error in a data slot is counted as a write in flight, so its store never leaves.
     - deadlock
     - A suppressed line sends no AW, takes no tracker entry and is counted as assembled.
     - ``pm_w6_suppressed_line_leaves``, ``ecc_sd`` (case W6)
   * - E5
     - A read timeout clears the ordered-read flag, so the next line of an ordered gather is read before the timed-out one returns.
     - ordering
     - The flag is cleared only by the late beat.
     - ``pm_g1_ordered_timeout_next_ar``
   * - E6
     - A double-bit error in a scatter's index image is found in its perform pass, after commit, although the check pass read the same image before commit.
     - imprecise where a precise trap was possible
     - The check pass traps with cause 19 at the lowest poisoned element; a perform pass drops poisoned elements and logs cause 5.
     - ``ecc_oi_scatter``, ``ecc_oi_mask``, the agu_elem unit tests ``run_poison_directed`` and ``run_passes``, whose store passes get bad image granules at random
