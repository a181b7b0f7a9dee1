Unit interfaces
===============

This chapter fixes what passes between the units inside ``ojv_lsu``. The top level ``rtl/ojv_lsu.v`` is the wiring of record: every signal named here is a port of the units it connects, with the same name. Field encodings and the op record layout are in ``rtl/ojv_defs.vh``.

Handshakes named ``*_valid`` / ``*_ready`` transfer in a cycle where both are high; a valid, once raised, stays high with stable payload until it transfers, unless a kill removes the item. Signals named ``*_valid`` without a ready are single-cycle events that the receiver must take.

Kill broadcast
--------------

``disp`` turns ``s_kill_valid``/``s_kill_tag`` in cycle N into ``kill_valid`` and ``kill_mask`` (one bit per tag) in cycle N+1, registered. ``kill_mask`` holds every held, uncommitted tag accepted at or after the killed one, plus a tag accepted in cycle N itself. ``kill_now_mask`` is the same set computed combinationally in cycle N; only the completion arbiter uses it. In cycle N+1 ``ord`` drives ``kill_ent``, combinationally, with one bit per op-table entry that is killed: the entry is valid, not committed, and its tag is in ``kill_mask``.

In the cycle ``kill_valid`` is high every unit drops what it holds for the killed ops and treats an item it would accept in that cycle the same way. Load items (line stream, load lines, fills, wb ledger events, read IDs) are matched by tag, because a load's tag cannot be reused before the load is committed or killed. Store items are matched by entry through ``kill_ent``, because a committed store keeps its entry while its tag may already belong to a newer op. Items of a committed store are never killed.

Op record
---------

``op_rec`` (``OJV_OP_W`` bits) carries the decoded op from ``disp`` to ``ord``, and ``ord`` hands the same record to the AGU (``nxt_rec``) and to ``st`` (``st_alloc_rec``).

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``TAG``, ``SEQ``
     - op tag, dispatch sequence number (7 bits, wrapping). Held tags carry consecutive numbers because ``disp`` rewinds its counter to the killed tag's number on a kill. A committed store still in ``ord`` may carry a number that a newer op reuses, so ``ord`` orders its entries with an age matrix written at allocation and never compares ``SEQ``.
   * - ``STORE``, ``MOP``, ``UMOP``
     - direction, addressing mode, unit-stride flavour (normal, whole, mask, fault-only-first)
   * - ``NF``
     - fields minus one
   * - ``EEW``, ``IEEW``
     - log2 of the data and index element size in bytes
   * - ``DEMUL``, ``IEMUL``
     - log2 of registers per field and per index group (fractional EMUL gives 0)
   * - ``VM``, ``VTA``, ``VMA``
     - mask enable (1 unmasked) and policies; mask loads carry ``VTA`` = 1
   * - ``EVL``, ``VL``, ``VSTART``
     - effective element count, ``vl`` at dispatch, first element
   * - ``BASE``, ``STRIDE``
     - scalar operands
   * - ``VD``, ``VS2``, ``VMASK``, ``VDOLD``
     - physical registers
   * - ``NREGS``
     - data registers of the op: EMUL x nf, 1 to 8
   * - ``NIMG``
     - operand images a store needs: index registers plus one if masked

The byte range of a contiguous op (unit-stride, whole register, mask) runs from ``start = BASE + (VSTART << EEW)`` to ``end = BASE + (EVL << EEW)``, exclusive. It is at most 512 bytes, so it touches at most two pages. Page 0 is the page of ``start`` and page 1 is the page of ``end - 1`` when that differs. ``split`` is the first element with a byte on page 1, ``(page1_address - BASE) >> EEW``, or ``EVL`` when there is no page 1.

disp to ord
-----------

``op_valid``/``op_ready``/``op_rec``: ops in dispatch order. ``ord`` raises ``op_ready`` when it has a free entry and, for a store, when ``st_free_slots >= NREGS`` and ``st_free_imgs >= NIMG``. Illegal ops and no-ops never reach ``ord``; ``disp`` completes them through ``cpl_*``.

ord and the AGU
---------------

