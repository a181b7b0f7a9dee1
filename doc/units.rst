Unit interfaces
===============

This chapter fixes what passes between the units inside ``ojv_lsu``. The top level ``rtl/ojv_lsu.v`` is the wiring of record: every signal named here is a port of the units it connects, with the same name. Field encodings and the op record layout are in ``rtl/ojv_defs.vh``.

Handshakes named ``*_valid`` / ``*_ready`` transfer in a cycle where both are high; a valid, once raised, stays high with stable payload until it transfers, unless a kill removes the item. Signals named ``*_valid`` without a ready are single-cycle events that the receiver must take.

Kill broadcast
--------------

``disp`` turns ``s_kill_valid``/``s_kill_tag`` in cycle N into ``kill_valid`` and ``kill_mask`` (one bit per tag) in cycle N+1, registered. ``kill_mask`` holds every held, uncommitted tag accepted at or after the killed one, plus a tag accepted in cycle N itself. That tag counts as held, so a kill that names it removes that op alone. ``disp`` also gives the arbiter that set in cycle N itself, unregistered, as ``kill_now``. In cycle N+1 ``ord`` drives ``kill_ent``, combinationally, with one bit per op-table entry that is killed: the entry is valid, not committed, and its tag is in ``kill_mask``.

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
   * - ``PGRES``
     - page-list entries a list store reserves (see List stores), 0 for other ops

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

``chk_req_*`` carries one page check: entry, page number (0 or 1), virtual page and whether it is a store check. ``chk_rsp_*`` answers in request order with the status (``OJV_TLB_OK``, page fault or access fault; miss-retry is resolved inside ``xlat``) and the physical page. Checks of a killed entry are answered not at all. Inside ``xlat`` a miss waits on an outstanding TLB request only when the page and the permission are the same, because a store reply says nothing about a load's fault and the other way round. A credit comes back in the cycle after its reply, so the TLB request depends on flops only and ``s_tlb_valid`` has no path to ``m_tlb_valid``. With four credits this still sends one request per cycle when the TLB replies within three cycles. ``ord`` uses checks for contiguous stores (store permission) and for the range pre-check of contiguous loads that meet an older store (load permission). Both use the answers again in their own pass instead of a new translation.

For a contiguous store, the trap element is the lowest of: ``cap_lo`` when page 0 faults and ``cap_lo`` lies on page 0 (below ``split``, or equal to it when the element at ``split`` straddles both pages), and ``cap_hi`` when page 1 faults. A page with no active element never traps. ``ord`` computes ``cap_lo``/``cap_hi`` itself for unmasked stores: the first element at or above ``VSTART``, and the first at or above ``split``, both below ``EVL``.

``ord`` is three modules. ``ojv_ord`` holds the entries (valid and committed bits, the age matrix, the op record), the pass state, the candidates and the next-pass register. ``ojv_ord_range`` holds each entry's page range, its page checks and their answers, the check request register, the overlap stage and the load holds, and binds a contiguous store's page fault to ``cap_lo`` or ``cap_hi``. ``ojv_ord_cpl`` decides each store's trap and holds the store completion register. The per-entry fields cross between them as flat buses, one field per entry. The split moved every register unchanged into its new module, and eqy proves the split ``ojv_ord`` equivalent to the unsplit one (``formal/eqy/ojv_ord_split.eqy``, Formal proofs, Equivalence of the module splits).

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
     - the physical page is given and the line is not translated: every contiguous store item, and a load line on a page with a check answer (list store items leave it clear, see List stores)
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
   * - ``lq_eew``
     - ``EEW`` of a contiguous load line (log2 bytes), 0 on every other item; ``wb`` needs it to find the element of a bad byte
   * - ``lq_check``
     - the item belongs to the check pass of a list store (set on every item of the pass, end item included)

For a contiguous op, line j of the walk has virtual address ``(start & ~63) + 64j``; the byte at line offset k is op byte ``d = line_address + k - BASE`` and belongs to element ``d >> EEW``, register ``VD + (d >> 6)``, register byte ``d mod 64``. ``lq_reg = VD + ((line_address - (BASE & ~63)) >> 6)``.

Fields that an item's kind does not use are don't-care: ``lq_ppn`` on load items without ``lq_pre``, ``lq_rel`` on load items, ``lq_reg`` on store items, and everything but ``lq_kind``, ``lq_last``, ``lq_ent``, ``lq_tag``, ``lq_fof`` and ``lq_check`` on end items.

Every pass ends with exactly one item that has ``lq_last`` set; it is a line item, or an end item when the last line had no active byte or the pass was cut short. A load pass that gets ``abort_valid`` with its tag from ``xlat`` stops generating and emits its end item unless it already has. ``abort_*`` applies only to load and check passes.

Element-list lines
------------------

Strided, indexed and segment ops (every op with ``MOP`` other than unit-stride, and unit-stride ops with ``NF`` above 0 other than whole-register ops) are *list ops*. Their lines are built by the AGU's element engine and carry a piece list instead of ``lq_rot``/``lq_reg`` placement. Unit-stride ops with ``NF`` = 0, whole-register and mask ops stay with the contiguous engine and its fields, unchanged.

A field element is field ``f`` (0 to ``NF``) of segment ``i``. Its virtual address is

- unit-stride segment: ``BASE + (i x (NF + 1) + f) << EEW``;
- strided: ``BASE + i x STRIDE + (f << EEW)``, with ``STRIDE`` taken as a signed 64-bit value (zero and negative strides are legal);
- indexed: ``BASE + zext(index[i]) + (f << EEW)``, where ``index[i]`` is element ``i`` of the index group (``IEEW`` bytes, at ``VS2`` + ((i << IEEW) >> 6), register byte (i << IEEW) mod 64), zero-extended to 64 bits; all adds wrap at 64 bits.

Its register bytes are ``EEW`` bytes in register ``VD + rel`` from byte ``rby``, where ``rel = (f << DEMUL) + ((i << EEW) >> 6)`` and ``rby = (i << EEW) mod 64``. A field element whose bytes cross a 64-byte line boundary is split into two *pieces*, one per line; every other field element is one piece. Field elements are walked in segment order and, within a segment, in field order; segments below ``VSTART``, at or above the pass limit (``EVL`` for loads and check passes, ``nxt_limit`` for perform passes) and masked-off segments (``VM`` = 0 and mask bit ``i`` clear) have no pieces.

A piece is ``OJV_PC_W`` bits (``rtl/ojv_defs.vh``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``VALID``
     - the piece is used; unused pieces are all zero
   * - ``OFF``
     - line byte of the piece's first byte
   * - ``LEN``
     - piece length in bytes minus one (1 to 8 bytes, never past the line end)
   * - ``REL``
     - register within the op's data group (0 to 7)
   * - ``RBY``
     - register byte of the piece's first byte
   * - ``ELEM``
     - segment index ``i``

A list line item has ``lq_list`` set and up to ``OJV_PIECES`` = 8 pieces in ``lq_pieces``, valid pieces first, in walk order (ascending ``ELEM``, then field order). Several pieces may share bytes of the line (two indices that hit one address); a store applies them in piece order, so the later piece, which is the higher element, wins. ``lq_bmask`` is the OR of the pieces' byte ranges, ``lq_elem`` the ``ELEM`` of the first piece, ``lq_reg`` the group base ``VD`` (``lq_rel`` and ``lq_rot`` are don't-care). ``lq_ord`` is set on every line item of an ordered indexed op.

Coalescing forms line items from the piece stream. For strided, segment and ordered indexed ops, consecutive pieces that fall in the same line join one item (a run) until it holds 8 pieces. For unordered indexed ops the coalescer also merges across a window of 8 consecutive segment indices (``i >> 3`` equal) with up to four open lines: a piece joins the open line with the same address, opens a new one while fewer than four are open, and otherwise closes the oldest open line first. All open lines are closed at the end of a window and at the end of the pass. Items leave in the order in which their lines were opened, which is the order of their lowest element, so the first translation fault of a pass is still its lowest faulting element.

Ordered indexed lines are issued one at a time: ``rtrk`` holds the AR of an ``ld_ord`` line until every earlier ``ld_ord`` read has had its R beat, and ``st`` holds the AW of an ``sl_ord`` line until every earlier ``sl_ord`` write has had its B response. Together with the in-order line stream this issues each line of an ordered op only after the previous line's response.

The load path carries the piece list unchanged: ``xlat`` passes ``lq_list``, ``lq_ord`` and ``lq_pieces`` to ``rtrk`` as ``ld_list``, ``ld_ord``, ``ld_pieces``; ``rtrk`` stores ``ld_list`` and ``ld_pieces`` in the read descriptor and gives them to ``wb`` as ``rb_rd_list``, ``rb_rd_pieces``. ``wb`` writes piece bytes ``OFF`` .. ``OFF + LEN`` of the line to register ``rb_rd_reg + REL`` from byte ``RBY``, one VRF write per register, taking up to four pieces per cycle; a line counts off when its last piece is written. A read error binds to ``rb_rd_elem``, the lowest element of the line.

List loads are *wide* in ``ord``: they are held until every older store has left the op table. The contiguous range logic and the page pre-check apply only to contiguous loads.

Agnostic fills of list loads are produced by the element engine in the same form as the contiguous engine's: one fill per data register with agnostic bytes, where register ``VD + r`` holds field ``r >> DEMUL`` for segments ``((r mod 2^DEMUL) x 64) >> EEW`` onward, and bytes past ``EVL`` (tail, ``VTA``) or of masked-off segments (``VMA``) are agnostic.

Inside the AGU, the element engine (``ojv_agu_elem``) hands pieces to the coalescer (``ojv_agu_coal``) on a *piece stream*, one beat per cycle with ``ps_valid``/``ps_ready``. A beat carries the pass header (``ps_ent``, ``ps_tag``, ``ps_kind`` = ``OJV_ITEM_LOAD`` or ``OJV_ITEM_STORE``, ``ps_fof``, ``ps_ord``, ``ps_window`` for unordered indexed coalescing, ``ps_reg`` = ``VD``, ``ps_check`` for the check pass of a list store) and up to four pieces in walk order, each with its valid bit in ``ps_pvalid``, its line address (virtual address bits 63 to 6) in ``ps_line`` and its fields in ``ps_piece``. ``ps_last`` marks the pass's last beat, which may carry no piece. The engine sends ``ps_last`` only after every fill of the pass has been accepted by ``wb``. The coalescer turns a pass's beats into line items and sends exactly one item with ``lq_last`` per pass: its last line, or an end item when no line is left. Both stop at once for a killed entry or tag. After an ``abort`` from ``xlat`` the engine stops walking and sends a ``ps_last`` beat with no piece; the coalescer may drop the pass's open lines, because each of them holds only elements above the faulting one.

The AGU top runs one pass at a time. A pass is taken by the contiguous engine or the element engine according to its op, and it is not started while the other engine still has items of an earlier pass to send, so the items of one pass stay consecutive on the line stream. This routing sits in ``ojv_agu_link``, together with the check bit of each entry, the port-A slot shared by the element engine and the restore, and the muxes that merge the two engines' line streams, image reads, image errors and fills onto the AGU's ports. ``ojv_agu`` itself only connects the link, the two engines, the coalescer, the fill generator, the restore (``ojv_agu_elem_rest``) and the port-A arbiter (``ojv_agu_porta``).

The contiguous engine is three modules. ``ojv_agu_contig`` takes the pass, computes its byte bounds in stages 1 and 2 and defines the layout of the op info that travels with it down the pipeline. ``ojv_agu_contig_image`` holds the elastic stages 3 to 6, which land the mask, build the active and fill images, shift the active image into line order and find the first active byte and lowest element of every line. It reads the op info at offsets that ``ojv_agu_contig`` passes as parameters, so the layout is written down once. ``ojv_agu_walk`` is the walker. The split moved no register and changed no stage, and eqy proves it equivalent to the unsplit module with its walker (``dv/eqy/agu_contig.eqy``, Formal proofs, Equivalence of the module splits). The agu unit testbench passes unchanged (13,159 checks).

Element engine
~~~~~~~~~~~~~~

The element engine (``ojv_agu_elem``) takes a pass into one of three setup entries as soon as one is free, so it runs up to three passes ahead of its walker. An entry reads the mask register (``VMASK``, loads with ``VM`` = 0) and then the index register that holds element ``VSTART`` (indexed loads) through port A, one read per cycle for the whole engine. The walker's own reads of the later index registers go first, then the entries, oldest first. On the port-A arbiter the contiguous engine goes before the element engine, and the AGU side alternates with ``st`` when both ask. An entry is loaded into the walker when its reads have landed and the fill generator has taken the op. With the reads this far ahead, short gathers (``vluxei64`` at LMUL 1, eight elements) start every two cycles.