``ord`` names the next pass with ``nxt_valid``, ``nxt_ent``, ``nxt_pass`` (load, check, perform), ``nxt_rec``, ``nxt_ppn0``/``nxt_ppn1`` (physical pages 0 and 1 of the op's range, from its check), ``nxt_pre0``/``nxt_pre1``, ``nxt_status0``/``nxt_status1`` and ``nxt_limit`` (elements at or above it are not performed: the trap element of a store, else ``EVL``). The choice is the oldest committed store that still has to perform, otherwise the oldest op that needs a pass and is not held. The named pass stays stable until ``nxt_take``, except that it is withdrawn when its entry is killed. The AGU raises ``nxt_take`` for one cycle when it starts the pass; ``ord`` may name the following pass from the next cycle on. ``pass_done_valid``/``pass_done_ent`` report the end of a pass, in the cycle the AGU emits the pass's last item. A load's entry is freed at ``pass_done``.

A perform pass always uses ``nxt_ppn0``/``nxt_ppn1``. For a load pass, ``nxt_pre0`` (``nxt_pre1``) is set when page 0 (page 1) got a check answer, and the pass then uses that answer for every line on the page: ``nxt_ppn0`` (``nxt_ppn1``) and the check's status in ``nxt_status0`` (``nxt_status1``), which may be a page or access fault. A page without an answer is translated in the pass as usual, and its status reads ``OJV_TLB_OK``. The pre bits are zero for a perform pass. Once named, a load's answers cannot change, because the load is named only after its checks have returned and no older store can join the op table later.

Take a load that meets an older store and straddles two pages. Both pages are checked and, when nothing overlaps, the load is named with both pre bits set. If page 1 came back with a page fault, the lines on page 0 are read on ``nxt_ppn0`` and the first line on page 1 ends the pass with the fault at its lowest active element, which is the straddling element when there is one. If the older store leaves before page 1 was sent, only ``nxt_pre0`` is set and page 1 is translated in the pass.

A killed entry's pass stops at once and emits nothing more; the AGU does not report ``pass_done`` for it. The AGU never takes a pass whose entry or tag is killed in that cycle.

Page checks (ord to xlat)
-------------------------

``chk_req_*`` carries one page check: entry, page number (0 or 1), virtual page and whether it is a store check. ``chk_rsp_*`` answers in request order with the status (``OJV_TLB_OK``, page fault or access fault; miss-retry is resolved inside ``xlat``) and the physical page. Checks of a killed entry are answered not at all. Inside ``xlat`` a miss waits on an outstanding TLB request only when the page and the permission are the same, because a store reply says nothing about a load's fault and the other way round. The TLB request is combinational on ``s_tlb_valid`` so that a credit is reused in the cycle its reply arrives; it is one of the two input-to-output paths of the block, the other being the kill filter on ``m_cpl_valid``. ``ord`` uses checks for contiguous stores (store permission) and for the range pre-check of contiguous loads that meet an older store (load permission). Both use the answers again in their own pass instead of a new translation.

For a contiguous store, the trap element is the lowest of: ``cap_lo`` when page 0 faults and ``cap_lo`` lies on page 0 (below ``split``, or equal to it when the element at ``split`` straddles both pages), and ``cap_hi`` when page 1 faults. A page with no active element never traps. ``ord`` computes ``cap_lo``/``cap_hi`` itself for unmasked stores: the first element at or above ``VSTART``, and the first at or above ``split``, both below ``EVL``.

Line stream (agu to xlat)
-------------------------

One item per cycle at most, ``lq_valid``/``lq_ready``. Items of one pass are consecutive and in element order.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``lq_kind``
     - ``LOAD`` line, ``STORE`` line, ``LOAD_END`` or ``STORE_END`` (end of a pass with no line)
   * - ``lq_last``
     - the item closes its pass
   * - ``lq_ent``, ``lq_tag``, ``lq_fof``
     - op-table entry, tag, fault-only-first load
   * - ``lq_va``
     - virtual address of the line (line-aligned)
   * - ``lq_pre``, ``lq_ppn``
     - the physical page is given and the line is not translated: every store item, and a load line on a page with a check answer
   * - ``lq_status``
     - load line with ``lq_pre``: the check's status of its page (``OJV_TLB_OK``, page fault or access fault); ``OJV_TLB_OK`` on every other item
   * - ``lq_bmask``
     - active bytes of the line, in line byte order; never zero on a line item
   * - ``lq_elem``
     - lowest active element with a byte in the line
   * - ``lq_reg``
     - load: physical register that receives line bytes ``rot`` to 63 at register bytes 0 onward; ``lq_reg - 1`` receives line bytes 0 to ``rot - 1`` at register bytes ``64 - rot`` onward
   * - ``lq_rel``
     - store: the same register as an index within the op's group (0 to 8)
   * - ``lq_rot``
     - ``BASE mod 64``

For a contiguous op, line j of the walk has virtual address ``(start & ~63) + 64j``; the byte at line offset k is op byte ``d = line_address + k - BASE`` and belongs to element ``d >> EEW``, register ``VD + (d >> 6)``, register byte ``d mod 64``. ``lq_reg = VD + ((line_address - (BASE & ~63)) >> 6)``.

Fields that an item's kind does not use are don't-care: ``lq_ppn`` on load items without ``lq_pre``, ``lq_rel`` on load items, ``lq_reg`` on store items, and everything but ``lq_kind``, ``lq_last``, ``lq_ent``, ``lq_tag`` and ``lq_fof`` on end items.

Every pass ends with exactly one item that has ``lq_last`` set; it is a line item, or an end item when the last line had no active byte or the pass was cut short. A load pass that gets ``abort_valid`` with its tag from ``xlat`` stops generating and emits its end item unless it already has. ``abort_*`` applies only to load and check passes.

Fills (agu to wb)
-----------------

``fl_valid``/``fl_ready``, ``fl_tag``, ``fl_reg``, ``fl_bmask``: write all ones into the bytes ``fl_bmask`` of register ``fl_reg``. The AGU emits one fill per destination register that has agnostic bytes (masked-off with ``VMA`` or tail with ``VTA``). It emits the pass's last line-stream item only after every fill of the pass has been accepted, so ``wb`` counts a fill before it can see the pass end.

xlat outputs
------------

``xlat`` releases items in the order it received them. A load line leaves as ``ld_*`` to ``rtrk`` (``ld_line`` is the physical line address, ``PA >> 6``) and, in the same cycle, ``wbe_issue_valid``/``wbe_issue_tag`` tells ``wb`` to expect one more line of that tag. A load line with ``lq_pre`` skips the page cache and the TLB and leaves on ``lq_ppn``, or, when its ``lq_status`` is a fault, is treated exactly as a line whose translation faulted. The item with ``lq_last`` of a load pass produces ``wbe_end_valid`` with ``wbe_end_fof`` and, when a line of the pass faulted in either way, ``wbe_end_err``, ``wbe_end_elem`` and ``wbe_end_cause`` (13 or 5). After a fault ``xlat`` drops the pass's later lines, raises ``abort_valid``/``abort_tag`` once, and still delivers the end event. Store lines and store end items leave as ``sl_*`` to ``st``; ``sl_end`` marks the pass's last item, and an end item has ``sl_bmask`` zero. A store check fault binds as described above; a perform-pass line never faults because it carries its page.

rtrk and wb
-----------

``rtrk`` allocates a read ID per load line, writes the descriptor (tag, bmask, elem, reg, rot) and sends AR. ``rid_discard`` is set for every allocated ID whose tag is killed, including one whose AR still waits for ARREADY. Each R beat is written to the reassembly buffer slot of its ID and the ID is queued on ``rb_valid``/``rb_id``/``rb_resp``. ``wb`` pops an ID, reads the slot and descriptor with ``rb_rd_en``/``rb_rd_id`` (data on ``rb_rd_*`` one cycle later), and returns the ID with ``rid_free_valid``/``rid_free_id`` once it no longer needs the slot. An ID is never reissued before it is returned.

``wb`` keeps per-tag state: lines expected (``wbe_issue`` and accepted fills add one, consumed lines and written fills subtract one), pass ended, lowest error element and cause. A consumed line whose ID is discarded changes nothing. A load completes when its pass has ended, its count is zero and none of its data waits in the carry register. A fault-only-first load with an error at e > 0 completes as done with ``vl`` = e. Killed tags lose their state in the kill cycle. When a translation fault and a read error bind to the same element (an element split across two lines), the translation fault's cause is kept, so the result does not depend on when the beat returns. An R beat whose ID is not allocated is dropped.

st
--

``st_alloc_*`` reserves ``NREGS`` data slots and ``NIMG`` images for entry ``st_alloc_ent`` in the cycle ``ord`` accepts the store. ``st`` then captures the data group through port B, and the index and mask registers through port A (``pa_st_req_*``, data on ``s_vrfa_data`` in the cycle ``pa_st_rsp_valid`` is high). The mask image is image 0 of the store when it is masked; the index registers ``VS2``, ``VS2 + 1`` and so on follow in order, so an unmasked indexed store starts with ``VS2`` at image 0. ``cap_done_valid``/``cap_done_ent`` report that capture has ended, with ``cap_lo`` (first active element at or above ``VSTART``) and ``cap_hi`` (first active element at or above ``st_alloc_split``), each with a valid bit cleared when there is none below ``EVL``. For unmasked stores these fields are not used.

``img_rd_valid``/``img_rd_ent``/``img_rd_idx`` read an image of a store for the AGU; ``img_rd_data`` follows exactly two cycles later, like a VRF port.

Store lines from ``xlat`` are assembled from the slots (``sl_rel`` and ``sl_rot`` give the source registers, as for loads) and sent with AW and W. The write tracker holds each write from AW until B and holds back a line that shares a strobed byte with a tracked write to the same physical line. A contiguous store reads each of its slots exactly once, in order, during its perform pass, so each slot is free again as soon as it has been read, and the store's whole slot reservation goes back to ``st_free_slots`` at its first read. The next store can then be admitted and captures into the slots as they come free; this overlap is what lets an LMUL-8 ``vse64`` stream keep 32 slots busy. It cannot deadlock, because the performing store is committed and its pass never waits for capture. ``st_done_valid``/``st_done_ent`` report that a store's perform pass has ended (its end item was assembled) and it has no write in flight; its slots and images are free then at the latest, and ``ord`` frees the entry. A killed (uncommitted) store frees its slots and images in the kill cycle. The registered ``st_free_slots`` and ``st_free_imgs`` show an allocation or a release one cycle later, which errs on the safe side.

Completion arbiter
------------------

Three sources (``disp``, ``ord``, ``wb``) offer completions with valid/ready. The arbiter takes one per cycle into an output register and drives ``m_cpl_*`` from it, suppressing the output when its tag is in ``kill_mask`` (kill of the previous cycle) or in ``kill_now_mask`` (kill of this cycle).

Fence
-----

``s_fence_ready`` is the AND of the units' ``idle`` outputs. ``xlat``'s idle includes no TLB request outstanding, also for dropped items, so no reply can fill the page cache after the fence. ``fence_fire`` empties the page cache.