Every read lands two cycles after its grant, and the landing finds its entry, or the walker's pass, by a 3-bit ID that the pass gets when it is taken. The stride preparation of the cycle after the take finds its entry the same way. An entry can wait in setup for thousands of cycles, for example behind an ordered scatter whose writes go out one at a time, while younger passes are taken and killed behind it. So a new pass takes the lowest ID that no setup entry, read in flight, stride preparation or walker pass holds, not the next one in turn. At most six are held when a pass is taken (two entries, two reads, one preparation and the walker), so one of the eight is always free.

The walker sends one group of four lanes per cycle to the address pipe. How the lanes map to field elements depends on ``NF``:

.. list-table::
   :header-rows: 1

   * - Fields
     - Lanes per group
     - Cycles per segment
   * - 1
     - four segments, field 0
     - 1/4
   * - 2
     - two segments, fields 0 and 1
     - 1/2
   * - 3 or 4
     - one segment, fields 0 to ``NF``
     - 1
   * - 5 to 8
     - one segment, fields 0 to 3, then 4 to ``NF``
     - 2

Groups start at a multiple of their segment count, so the first group of a pass with ``VSTART`` above 0 can have empty lanes below ``VSTART``. Lanes at or above the limit, masked off or past ``NF`` are empty too, and a group with no active lane and not the last of its pass is not sent. A strided pass keeps a running address and adds 1 to 3 times ``STRIDE`` per lane (the triple is added once when the pass is taken). When it resumes from ``VSTART`` above 0, the walker first multiplies the aligned ``VSTART`` by ``STRIDE`` one bit per cycle, ten cycles in all, before its first group. Unit-stride segment passes walk as strided passes with a stride of ``(NF + 1) << EEW``. An indexed pass adds each zero-extended index to ``BASE``.

The address pipe has three stages (the lane operand add, the field offset add, and the line cut) and a beat register. A group without a split element leaves as one beat with lane k in piece k. A group with a split element leaves as two beats: lanes 0 and 1 with their second pieces (``{lane 0, lane 0 second piece, lane 1, lane 1 second piece}``), then lanes 2 and 3. So a beat can have gaps in ``ps_pvalid``; an unused piece and its ``ps_line`` field are all zero. A beat other than the pass's last always has a piece.

The fill generator is offered an op as soon as the entry's mask has landed. It scans one op at a time but can take the next op while the previous op's last fill still waits for ``wb``, so the beat with ``ps_last`` waits while the generator is busy and its latest op is this pass, and while a fill with this pass's tag sits at the generator's output. ``ri_valid`` for an indexed load is sent in the cycle after the op enters the walker.

The engine is three modules, and ``ojv_agu_elem`` only connects them. ``ojv_agu_elem_setup`` holds the setup entries with their stride triples, offers entry 0 to the fill generator and loads it into the walker. It also issues every port-A and image read of the engine, the walker's ahead of the entries', and keeps the two-stage grant pipe that steers each landing to its entry or to one of the walker's four index buffers. ``ojv_agu_elem_walk`` holds the walker with its lane slots, the poison check and report of image granules, and the destination info of indexed loads. ``ojv_agu_elem_pipe`` is the address pipe.

Coalescer
~~~~~~~~~

The coalescer (``ojv_agu_coal``) keeps a ring of eight line slots. A piece whose line matches an open slot is appended to that slot in place, and any other piece opens the slot at the tail of the ring. Closed slots wait at the head for the output register, which sends one item per cycle. We place a beat in one cycle as long as it needs at most one new slot, and a beat whose pieces open two new lines takes two cycles. An 8-element window that falls in two lines therefore takes at most three cycles (2.67 elements per cycle), and random indices go at one piece per cycle, which is also the output rate.

Open lines close lazily: at the first piece of the next window, when a new line needs the place of the oldest one, or at the end of the pass. This gives the same items as closing them at the end of the window. In an unordered window, a piece whose line already holds 8 pieces closes that line and every line opened before it, then opens a new line, so items still leave in the order their lines were opened. In a run, a full line simply closes. The newest line of a pass stays open until the ``ps_last`` beat has been placed and then takes ``lq_last``; a pass that placed no piece ends with an end item.

A kill drops the killed slots, the held beats and the output item in the kill cycle, and a killed slot leaves the ring as a one-cycle bubble. The coalescer does not take ``abort``: the engine's empty ``ps_last`` beat closes the open lines, and ``xlat`` drops those whose elements all lie above the fault. ``busy`` is high while the coalescer holds a beat, a slot or an item. Each item carries its pass's ``ps_check`` as ``lq_check``, because the items of a check pass can still be in the ring when the next pass starts. ``lq_pre``, ``lq_ppn``, ``lq_rel`` and ``lq_rot`` of list items are driven by ``ojv_agu_link``.

The fill generator (``ojv_agu_lfill``) takes the op record and the mask register of a load pass and sends the pass's agnostic fills in register order. It looks at one register per cycle and skips registers without an agnostic byte. A store, or a load with no agnostic policy in effect (``VTA`` clear, and ``VMA`` clear or the op unmasked), is taken without a cycle of work. ``busy`` stays high until the last fill has been taken, so the engine can hold back ``ps_last`` on it. A kill of the op's tag drops the op and its pending fill.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``lf_valid``, ``lf_ready``
     - a load pass's op for the fill generator
   * - ``lf_rec``, ``lf_mask``
     - its op record and the value of its mask register (``VMASK``), read by the engine; held by the generator after the handshake
   * - ``busy`` (both modules)
     - a beat, slot, item, op or fill is still held

List stores
-----------

A list store is admitted with its data slots (``NREGS``), its operand images (``NIMG`` = index registers plus one if masked; the index group has ``2^IEMUL`` registers) and ``PGRES`` entries of the page list, ``NREGS << (7 - EEW)`` (twice the field elements that the data group can hold, so at most 1,024), which ``disp`` puts into the op record. A store's check pass writes at most one entry per piece, and a field element has at most two pieces, so the reservation always suffices. ``st`` captures the data group through port B and the mask and index registers through port A as for other stores.

*Check pass.* When capture has ended, ``ord`` names a check pass (``OJV_PASS_CHECK``). The element engine walks the store from its images (``img_rd_*``: the mask at image 0 when masked, then ``VS2`` onward) and sends the same line items as its perform pass would, with ``lq_check`` set and no data. ``xlat`` translates each with store permission and sends nothing to ``st``. It writes the physical page of the pass's first item, and of every later item whose virtual page differs from the previous item's, to the next page-list entry of the store. The first fault binds to the faulting item's ``lq_elem``; ``xlat`` then drops the pass's later items and raises ``abort``. At the pass's last item ``xlat`` reports ``pchk_valid`` with ``pchk_ent``, ``pchk_fault``, ``pchk_elem`` and ``pchk_cause`` (15 or 7) to ``ord``, which completes the store when capture and check have both ended. List stores are wide in ``ord``.

*Perform pass.* After commit, ``ord`` names the perform pass with ``nxt_limit`` the trap element (else ``EVL``). The engine walks the images again and sends line items without ``lq_check``. Its line items are a prefix of the check pass's items in the same order, because items leave the coalescer in order of their lowest element and the limit removes only elements at and above the fault. ``xlat`` takes each item's physical page from the page list without translating, advancing to the next entry whenever the virtual page changes, exactly as the check pass wrote them. The page list is a circular RAM of 1,024 entries; reservations are made in admission order, freed in the same order when the perform pass's last item leaves ``xlat``, and a kill returns the reservations of the killed stores, which are always the youngest.

*Page list.* The list lives in ``xlat`` (``ojv_xlat_plist``) as a 1,024 x PPN RAM behind ``ojv_ram_1r1w``, with a head, a tail and a fill level. ``ord`` admits a list store only when ``pg_free >= PGRES`` (and the store's slots and images are free), and in the accepting cycle raises ``pg_alloc_valid`` with ``pg_alloc_ent`` and ``pg_alloc_count`` = ``PGRES``. ``xlat`` then records the reservation (entry, count) in a FIFO of eight records and keeps the store's base entry by op-table entry. ``pg_free`` is combinational from registers, so an allocation shows in the next cycle. A reservation is released in the cycle the perform pass's last item (line or end item) leaves ``xlat`` to ``st``, when its entry matches the oldest record. In the kill cycle every record whose entry is in ``kill_ent`` is dropped and the tail goes back to the base of the oldest of them. This is correct only because killed stores are always the youngest reservations: committed stores are never killed, and reservations are made in admission order.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``pg_free``
     - xlat to ord
     - free page-list entries (0 to 1,024)
   * - ``pg_alloc_valid``, ``pg_alloc_ent``, ``pg_alloc_count``
     - ord to xlat
     - reservation of ``PGRES`` entries for the list store accepted in this cycle
   * - ``pchk_valid``
     - xlat to ord
     - single-cycle event: the check pass of entry ``pchk_ent`` has ended
   * - ``pchk_fault``, ``pchk_elem``, ``pchk_cause``
     - xlat to ord
     - the pass found a fault at element ``pchk_elem`` with cause 15 (page fault) or 7 (access fault); both are zero without a fault

Check items are translated in the line queue like load lines and release in order. At release, a check line without a fault writes its physical page to the store's base entry when it is the first page of the pass, and to the next entry when its virtual page differs from that of the last page written. Pages are written one per cycle at most, so the RAM needs a single write port. ``pchk_valid`` is raised combinationally in the cycle the pass's last item is released (or dropped after a fault), and ``ord`` registers the result. A check item of a killed entry is dropped wherever it is held, like a load line of a killed tag. The element engine and its address pipe do not act on ``abort`` for store passes, so a check pass that faulted still walks to its end, and ``xlat`` drops its items.

Perform items read the page list when ``xlat`` accepts them, so the RAM's read latency is hidden by the input register. The first line item of a perform pass reads the store's base entry, and each later line item reads the same entry again or, when its virtual page changed, the next one. The item is then queued as already translated and asks the TLB nothing. Take a store whose check pass met pages 0x10, 0x10, 0x20, 0x10 and 0x30 in that order: it writes four entries (frames of 0x10, 0x20, 0x10, 0x30), and its perform pass reads them back in the same order.

The element engine takes check and perform passes of list stores like load passes. It reads the store's mask and index registers from ``st`` with ``img_rd_*`` instead of port A (image 0 is the mask when the store is masked, the index registers follow). An image read is never refused and its data lands two cycles later, exactly as a port-A grant, so the setup entries and the walker's index buffers work unchanged. The AGU top (``ojv_agu_link``) keeps one check bit per op-table entry, set when it takes a check pass and cleared when it takes any other pass of that entry, and gives it to the coalescer as ``ps_check``. This is safe because a store's perform pass is named only after its check result, so an entry never has two passes in the AGU at once.

In ``ord`` a list store is wide. Its check pass becomes a candidate once capture has ended and is named with ``nxt_pass`` = ``OJV_PASS_CHECK`` and ``nxt_limit`` = ``EVL``, in age order with the load passes. The AGU's ``pass_done`` of a check pass changes nothing in ``ord``. The store completes when both ``cap_done`` and ``pchk`` have arrived, with a trap at ``pchk_elem`` when ``pchk_fault`` is set. Its perform pass is named after commit with ``nxt_limit`` set to the trap element, else ``EVL``, and the store leaves at ``st_done`` like any other store.

*Assembly.* ``st`` builds each list line from its pieces: piece bytes come from data slot ``REL`` of the store at register bytes ``RBY`` onward and go to line bytes ``OFF`` onward, in piece order so that a later piece overwrites an earlier one on a common byte, and ``sl_bmask`` gives ``WSTRB``. A line that needs several slots reads them one per cycle: it takes one cycle per distinct ``REL`` among its valid pieces, read in ascending ``REL`` order, and an end item takes one cycle. With room in the line queue, a line whose eight pieces come from four registers therefore holds ``sl_ready`` low for the three cycles after it is accepted. A list store frees its slots and images when its perform pass ends, or when it is killed.

Destination restore of indexed loads
------------------------------------

At the start of every indexed load pass the AGU sends ``ri_valid`` with ``ri_tag``, ``ri_vd``, ``ri_vdold``, ``ri_eew``, ``ri_demul``, ``ri_nregs``; ``wb`` keeps them per tag. When such a load is about to complete with a trap at element ``e`` (not a fault-only-first trim), ``wb`` first raises ``rs_req_valid`` with ``rs_req_tag``, ``rs_req_elem``, ``rs_req_vd``, ``rs_req_vdold``, ``rs_req_eew``, ``rs_req_demul``, ``rs_req_nregs`` and waits for ``rs_req_ready``. The AGU takes the request between passes (before naming a new pass), reads ``VDOLD + r`` for ``r`` = 0 to ``NREGS - 1`` through port A and sends exactly ``NREGS`` restore fills, ``fl_restore`` set, with ``fl_data`` the register read and ``fl_bmask`` the bytes of field elements at and above ``e`` in register ``VD + r`` (bytes from ``(e << EEW) - ((r mod 2^DEMUL) x 64)`` onward, clipped to 0 and 64, possibly none). ``wb`` writes each restore fill and completes the load with its trap after the last one. A kill of the tag drops the request, the remaining restore fills and the completion. The AGU takes no new pass while ``rs_req_valid`` is high or a restore runs, and it raises ``rs_req_ready`` only when both engines, the coalescer and the fill generator hold nothing. It then reads one old register at a time: a read is issued once the previous restore fill has been taken, so the first fill comes three cycles after ``rs_req_ready`` at the earliest. Restore fills have the lowest priority on the fill port.

In ``wb`` the fields sit in ``ojv_wb_rest`` with a flag per tag. The flag is cleared when the tag's completion is taken and when the tag is killed, and an ``ri_valid`` in the cycle of a kill of its tag is ignored, so a tag reused after a kill starts clean. The restore decision is made when the tag reaches the head of ``wb``'s completion queues: a trap (not a fault-only-first trim) of a flagged tag moves the tag into the single restore slot instead of the completion output register. ``rs_req_valid`` rises in the next cycle, is registered and stays high with stable fields until ``rs_req_ready``. It is low in any cycle in which ``kill_mask`` holds its tag. While the slot is busy, a second tag that needs a restore waits at the head and the completions behind it wait too.

Restore fills are matched against the slot: a fill with ``fl_restore`` set is written and counted only when its tag is the slot's, the request has been taken in an earlier cycle and fewer than ``NREGS`` fills have been counted. Any other restore fill is dropped. A restore fill with an empty ``fl_bmask`` counts but makes no VRF write. In the cycle after the last fill is accepted, the trap enters the completion output register, ahead of any completion at the queue head, so ``cpl_valid`` comes two cycles after the last fill and one cycle after its VRF write. A kill of the slot's tag empties the slot, drops the request in its cycle and makes later restore fills of the tag drop.

Fills (agu to wb)
-----------------

``fl_valid``/``fl_ready``, ``fl_tag``, ``fl_reg``, ``fl_bmask``, ``fl_restore``, ``fl_data``: write ``fl_data`` into the bytes ``fl_bmask`` of register ``fl_reg``. ``fl_data`` is all ones for an agnostic fill; a restore fill (``fl_restore`` set) carries the old register value and is counted by the restore, not by the line count. The AGU emits one fill per destination register that has agnostic bytes (masked-off with ``VMA`` or tail with ``VTA``). It emits the pass's last line-stream item only after every fill of the pass has been accepted, so ``wb`` counts a fill before it can see the pass end.

xlat outputs
------------

``xlat`` releases items in the order it received them. A load line leaves as ``ld_*`` to ``rtrk`` (``ld_line`` is the physical line address, ``PA >> 6``) and, in the same cycle, ``wbe_issue_valid``/``wbe_issue_tag`` tells ``wb`` to expect one more line of that tag. A load line with ``lq_pre`` skips the page cache and the TLB and leaves on ``lq_ppn``, or, when its ``lq_status`` is a fault, is treated exactly as a line whose translation faulted. The item with ``lq_last`` of a load pass produces ``wbe_end_valid`` with ``wbe_end_fof`` and, when a line of the pass faulted in either way, ``wbe_end_err``, ``wbe_end_elem`` and ``wbe_end_cause`` (13 or 5). After a fault ``xlat`` drops the pass's later lines, raises ``abort_valid``/``abort_tag`` once, and still delivers the end event. Store lines and store end items leave as ``sl_*`` to ``st``; ``sl_end`` marks the pass's last item, and an end item has ``sl_bmask`` zero. A store check fault binds as described above; a perform-pass line never faults because it carries its page.

Inside ``xlat``, ``ojv_xlat`` keeps the lookup: the line input register with the fields the lookup needs, the arbitration between the line and check ports, the page cache (``ojv_xlat_pcache``), the miss table (``ojv_xlat_miss``), the page-list read of perform-pass lines and the page list (``ojv_xlat_plist``). ``ojv_xlat_check`` is the check port, with its input register and the in-order check queue that answers ``chk_rsp_*``. ``ojv_xlat_rel`` is the line queue with its in-order release, the fault state of a pass and the page-list writer. It also registers, at acceptance, the item fields that only the queue needs (byte mask, element, placement and pieces), so every field of the line input register still sits in one register stage. Both queues keep their translation state in ``ojv_xlat_pend``. Every register and reset value is unchanged. eqy proves the split equivalent to the unsplit module (``dv/eqy/xlat.eqy``), and the earlier move of the queue state into ``ojv_xlat_pend`` equivalent to the code before it (``dv/eqy/xlat_pend.eqy``, both in Formal proofs, Equivalence of the module splits).

rtrk and wb
-----------

``rtrk`` allocates a read ID per load line, writes the descriptor and sends AR. The tag of each ID is a flop, so that a kill can reach every ID at once, and the rest of the descriptor is one 364-bit word per ID in the read descriptor RAM (``ojv_ram_1r1w``, 64 x 364, six 64-bit tiles of the register-file macro in the synthesis build):

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use in ``wb``
   * - ``list``
     - 1
     - the line is an element-list line
   * - ``pieces``
     - 232
     - piece list of a list line, zero on a contiguous line
   * - ``bmask``
     - 64
     - active line bytes (contiguous placement)
   * - ``elem``
     - 10
     - lowest element of the line, where a read error binds
   * - ``reg``
     - 7
     - ``lq_reg``: the destination register of a contiguous line, the group base ``VD`` of a list line
   * - ``rot``
     - 6
     - rotation of a contiguous line, unused on a list line
   * - ``eew``
     - 2
     - ``ld_eew``: element size of a contiguous line, for the element of a bad byte
   * - ``line``
     - 42
     - physical line address, for the error log

``ld_ord`` is not stored in the RAM. Each ID has an ordered flag instead, set when an ``ld_ord`` line is given the ID and cleared when the ID's R beat arrives, whether or not the ID is discarded. An ``ld_ord`` line at the head of ``rtrk``'s input buffer gets no ID while any flag is set, and the lines behind it wait too, since AR issue is in order. The ordered AR therefore leaves two cycles after the previous ordered beat at the earliest: the flag clears at the beat, the line takes its ID in the next cycle, and the AR register is valid in the one after. ``rid_discard`` is set for every allocated ID whose tag is killed, including one whose AR still waits for ARREADY. Each R beat is written to the reassembly buffer slot of its ID and the ID is queued on ``rb_valid``/``rb_id``/``rb_resp``. ``wb`` pops an ID, reads the slot and descriptor with ``rb_rd_en``/``rb_rd_id`` (data on ``rb_rd_*`` one cycle later), and returns the ID with ``rid_free_valid``/``rid_free_id`` once it no longer needs the slot. An ID is never reissued before it is returned.

A list line is read like any other and moves into ``wb``'s second stage unrotated, with its pieces; its ID goes back to the free list as it moves. It stays there while ``ojv_wb_list`` places its pieces in groups of four (pieces 0 to 3, then 4 to 7). In each cycle that the line has the write slot, the first unwritten piece of the group names the register (``rb_rd_reg + REL``) and every unwritten piece of the group with the same ``REL`` goes into that one write, each piece's bytes rotated from line byte ``OFF`` to register byte ``RBY``. A group therefore takes one cycle per register it touches. For example, a ``vluxei64`` line with four elements of one register is one write, and a segment line whose four pieces alternate between two fields is two. The line counts off with its last write. Fills keep their priority over lines, and a list line leaves the carry register alone, so a contiguous op's carry survives a list line of another op in between. A discarded or killed list line leaves the stage without a write, as a contiguous line does, and a list line with a read error writes nothing and binds the error to ``rb_rd_elem``.

``wb`` keeps per-tag state: lines expected (``wbe_issue`` and accepted fills add one, consumed lines and written fills subtract one), pass ended, lowest error element and cause. A consumed line whose ID is discarded changes nothing. A load completes when its pass has ended, its count is zero and none of its data waits in the carry register. A fault-only-first load with an error at e > 0 completes as done with ``vl`` = e. Killed tags lose their state in the kill cycle. When a translation fault and a read error bind to the same element (an element split across two lines), the translation fault's cause is kept, so the result does not depend on when the beat returns. An R beat whose ID is not allocated is dropped.

``wb`` is three modules. ``ojv_wb`` pops the IDs, reads the slot and the descriptor and holds the decode stage D with its error report. ``ojv_wb_place`` holds the rotation into S2, the write slot, the carry register and the VRF write register, with ``ojv_wb_list`` below it. ``ojv_wb_cpl`` holds the per-tag state, the two completion queues, the output register and the restore slot (``ojv_wb_rest``). The write slot tells ``ojv_wb_cpl`` which line it counted off, with its error, and which tag it touched, and ``ojv_wb_cpl`` answers whether the carry's tag has nothing else due. The split moved every register unchanged into its new module, and eqy proves the split ``ojv_wb`` equivalent to the unsplit one (``formal/eqy/ojv_wb_split.eqy``, Formal proofs, Equivalence of the module splits).

st
--

``st_alloc_*`` reserves ``NREGS`` data slots and ``NIMG`` images for entry ``st_alloc_ent`` in the cycle ``ord`` accepts the store. ``st_alloc_split`` follows one cycle later from a register of ``ord``, so that ``ord`` has no path from its op input to this output, and ``st`` stores it for the entry it reserved in the cycle before. The split is read only when the mask image returns, four cycles after the reservation at the earliest. ``st`` then captures the data group through port B, and the index and mask registers through port A (``pa_st_req_*``, data on ``s_vrfa_data`` in the cycle ``pa_st_rsp_valid`` is high). The mask image is image 0 of the store when it is masked; the index registers ``VS2``, ``VS2 + 1`` and so on follow in order, so an unmasked indexed store starts with ``VS2`` at image 0. ``cap_done_valid``/``cap_done_ent`` report that capture has ended, with ``cap_lo`` (first active element at or above ``VSTART``) and ``cap_hi`` (first active element at or above ``st_alloc_split``), each with a valid bit cleared when there is none below ``EVL``. For unmasked stores these fields are not used.

``img_rd_valid``/``img_rd_ent``/``img_rd_idx`` read an image of a store for the AGU; ``img_rd_data`` follows exactly two cycles later, like a VRF port.

The capture side is three modules. ``ojv_st_cap`` keeps the reservation order of the stores, picks the next store whose capture has ended and drives ``cap_done_*``. ``ojv_st_cap_data`` captures the data group through port B, with the free-slot bitmap, the slot counts, the early release of contiguous stores and the slot map that the assembly reads. ``ojv_st_cap_img`` captures the mask and index registers through port A, with the image bitmap, counts and map, the queue of port-A responses and the mask search for ``cap_lo`` and ``cap_hi``. Every register and reset value is unchanged, and eqy proves the split equivalent to the unsplit module (``dv/eqy/st_cap.eqy``, Formal proofs, Equivalence of the module splits).

Store lines from ``xlat`` are assembled from the slots (``sl_rel`` and ``sl_rot`` give the source registers, as for loads) and sent with AW and W. The write tracker holds each write from AW until B and holds back a line that shares a strobed byte with a tracked write to the same physical line. A contiguous store reads each of its slots exactly once, in order, during its perform pass, so each slot is free again as soon as it has been read, and the store's whole slot reservation goes back to ``st_free_slots`` at its first read. The next store can then be admitted and captures into the slots as they come free; this overlap is what lets an LMUL-8 ``vse64`` stream keep 32 slots busy. It cannot deadlock, because the performing store is committed and its pass never waits for capture. ``st_done_valid``/``st_done_ent`` report that a store's perform pass has ended (its end item was assembled) and it has no write in flight; its slots and images are free then at the latest, and ``ord`` frees the entry. A killed (uncommitted) store frees its slots and images in the kill cycle. The registered ``st_free_slots`` and ``st_free_imgs`` show an allocation or a release one cycle later, which errs on the safe side.

Errors, SECDED and watchdogs
----------------------------

SECDED is done by two shared combinational modules for one 64-bit granule: ``ojv_secded_enc`` (``data`` to ``check``) and ``ojv_secded_dec`` (``data`` and ``check`` to ``data_out``, ``corrected``, ``uncorrectable``). The column table is in ``ojv_secded_cols.vh``. A 512-bit line uses eight of each, and its 64 check bits sit above the data in the same RAM word (granule g at bits ``VLEN + 8g`` to ``VLEN + 8g + 7``), so the reassembly buffer, the data slots and the operand images become 576 bits wide. Each user registers the decoder outputs in a stage of its own where the clock needs it.

*Reads.* ``rtrk`` encodes each R beat before it writes the slot. The encoder is five levels of XOR behind ``m_axi_rdata``, well inside the 70% of the cycle that the port leaves, so the beat is not registered first and the ID's lifetime does not grow. ``rb_rd_check`` comes with ``rb_rd_data``, and the descriptor gains the line's physical address (``rb_rd_line``) for the error log and the element size of a contiguous line (``rb_rd_eew``, carried from the contiguous walker as ``lq_eew`` and through ``xlat`` as ``ld_eew``). ``wb`` decodes a slot it reads for an OKAY beat that is not discarded. Corrected granules go to ``regs`` as a count per cycle (``ce_rb_count``, 0 to 8). An uncorrectable granule turns its eight bytes into bad bytes. The lowest active element of the line with a bad byte gets cause 19, which binds in the per-tag state like a read error, and the line is logged on ``wb``'s error report (cause 7, line, read ID).

In ``wb`` the decoders sit in the cycle the slot is read, and their outputs go into a stage of their own (D) between that cycle and the rotation stage S2. The ID still goes back to the free list when the line leaves the read cycle, so the extra stage adds a cycle to the completion but none to the ID's lifetime. Between D and S2 ``ojv_wb_dbe`` finds the trap element and the bytes that may still be written. On a contiguous line, line byte k belongs to element ``rb_rd_elem + ((64 + k - rot) >> EEW) - ((64 + k0 - rot) >> EEW)``, where k0 is the first active byte, so the lowest active bad byte gives the element with two shifts and no divide. On a list line it is the ``ELEM`` of the first piece that has a bad byte. We write only the bytes of elements below the trap element: a contiguous line keeps its active bytes below the trapping element's first byte in the line, and a list line drops every piece whose ``ELEM`` is at or above it. The line then counts off as usual, possibly without a write. For example, an unmasked, aligned ``vle32`` line whose granule 3 (bytes 24 to 31) is bad writes its first six elements and traps at its seventh, ``rb_rd_elem + 6``. The error report is raised one cycle after such a line enters S2 and only when the line is live there. A line of a killed op, or a discarded one, is not decoded and reports nothing. A granule that no active element uses is counted when it is corrected and ignored when it is bad.

*Read watchdog.* ``rtrk`` keeps a tick counter (``ojv_wdog_tick``) that fires every ``RD_WDOG / 4 + 1`` cycles (the integer quarter) and a 3-bit age per ID, cleared at the AR handshake and counted up at each tick until the beat arrives. A read is watched only when ``RD_WDOG`` was not zero at its AR handshake. An ID whose age has reached 4 times out at the next tick, which is at least L + 2 and at most L + L/4 + 5 cycles after the handshake. Its discard bit is set and a timeout entry is queued for ``wb`` in a cycle without a beat, one per cycle, lowest pending ID first, from a pending flag per ID. ``wb`` counts the timeout entry off like an error beat (cause 5 at ``rb_rd_elem``), reads no slot data and does not return the ID. The late beat is queued as usual and, being discarded, only returns the ID. A beat that arrives in the cycle of its timeout wins and no timeout is reported. The beat queue holds two entries per ID (128). A timed-out ID whose entry has left the queue no longer keeps ``rtrk``'s ``idle`` low, so a fence does not wait for a beat that may never come, and the ID goes back to the free list when the beat does come.

Each queue entry carries ``rb_timeout`` and ``rb_free``. A beat has ``rb_free`` set, and a timeout entry has ``rb_timeout`` set and ``rb_free`` clear. When a late beat arrives while its ID's timeout entry is still pending, the beat takes the entry's place with both bits set, so ``wb`` counts the error and returns the ID with one entry and the ID can never come back ahead of its timeout entry (design review S6). Because the discard bit is also set by a timeout, ``rtrk`` gives ``wb`` the kill part of it separately (``rid_killed``), and ``wb`` drops a timeout entry only when its ID was killed.

The ordered flag of a timed-out ID stays set until the late beat, so the next line of an ordered op is not issued before that beat. This follows the gather model (Protocol models, case G1, and design review row P7), where clearing the flag at the timeout let the next ordered line overtake a read that the slave still holds. A beat that never comes therefore holds back every later ordered load line, with or without the watchdog. The first of them waits at the head of ``rtrk``'s input buffer, and since ``xlat`` releases load, check and store items from one in-order queue, every later load and store line waits behind it.

A change of ``RD_WDOG`` between two non-zero values changes the tick at once, also for reads in flight, so such a read times out between the smaller limit and the bound of the larger one. Reads issued while ``RD_WDOG`` is 0 never time out, and a change to 0 stops the tick, so reads in flight then never time out either.

*Store arrays.* ``st`` encodes port B data into the data slots and port A data into the images as it captures them, so both RAMs are 576 bits wide (nine 64-bit tiles of the register-file macro each in the synthesis build). The assembly has a decode stage between the slot read and its merge and rotation, so a line leaves one cycle later than before and the line queue has five entries instead of four to keep one line per cycle. The stage corrects the word, counts its corrected granules on ``ce_sd_count`` in the next cycle, and turns each uncorrectable granule into eight bad bytes. The bad-byte vector follows the data through the carry register, the list merge (a byte takes the bad bit of the byte it is taken from) and the rotation. A line with a strobed bad byte enters the line queue with its strobes cleared, so the write tracker counts it off like an end item and sends no AW or W, and ``asm_err_*`` reports it one cycle later (cause 4, line, no ID). It still counts as assembled for the store, so the pass ends normally. Only strobed bytes decide, so a bad granule that a line does not strobe is counted and ignored.

Image reads look up the image in the request cycle and read the RAM at once. The decoder works in the next cycle and its result is registered, so ``img_rd_data`` and ``img_rd_bad`` (one bit per granule) come two cycles after ``img_rd_valid`` as before and leave ``st`` straight from flops. ``ce_oi_count`` counts the corrected granules of the read in the same cycle as the data.

*Images in the AGU.* The element engine and the contiguous walker keep the ``img_rd_bad`` bits of each image read beside its data: one bit per mask granule (granule g holds mask bits 64g to 64g + 63) and one per index granule (64-bit granule g of an index register holds its 64 / index-EEW indices). A segment is *poisoned* when its mask bit comes from a bad granule, whether or not it is active, or when it is active and its index comes from a bad granule. A bad index of a masked-off element is never used, so it poisons nothing. Every lane of a poisoned segment is dropped from its group like a masked-off lane, in check and perform passes alike. In a check pass the element therefore gets no page check and no page-list entry, which keeps the perform pass's items a prefix of the check pass's items.

In a check pass the walker reports the first poisoned segment it meets, which is the lowest at or above ``VSTART`` and below ``EVL`` because groups are walked in segment order. The report is registered, one cycle after the group, and comes once per pass. A store pass ignores ``abort``, so the walk always reaches every segment. ``poison_valid`` is dropped in the cycle its entry is killed.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``img_rd_bad``
     - st to agu
     - one bit per 64-bit granule of ``img_rd_data``, in the same cycle
   * - ``poison_valid``, ``poison_ent``, ``poison_elem``
     - agu to ord
     - single-cycle event: the check pass of entry ``poison_ent`` found its lowest poisoned element ``poison_elem``
   * - ``agu_err_valid``, ``agu_err_cause``, ``agu_err_line``, ``agu_err_id_valid``, ``agu_err_id``
     - agu to regs
     - error report of an image read, cause ``OJV_LOG_IMG_DBE`` (5), line 0, no ID

``ord`` keeps the poisoned element per entry and applies it when it decides the store's trap, a cycle after both capture and ``pchk`` have ended. A poison that arrives with the ``pchk`` of its pass therefore still counts, and in practice it arrives many cycles earlier, since ``pchk`` waits for the pass's last item to leave ``xlat``. The store traps at the lower of the poisoned element (cause 19) and the ``pchk`` fault element. A tie cannot happen, because a poisoned element sends no page check, but we let the poison win it. The perform pass then runs with ``nxt_limit`` at the trap element, as for any trapped store.

In a perform pass a poisoned element is not sent. Every image read whose ``img_rd_bad`` is not zero raises ``agu_err_valid`` one cycle after the data, whether or not an element uses the bad granule and whether or not the pass has been killed since the read. The check pass reports nothing on ``agu_err``, since its store traps instead. The contiguous walker reads the mask image of a masked unit-stride store at the take and clears the mask bits of every bad granule before it builds the active bytes, with the same error report. The two engines never read images in the same cycle, so their reports never meet.

Note that a store trapped on a poisoned mask granule reads its whole mask image again in its perform pass, so a permanent error there is also logged once at the perform pass. Index images above the trap element are not read again.

*Write watchdog.* The write tracker has its own instance of ``ojv_wdog_tick``, which fires every ``WR_WDOG / 4 + 1`` cycles, and a 3-bit age per entry that is cleared at the entry's AW handshake and counted up at each tick until its B. An entry whose age reaches 5 has timed out, after L + 2 to L + L/4 + 5 cycles. A B in the tick cycle wins and nothing times out. A timed-out entry sets a report flag. Several entries can time out in the same tick, so the tracker reports them one per cycle, lowest entry first, on ``wtrk_err_*`` (cause 3, line, entry as ID), and a B error of the same cycle goes first. A timed-out write counts as finished for its store in the cycle its report goes out, so ``st_done`` can follow before the late B, and from then on it no longer keeps ``st`` from being idle for the fence. The entry keeps its line and strobes, and so holds a later write with a common strobed byte of the same line, until its late B, which frees it and reports nothing, whatever its BRESP. An entry whose report is still pending is not given to a new line even after its late B, because the report reads the line from the entry. The ordered write hold looks at allocated entries, so an ordered write that timed out still holds the next ordered AW until its late B, as the protocol model requires. A change of ``WR_WDOG`` takes effect at the next tick for every write in flight, so a write issued before the change times out between the bounds of the old and the new limit. With ``WR_WDOG`` = 0 the counter stops and ages hold.

A BRESP of SLVERR or DECERR on a write that has not timed out is reported on ``wtrk_err_*`` in the cycle after the B, with cause 1 or 2, the line and the entry as ID.

*Error reports to regs.* Four sources each raise at most one report per cycle, without a ready: the write tracker and the assembly (both through ``st``), the AGU and ``wb``. A report carries ``*_err_valid``, ``*_err_cause`` (``OJV_LOG_*``), ``*_err_line`` (physical line address bits 47 to 6), ``*_err_id_valid`` and ``*_err_id``. ``regs`` appends every report of a cycle to the log in that source order and drops and counts those that do not fit. The corrected-error counts ``ce_rb_count``, ``ce_sd_count`` and ``ce_oi_count`` are added to their saturating counters in the next cycle.

Completion arbiter
------------------

Three sources (``disp``, ``ord``, ``wb``) offer completions with valid/ready. The arbiter takes one per cycle into an output register and drives ``m_cpl_*`` straight from it, with only ``rst_n`` gating ``m_cpl_valid``. Offers are filtered by ``kill_mask`` (kill of the previous cycle), which keeps ``s_kill_tag`` off the grant and the pops. An offer granted in the cycle of its kill is popped, and ``kill_now`` indexed by its tag keeps it out of the output register. A completion already in the register when its kill arrives is still presented in that cycle, and the core discards it.

Fence
-----

``s_fence_ready`` is the AND of the units' ``idle`` outputs. ``xlat``'s idle includes no TLB request outstanding, also for dropped items, so no reply can fill the page cache after the fence. ``fence_fire`` empties the page cache.
