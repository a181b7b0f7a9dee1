Test plan
=========

The block is tested at three levels. Bound checkers (``dv/chk/``) carry concurrent assertions on every handshake, queue and unit invariant and run in every simulation. The hardest units have testbenches of their own (``dv/unit/``). The top-level testbench (``dv/tb/``) drives ``ojv_lsu`` through models of the core, the VRF, the TLB, the AXI memory and the APB master, and checks every completion, every VRF write and the final memory against a transaction-level reference model written from the Interface specification. All runs use fixed seeds and start from random initial state.

``make test`` runs the unit testbenches and then every line of ``dv/tests/list.txt``. It then builds the top-level testbench a second time with the synthesis file list (``rtl/ojv_lsu_syn.f``) and the register-file macro models of ``syn/``, in its own build folder, and runs the lines of ``dv/tests/list_macros.txt`` on it (one seed of ``random``). A test named in ``dv/tests/known_issues.txt`` is reported but does not fail the run; when it starts to pass, the run fails until the list is updated. A test named in ``dv/tests/expected_failures.txt`` must stop on a checker error that contains the text given there; it passes only then, and ``make coverage`` leaves it out.

``make test`` then runs ``make cosim``, which replays three fault-free programs logged by QEMU on the top-level testbench as the tests ``cosim_unit``, ``cosim_strided`` and ``cosim_indexed`` (see Co-simulation with an instruction-set simulator). Their traces are built in ``build/cosim``, so they are not lines of ``dv/tests/list.txt``.

Last, ``make test`` runs ``make gate-rtl``. It builds ``dv/tb/ojv_tb_gate_test.sv``, the directed testbench that ``make netlist-test`` runs on the synthesized netlist, with the RTL of the synthesis file list and the register-file models in Icarus Verilog. It runs it twice: once as it is, where it must pass, and once with ``+corrupt``, where it must fail (see Synthesis, Netlist simulation). Running it on every commit keeps that testbench correct between the rare netlist runs.

Top-level checks
----------------

Every top-level test checks, whatever its stimulus:

- each completion's tag, trap, cause, vstart and vl against the reference model;
- each load's destination group at commit, byte by byte, with the freedom the specification gives above a trap element;
- that every byte of a live load's group is written at most once, that prestart bytes are never written, and that a killed load writes nothing from the cycle after its kill;
- AXI rules: single 64-byte beats, no read ID reused before its beat, no write before the store's commit, strobes only on bytes the model writes, no two writes in flight with a common strobed byte of one line;
- that every store byte reaches AXI once per element that writes it at most, in element order, and that the last write of a byte carries the highest element's value (a write may skip lower elements that one line merged, never the highest). Two elements, or two stores, can carry the same value for a byte, so the checker keeps every owed value that a write may stand for, never passes over the last value of a store, and counts the byte as done once its last owed value may have been written. A write that is missing or doubled next to an equal owed value cannot be seen on that byte, only on the other bytes of its line;
- that a byte of a load's group is written twice only by the restore of a trapping indexed load, and only at or above its trap element, where the group must then hold the ``s_disp_vdold`` values;
- the register contract of vector issue, asserted by the bound checker ``ojv_lsu_chk`` at the dispatch port: no op reads a register that a load in the LSU has yet to write, and no load writes a register that another op in the LSU has yet to read, that another load writes, or that an uncommitted load keeps as its old group;
- the final memory against the model after the test has drained;
- a cycle watchdog, so a hang is a failure. While ops are held or wait for dispatch, or a fence is requested, a run fails after 20,000 cycles without a completion, commit or kill. Every held ordered indexed op that has not completed adds one worst-case round trip per field element, because it sends one element at a time. A round trip is the memory model's largest read latency, largest write latency and longest held response, the TLB model's largest latency and 64 cycles.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives
   * - ``us_load``, ``us_store``, ``us_vstart``, ``us_misaligned``, ``us_elem_misaligned``
     - unit-stride ops over every EEW, LMUL 1/2 to 8 and fractional EMUL, masked and unmasked, both policies, vstart > 0, misaligned bases and elements
   * - ``us_page_cross``
     - ops crossing a page at every element size
   * - ``page_fault_second``, ``access_fault_second``, ``store_fault_readonly``
     - a fault on the second page binds to the lowest active element on it; an all-masked faulting page does not fault
   * - ``read_error``
     - SLVERR and DECERR on chosen read lines
   * - ``fof``
     - fault-only-first faulting on element 0, on the last element and in the middle
   * - ``whole_reg``, ``mask_ldst``
     - whole-register ops of 1, 2, 4 and 8 registers; ``vlm.v`` and ``vsm.v`` followed by ops masked by the loaded mask
   * - ``illegal``, ``noop``
     - every legality rule; ops with nothing to do
   * - ``store_load``, ``alias``
     - a store and a younger load of the same bytes, directly and through two virtual pages mapped to one frame
   * - ``ro_store``
     - a load fills the page cache for a read-only page, and a store to it must fault
   * - ``store_nothing``
     - stores trapped at their first element and all-masked stores, each followed by traffic to the same bytes
   * - ``kill_inflight``, ``kill_arready_low``, ``kill_last_beat``
     - kills with reads outstanding, with an AR waiting for ARREADY, and in the cycle of the killed op's last beat (and one cycle either side), each with the tag reused at once
   * - ``store_tag_reuse``
     - a committed store's tag reused by a younger load that is then killed; the store must still perform
   * - ``kill_meets_completion``
     - 200 rounds of a short load and a younger load killed at an offset swept across the older load's completion; the older load completes exactly once
   * - ``kill_at_accept``, ``kill_at_accept_illegal_noop``, ``kill_at_accept_last_entry``
     - an op is killed in the cycle it is accepted, by a kill that names its own tag, and a new op takes the tag in the next cycle. The removed ops are ``vle8.v`` and ``vse8.v`` with vl = 64, other unit-stride loads and stores, illegal ops and ops with vstart >= evl. In the first two tests half the rounds have one to three older ops held over the kill, which must complete and commit. In ``kill_at_accept_last_entry`` eight uncommitted stores fill the op table, and the test first counts from ``s_disp_ready`` how many ops the block takes in behind them. Each round then offers one op fewer, so the removed op takes the last free place. The new op must be accepted within 6 cycles of the kill and takes that place again, so the op offered behind it must wait. Removed ops use pages that no other op touches, and any TLB request, AR or AW to those pages fails the test, as do a VRF write to the freed group of a removed load and any completion of the tag other than the new op's one. After a removed store, four uncommitted LMUL-8 stores must get all 32 data slots, and every round ends with a fence.
   * - ``store_remap_before_perform``
     - a completed store's pages are remapped without a fence before its commit; the store writes the frames found by its check and the TLB is not asked again
   * - ``store_trap_partial_load``, ``store_trap_partial_load_alias``
     - a store that traps at element 1 after its line with element 0 was sent; a younger load of that line, directly or through an aliased page, issues no AR before that line's B
   * - ``load_remap_after_check``
     - a contiguous load is checked while two older stores wait for their B, one of them on its bytes through an alias page; younger loads push its pages out of the page cache and its pages are remapped, without a fence, onto the frame the other store wrote. The load must read the frames of its check, and no TLB request for its pages may follow the check. One-page and page-crossing loads at every EEW.
   * - ``load_fault_at_check_then_mapped``
     - as above with one older store, but the load's second page faults at its check and is mapped before the pass. The load must trap with a load page fault at the lowest active element on that page, or trim there when it is fault-only-first, masked and unmasked.
   * - ``fence_after_killed_miss``
     - a killed load's TLB request is still outstanding; the fence waits for its reply, and a page remapped after the fence is seen
   * - ``fence``
     - fence after traffic, and a page remapped after the fence
   * - ``bresp_error``, ``apb_regs``
     - BRESP errors in the error log with the interrupt; register reset values and access rules
   * - ``reg_reset_values``
     - every register of the map read once right after reset and compared with its documented reset value, with no ``pslverr``
   * - ``elog_fill``
     - eight BRESP errors from two stores fill the log twice over: four entries and two drops, a clear of the overflow bit (dropped count back to 0, ``irq`` follows the enables), a pop, one more entry and one more drop, then five pops that each name a failing line once with its cause, and a pop of the empty log that changes nothing
   * - ``elog_write_id``
     - as ``elog_fill``, and every entry must also carry its AXI write ID with ``ELOG_CAUSE`` [16] set
   * - ``random``, ``random_faults``, ``random_kills``, ``random_quick``
     - random mixes of every kind with backpressure, random TLB latency and misses, faults, read errors and kills, ten seeds each. Strided and indexed ops come from the share of odd encodings, with random strides and index registers, so most of them fault. In ``random_kills`` and ``random_quick``, two kills in fifteen name the op being offered, so that it is removed if it is accepted in the kill cycle. The other tests with random kills (``random_gather``, ``random_scatter``, ``random_ecc``, ``apb_during_traffic`` and the reset tests) kill held ops only, so their seeds replay the stimulus that found earlier faults. ``random_quick`` also runs seed 7279, a soak seed on which the store-item generation checker lost track of a contiguous pass whose 3-bit ID came round again while the walker still held it (Formal proofs, Store properties). While that op waits for ``s_disp_ready`` the kill names a tag that is not held and has no effect.
   * - ``reset_traffic``, ``reset_outputs``
     - reset in mid-traffic, then every port used in the first cycle after reset; outputs held low in reset
   * - ``perf_vle64_aligned``, ``perf_vle64_misaligned``, ``perf_vse64_aligned``, ``perf_vse64_misaligned``
     - the stream targets under a 60-cycle read latency, a 20-cycle write response, no backpressure and a 2-cycle TLB
   * - ``read_timeout``, ``late_fault_after_timeout``, ``timeout_then_late_fault``
     - a read held past the watchdog limit, alone and before a page fault on a later line. In ``timeout_then_late_fault`` the TLB holds its reply for the faulting page at least 80 cycles past the watchdog bound of the timed-out read, so the page fault of the higher element arrives after the timeout. The load must report the access fault of the lower element (or trim there when it is fault-only-first). Unit-stride, fault-only-first, unordered and ordered gathers, with the late beat before and after the fault.
   * - ``perf_kill_64_reads``
     - eight LMUL-8 ``vle64`` loads with 64 reads outstanding under a 300-cycle read latency are killed; the cycles from ``s_kill_valid`` to the next accepted op are printed and must be 6 at most
   * - ``writes_32_in_flight``
     - 16 to 24 LMUL-8 ``vse64`` ops, each on its own line-aligned 512 bytes and committed as soon as it completes, under a 300-cycle write response with AW and W always ready. The writes in flight are counted from the AW and B handshakes. Their peak is printed and must be exactly 32. No AW may come at a clock edge that starts with 32 writes out, even when a B comes at the same edge, because the block cannot see that B in time. Every AWID must be a write-tracker entry (0 to 31) with no write in flight. On seeds 1 to 3 the writes went out in waves of 32 back-to-back AWs, each followed by 269 cycles with 32 writes in flight and no AW, and the first AW of the next wave came two cycles after the first B.

Strided, indexed and segment ops
--------------------------------

The reference model decodes every op as the Interface specification does, so strided, indexed and segment stores are expected to be performed like any other op. Indices are set in the architectural registers v24 to v31 before the ops are dispatched, so the core model renames around them like any other source.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives
   * - ``strided_load``, ``strided_store``
     - strides that are positive, negative, zero, past a line and about a page, at every EEW with SEW equal or different, LMUL 1 to 4, masked and unmasked, every policy, bases close below a page boundary and off element alignment, so that elements split at line and page boundaries
   * - ``indexed_load``, ``indexed_store``
     - unordered and ordered ops with 8-, 16-, 32- and 64-bit indices at every SEW and LMUL; indices with the top bit set (zero-extended, including one that lands 2 GiB above the base), 64-bit indices that wrap below the base, and elements split at line and page boundaries
   * - ``segment_load``, ``segment_store``
     - 2 to 8 fields in unit-stride, strided (also with negative and overlapping strides) and indexed form, masked and unmasked, every policy, sometimes from vstart > 0
   * - ``fof_first``, ``fof_last``
     - fault-only-first segment loads of 2 to 8 fields where segment 0, or the last segment, has a field on an unmapped page, also masked and off alignment: a trap at 0, or done with vl trimmed to the last segment. RVV 1.0 has no fault-only-first gather, so the segment form is the list op with this corner case.
   * - ``gather_straddle_fault``
     - a 64-bit gathered element straddles into an unmapped page; the trap binds to it (also when a lower masked-off element sits on that page), lower elements are loaded, and the group at and above it holds the old values
   * - ``gather_trap_vd_is_vs2``, ``gather_trap_vd_is_vs2_shared_line``
     - ``vluxei`` and ``vloxei`` with vd equal to vs2 (64- and 32-bit) trap at element 3; the indices at and above 3 are restored, the page is mapped, and the op resumed from vstart 3 gives the values at the original indices (design review S2). In ``gather_trap_vd_is_vs2_shared_line`` elements 0 to 7 but the trap element (1 to 5) lie on one line, so the elements above the trap are loaded into the destination before the trap is reported. The trap comes from an unmapped page (unordered) or from a SLVERR line of its own (unordered and ordered), at SEW 64 and 32, LMUL 1 and 2, masked and unmasked. Every byte of the group at and above the trap element must hold its old value, the VRF writes must show that loaded data was overwritten, and the resumed op must give the values at the original indices.
   * - ``seg8_vstart``, ``seg8_vstart_store``
     - nf = 8 segment loads (stores) in every form resumed from a random nonzero vstart; prestart bytes are never written (never sent to AXI)
   * - ``kill_last_beat_reuse``
     - a two-line gather killed one cycle before, in and after the cycle of its last R beat; the killed tag is dispatched again within 6 cycles. A gather that commits before its kill is counted, and the test fails when more than 8 of its 24 rounds do.
   * - ``ordered_gather_no_overtake``
     - a ``vloxei64`` over four lines whose first R beat is held 150 cycles: ARs go in element order and each comes after the R of the line before (design review S4)
   * - ``ordered_scatter_b_wait``
     - the same with ``vsoxei64`` and the first B held: each AW comes after the B of the line before (S4)
   * - ``ordered_scatter_dup_gather``
     - ``vsoxei64`` whose sixteen elements fall on three lines in turn with repeated addresses, then ``vluxei64`` of the same lines: memory and the gather hold the highest element's value
   * - ``porta_contention``
     - masked gathers back to back with masked unit-stride stores and masked scatters, so that index reads and mask and index captures meet on VRF port A (design review R2)
   * - ``scatter_nothing``
     - scatters trapped at element 0 and all-masked scatters, each followed by a gather and a strided store of the same bytes (R4)
   * - ``ro_scatter``
     - a gather fills the page cache for a read-only page, and a scatter to it must fault (R8)
   * - ``strided_store_remap``, ``strided_store_remap_evicted``
     - a completed strided store across two pages whose pages are remapped without a fence before its commit writes the frames of its check and asks the TLB nothing (S3). In ``strided_store_remap_evicted`` the page cache is emptied between the check and the perform pass, at every EEW, masked and unmasked. Two strided loads wait in the op table behind an older store whose B is held 1,200 cycles, so they run only after the strided store has completed, and they translate sixteen other pages before it commits.
   * - ``alias_scatter``
     - two virtual pages mapped to the same two frames. Unordered and ordered scatters, strided stores and scatters are followed at once by a gather, a strided load or an LMUL-8 ``vle64`` of the same bytes through the other pages, and the load must return the store's data. Indices of 8 to 64 bits, elements across lines and across the page boundary, masked and unmasked, commits delayed up to 20 cycles (R3)
   * - ``scatter_dup_bytes``
     - unordered scatters (also two-field segment scatters, sometimes from vstart > 0) whose 16 to 32 elements share five offsets over two lines, and strided stores with a stride of 0 or half an element, then a load of the same addresses. Store data bytes are all different, so memory names the element that wrote each byte, and the highest active element must win.
   * - ``scatter_trap_partial``
     - unordered, ordered, two-field segment and strided stores that trap at element e (1 to 15) on an unmapped, read-only or access-fault page. The store is committed. Elements below e are written, and no AW goes to a line that only elements at or above e write. Element e is often split across the page boundary, with its first piece on a line of the good page next to element e - 1, and masked rounds put a masked-off element below e on the faulting page.
   * - ``scatter_kill``
     - an older scatter waits uncommitted while a younger scatter, ordered scatter, strided store or segment scatter is killed 0 to 120 cycles after its dispatch (with a gather behind it), or after both have completed in the cycle the older store commits. No AW goes to a line that only the killed store writes, the older store performs, and a gather of the killed store's bytes reads memory without it.
   * - ``scatter_waits_through_kills``
     - an ordered ``vsoxei64`` of 64 lines whose B responses take 60 cycles each holds the element engine's walker, so the perform pass of the committed ``vsuxei64`` behind it waits in a setup entry. Twelve younger scatters are then dispatched one after another, and each is taken for its check pass and killed 40 cycles after dispatch, behind the waiting pass. The scatter must write only its own bytes. Four rounds.
   * - ``random_gather``, ``random_scatter``
     - 600 random ops each, three quarters strided, indexed and segment ops of every form and one quarter unit-stride, whole-register and mask ops, under backpressure, random TLB latency and misses, faulting, access-fault and read-only pages, SLVERR and DECERR lines, held responses and kills; ``random_gather`` has loads only (four seeds), ``random_scatter`` stores as well (seven seeds, three of them the seeds 527, 567 and 682 that found the fault of review row L8)
   * - ``ordered_gather_kill_reuse``
     - protocol model case G2: an ordered gather is killed while the beat of its first line is held; a new ordered gather on the same tag raises no AR before that beat (the ordered-read rule of the Unit interfaces) and completes with memory data
   * - ``gather_fault_with_fill``
     - case G5: gathers that fault in translation, each followed at once by a short tail-agnostic load whose fill meets the restore request; both complete
   * - ``restore_tag_reuse``
     - case G6: a gather completes and commits, and a faulting unit-stride load on its tag never reads the gather's old group on port A
   * - ``restore_kill_reuse``
     - case G8: a trapping LMUL-2 gather is killed 0 to 2 cycles after its restore starts reading the old group, and comes back on the same tag; no write after the kill, and the new gather's results are its own
   * - ``restore_behind_busy_agu``
     - a gather traps at element 2 to 5 while twelve LMUL-8 ``vle64`` behind it keep the AGU busy, with the beats of its lower lines held 30 to 105 cycles, so its restore request must wait for the AGU. The gather traps with its group restored, and the bound checker of ``wb`` requires the request to stay up with stable fields until it is taken.
   * - ``list_load_between_stores``
     - case G10: an all-masked store, a gather and a younger store, 24 times; the gather must not wait for the younger store
   * - ``gather_after_held_store``
     - case G11: a committed ``vse64`` whose B is held 120 cycles, then a gather with half its elements on that line; no AR of the line before the B, and the gather returns the stored data
   * - ``ref_model_list``
     - the reference model alone, against cases whose expected values are written out in the test: decode and register counts, strided, segment and indexed addresses (zero extension, wrap), fault binding to a segment, a trimmed fault-only-first segment load, the restore rule of a trapping indexed load, and the owed values of a byte that three scatter elements write; it passes today
   * - ``contract_violation_expected``, ``contract_war_expected``
     - expected failures: a gather uses as its index a group that a load in flight still writes, and a load overwrites a group an older store has not read yet; each must stop on the register-contract checker (R1)

The gather figures run under a 60-cycle read latency, a 20-cycle write response, no backpressure and a 2-cycle TLB, with a core that commits each op as soon as it is done. So that many short ops can be in flight, they name physical registers directly and are checked against the model at commit. Elements per cycle count the body elements (vl, masked-off ones included) from the first AR to the last R.

.. list-table::
   :header-rows: 1

   * - Test
     - Ops
     - Target
   * - ``perf_gather_random``
     - 40 ``vluxei64`` at LMUL 8 with 8-byte aligned random indices over 1 MiB
     - 0.85 elements/cycle
   * - ``perf_gather_random_tlb4``
     - the same with a 4-cycle TLB, reported beside it
     - none
   * - ``perf_gather_8in2_lmul1``, ``perf_gather_8in2_lmul1_masked``
     - 400 ``vluxei64`` at LMUL 1 whose eight elements alternate between two lines, unmasked and with a quarter of the mask bits clear
     - 2.5 elements/cycle
   * - ``perf_gather_8in2_lmul8``, ``perf_gather_8in2_lmul8_masked``
     - 50 ``vluxei64`` at LMUL 8, every eight elements in two lines
     - 2.5 elements/cycle
   * - ``perf_kill_64_reads_gather``
     - one ``vluxei64`` of 64 lines under a 300-cycle read latency, killed with its 64 reads outstanding
     - 6 cycles from kill to the next accepted op
   * - ``perf_gather_ordered_random``, ``perf_scatter_ordered_random``
     - six ``vloxei64`` (``vsoxei64``) at LMUL 8 with one set of 8-byte aligned random indices over 1 MiB and a random base each. The loads name physical registers, the stores go through the core model. Elements per cycle run from the first AR to the last R (first AW to last B), and the reads (writes) are divided by the distinct lines of each op's elements.
     - none
   * - ``perf_vlseg2e32_lmul1``, ``perf_vlseg4e16_lmul1``, ``perf_vlseg8e8_lmul1``
     - 64 unmasked segment loads at LMUL 1 and vl = VLMAX, each on its own line-aligned 512 bytes. Elements per cycle count field elements, and the lines are the 2, 4 or 8 lines of each op.
     - none
   * - ``perf_vsseg2e32_lmul1``, ``perf_vsseg4e16_lmul1``, ``perf_vsseg8e8_lmul1``
     - the same shapes as segment stores of v8 onwards, through the core model. Elements per cycle run from the first AW to the last B, and the writes are divided by the lines of each op.
     - none

The last eight measure known weaknesses and pass on correct data whatever their figure. An ordered indexed op issues one read (one write) at a time, and a segment line that holds more than eight field elements is read (written) once per eight of them, so a line of ``vlseg8e8`` is read eight times. The figures below come from one run of the first five tests, before the test file was reformatted with Verible and its PERF line given the name of the request as a string variable, and from one run of the three segment stores:

.. list-table::
   :header-rows: 1

   * - Test
     - Elements/cycle
     - Lines/cycle
     - AXI requests per line
   * - ``perf_gather_ordered_random``
     - 0.016
     - 
     - 1.00 (384 reads)
   * - ``perf_scatter_ordered_random``
     - 0.045
     - 
     - 1.00 (384 writes)
   * - ``perf_vlseg2e32_lmul1``
     - 2.312
     - 0.144
     - 2.00 (256 reads of 128 lines)
   * - ``perf_vlseg4e16_lmul1``
     - 1.052
     - 0.033
     - 4.00 (1,024 reads of 256 lines)
   * - ``perf_vlseg8e8_lmul1``
     - 1.012
     - 0.016
     - 8.00 (4,096 reads of 512 lines)
   * - ``perf_vsseg2e32_lmul1``
     - 2.071
     - 0.129
     - 2.00 (256 writes of 128 lines)
   * - ``perf_vsseg4e16_lmul1``
     - 1.467
     - 0.046
     - 4.00 (1,024 writes of 256 lines)
   * - ``perf_vsseg8e8_lmul1``
     - 0.756
     - 0.012
     - 8.00 (4,096 writes of 512 lines)

Seeds 101 to 130 of ``random``, ``random_faults``, ``random_kills`` and ``reset_traffic`` were run once outside CI, and all 120 runs passed.

``make soak`` runs more seeds outside CI. It takes the tests of ``dv/tests/list.txt`` whose ops come from the random op generators of the testbench, so that the seed chooses the ops and not only a base or a length (``dv/soak.sh`` lists the thirteen), and runs each on 100 consecutive seeds from ``SOAK_SEED`` (1000 unless set, and ``SOAK_COUNT`` changes the number). It stops before the build if a name is not a test, or if one of those seeds is run for that test by ``dv/tests/list.txt`` or ``list_macros.txt`` or by the mutant table, so the seeds are always new. ``dv/run_tests.sh`` runs the list with ``JOBS`` runs at a time (``nproc`` unless set) and counts known issues as ``make test`` does: a failing run of a test in ``dv/tests/known_issues.txt`` does not fail the target, but such a test that passes on every seed does. The logs of failing runs are kept in ``build/soak/logs``.

Unit testbenches: ``dv/unit/agu`` (line walk, fills, active bytes, abort, kill, back-to-back throughput, and mask images of masked stores with bad granules, whose elements must be dropped and whose reads must each raise one error report), ``dv/unit/agu_elem`` (the element engine against a piece model written from the unit interfaces: random strided, indexed and segment passes with vstart, masks, zero, negative and wrapping strides and elements split across lines, with port-A grants, piece-stream backpressure and fill-generator delays at random, aborts and kills in mid-pass, exactly one last beat per pass and never while its fills are pending, back-to-back ``vluxei64`` at LMUL 1 at the piece stream, and check and perform passes of list stores read from a model of st's image port with bad granules at random: the lowest poisoned element reported once per check pass, poisoned elements dropped, each image read at most once per pass and one error report per bad perform-pass read; directed cases for a mask granule, an index granule, a bad index of a masked-off element, the lower of two poisons and a bad granule that no element uses), ``dv/unit/rtrk`` (ID lifecycle under out-of-order beats, kills and ARREADY backpressure, including a kill in the cycle of the last beat; ordered reads one at a time, also when the earlier one is killed; descriptors with piece lists; list lines through rtrk and wb together with agnostic fills, read errors, destination restores, kills and tag reuse; the read watchdog: a timeout and its late beat, a kill in between, an ordered read that times out and still holds the next ordered line, a storm of timeouts whose late beats meet their pending timeout entries, and random traffic with half the reads timed out, each against the limit's bound; slot errors: every slot decodes clean, single flipped bits in the slots of list lines are corrected and counted one by one, double flips trap with cause 19 at the lowest element with a byte in the bad granule and are reported, and the trap element and kept bytes of 20,000 random contiguous and list lines against a byte by byte model), ``dv/unit/st`` (capture of up to nine images, assembly, strobes, the overlap hold, kills during capture, store throughput, and list stores: lines whose pieces come from several registers, bytes written by two pieces where the later must win, split elements, and ordered writes with slow B responses that the next ordered AW must wait for; single- and double-bit errors planted in the RAM models of the slots and images after capture, with every corrected granule counted exactly, every line with a strobed bad byte dropped and reported, and bad image granules flagged; and the write watchdog at a 40-cycle limit with some B responses held 150 to 250 cycles on overlapping lines, where every held write must be reported once within the bound, its late B must report nothing even with an error response, and later overlapping writes must wait for it), ``dv/unit/coal`` (the coalescer and the list fill generator against a reference splitter and coalescer: strided, segment and indexed passes with random indices, masks, elements split across lines and kills in mid-pass, every active byte carried exactly once, item order, one last item per pass, fill byte masks, and the 8-in-2 gather rate of the coalescer alone).


Gather-model cases
------------------

Every case that the gather model met (see Protocol models, cases G1 to G11) is a directed test at the ports of ``ojv_lsu``. Completions and register values are checked against the reference model as in every other test. The timing rules of each case are checked from the AR, R, AW and B handshakes and the VRF, completion and kill events that the testbench logs. Case G4 is ``load_fault_at_check_then_mapped`` above, and the list-op tests above cover G2, G5, G6, G8, G10 and G11 a second time with other timing. All of them pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it drives and checks
   * - ``pm_g1_ordered_timeout_next_ar``
     - ``vloxei`` with 8- to 64-bit indices and four elements on lines A and B, in the orders A A B B and A B A B. ``RD_WDOG`` is 100 cycles and every beat of A comes 400 cycles after its AR. No AR of B comes before the late beat of A, every AR comes after the beats of all earlier ARs, and the gather traps with a load access fault at element 0.
   * - ``pm_g2_ordered_kill_reuse``
     - ``vloxei64`` X over lines A and B, with the beat of A held 150 to 220 cycles. X is killed 0 to 3 cycles after the AR of A, and ``vloxei64`` Y over two other lines is dispatched with X's tag as soon as the kill allows. No AR of Y comes before the beat of A, and Y completes with its own data.
   * - ``pm_g3_checked_fault_only_active``
     - A ``vse64`` whose B is held 200 cycles is in the op table, so the younger masked load behind it is checked. The load (EEW 8 to 64, every policy) runs from page 0 into an unmapped page 1, and its only active element is on page 1. No AR is sent, and the load traps with a load page fault at that element.
   * - ``pm_g5_restore_with_fill``
     - ``vluxei64`` with a translation fault at element 2 to 5 and its other elements on two lines whose beats are held 20 to 65 cycles, followed at once by a tail-agnostic ``vle32`` with vl below VLMAX (every third round also a ``vle64``). The gather must complete within 2,000 cycles, and all ops must be done within 2,000 more.
   * - ``pm_g6_restore_info_cleared``
     - A gather (unordered or ordered) completes without a trap and is committed. An unmasked ``vle64`` that runs into an unmapped page then takes its tag and traps. The gather's old group is not read on port A while the load is held, and the load's group holds only what the specification allows above the trap.
   * - ``pm_g7_cpl_after_restore_write``
     - A gather at EMUL 2 (16 elements) traps at element 1 to 6 on an unmapped page. Its other elements of the first register share one line, so those above the fault are loaded and then restored. No write to the gather's group comes after its completion.
   * - ``pm_g8_killed_restore_reuse``
     - ``vluxei64`` at LMUL 8 traps at element 2 to 6. The core holds its commit and kills it 0 to 5 cycles after the first port-A read of its old group, which is where the restore starts, and a ``vluxei64`` with the same tag follows. No write to the killed gather's group comes after the kill cycle, except to the new gather's own register, and the new gather completes with its own data.
   * - ``pm_g9_list_beat_in_kill_window``
     - A one-line strided, indexed or two-field segment load is killed one cycle before, in, and one or two cycles after the cycle of its only R beat, with its commit held. A list load of another line then takes its tag. Exactly one completion of that tag is seen after the kill cycle, and it is the new load's.
   * - ``pm_g10_younger_store_no_hold``
     - None to three short loads, a store S0 whose B is held 300 cycles, a store S1, a gather L, and after S1's B a store S2. L must complete within 1,500 cycles of S1's B, which it cannot when S2 holds it, because S2 commits only after L.
   * - ``pm_g11_list_waits_committed_store``
     - A committed ``vse64`` to line A with its B held 150 cycles, then an unordered or ordered gather, a strided load or a three-field segment load that reads A. No AR of A comes before that B, and the load returns the store's data.

Three cases differ from the model's trace where the ports cannot show what the trace names. In G10 the model's S1 has trapped at element 0, but our core model kills the younger ops of every trapping op, so S1 is an ordinary store with a short B. Op-table entry numbers are not visible either, so the short loads ahead of S0 vary the entries that the stores and L take. In G5 and G8 the moments in the trace (before wb raises the restore request, after the AGU has taken it) are inside the block. G5 therefore sweeps the beat delays of the gather against the pass of the unit-stride load, and G8 takes the first port-A read of the old group as the start of the restore. No bound checker covers these three rules, so the tests are their only check.

SECDED, watchdogs and write errors
----------------------------------

We inject errors from the testbench into the RAM simulation models, never through a port or a switch of the product. ``ojv_tb_ecc.svh`` watches the write port (``wr_en``, ``wr_addr``) of three instances of ``ojv_ram_1r1w``: the reassembly buffer ``dut.u_rtrk.u_data`` (address = read ID), the store data slots ``dut.u_st.u_slot_ram`` and the operand images ``dut.u_st.u_img_ram``. At the falling edge after a write it flips bits of ``mem_reg`` at that address: one bit of a granule for a single error, two for a double error, a check bit instead of a data bit in about a quarter of the cases once the words are 576 bits wide. Which writes are hit is set by a plan per array: the k-th write, every write, writes whose data equals a given register, a random rate, and for the reassembly buffer every beat of a line named in the reference model's ``rb_dbe`` table. A test can also flip a word found by its data at any later time (after completion, after commit). These are the only RTL names the testbench uses. The macro build has no ``mem_reg``, so there an injection test fails at once.

The reference model gives the outcomes. A line in ``rb_dbe`` is a hardware error (cause 19) for every active load element with a byte in one of its bad granules, bound like a read error. The image poison of a strided or indexed store traps its check pass at the lowest element from ``vstart`` to evl whose mask bit or index lies in a bad granule. Lines of a store that the design must not send are taken out of the model memory and of the bytes owed to AXI after commit, so the final memory check sees the old bytes. The counters and the log are read over APB after each round, and the interrupt is checked with every enable set.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``ecc_rb_unit``, ``ecc_rb_segment``, ``ecc_rb_gather``
     - 30 rounds each of a unit-stride (also fault-only-first), segment (unit-stride and strided, 2 to 8 fields) or indexed load with random masks and policies. Single errors in random granules of random beats: data and completion unchanged, ``CE_RB`` equal to the number of corrected granules. A double error under a byte of a random active element: trap 19 at the lowest active element using the granule (trimmed for fault-only-first), log entries of cause 7 with the line and a read ID that carried the bad beat, ``IRQ_STATUS`` [2]. A double error in a granule that no active element uses: nothing changes and nothing is logged.
   * - ``ecc_rb_empty_behind_carry``
     - Eight rounds of a misaligned ``vle8`` of two lines and a ``vle8`` of one to eight elements from a granule with a double error on its first element. Once both reads are out, the second load's beat is made due one cycle after the first line of the first, so the line that keeps no byte meets the first load's carry in the write slot. The beats must come in that order, the second load must trap with cause 19 within 2,000 cycles, and the log holds one entry of cause 7 with its line.
   * - ``ecc_sd``
     - 36 ``vse`` ops at LMUL 8, masked or not, some misaligned or from a nonzero ``vstart``. A single or double error in one granule of one data slot, put in at capture, after completion with the commit held, or after commit with AWREADY held low. A single error changes nothing and counts once when every slot is read. A double error suppresses exactly the lines that have a strobed byte in the bad granule, each logged with cause 4 and its address; the memory keeps its old bytes there.
   * - ``ecc_oi_mask``
     - masked ``vse`` ops with a single or double error in the mask image at capture or after completion. A double error drops the elements whose mask bit is in the bad granule and logs one entry of cause 5 with address 0.
   * - ``ecc_oi_scatter``
     - ``vsuxei64`` and ``vsoxei64`` with distinct indices and an error in an index or mask image. At capture a double error traps the check pass with cause 19 at the lowest element of the bad granule, active or not; after completion it drops those elements at perform and logs one entry of cause 5.
   * - ``read_wdog_bound``, ``read_wdog_exact_bound``
     - ``RD_WDOG`` = L from 32 to 232: a beat held until L + L/4 + 11 cycles after its AR is an access fault at the lowest active element of its line, a beat 15 cycles inside L is not, and with L = 0 a beat held 700 cycles is not. A second load follows each, so the read ID of the late beat is checked for reuse by the AXI model. ``read_wdog_exact_bound`` takes L from 12 to 500: a beat exactly L cycles after its AR is not a fault, and a beat L + L/4 + 9 cycles after it, one cycle after the latest timeout that the Interface specification allows, is an access fault. The cycles from each held AR to its R are checked at the port.
   * - ``write_timeout``, ``write_wdog_exact_bound``
     - ``WR_WDOG`` = L from 64 to 164 and the B of one line of a ``vse64`` held L + L/4 + 308 cycles. Within L + L/4 + 12 cycles of the AW the log holds one entry of cause 3 with the line and AWID. A younger strided load of other lines, which waits for every older store to leave the op table, completes before the late B. A later store to the same bytes sends no AW for that line before the late B, and the late B logs nothing. ``write_wdog_exact_bound`` takes L from 12 to 500 and ``vse64`` of one, two or four lines: a B exactly L cycles after its AW logs nothing and leaves ``irq`` low, and a B L + L/4 + 9 cycles after it gives one entry of cause 3 with the line and AWID, with ``irq`` rising between L + 1 and L + L/4 + 9 cycles after the AW.
   * - ``bresp_log``
     - SLVERR and DECERR on random lines of a store: one entry per error in B order, cause 1 or 2, the line and the AWID.
   * - ``elog_overflow``
     - 272 BRESP errors: the log keeps the four oldest in B order, ``ELOG_STATUS`` shows the overflow and 255 dropped, ``IRQ_STATUS`` [1] is set, and clearing it clears the count and the copy in ``ELOG_STATUS``.
   * - ``ce_saturate``
     - every beat and every slot written with a single error in all eight granules: exact counts after 128 granules, 0xFFFF after 65,920, zero after a write, and counting again after the clear.
   * - ``random_ecc``
     - 1,500 random ops of every built kind under backpressure, held responses and kills, with single errors at a rate of 3% of the writes of every array, double errors on five read lines, read errors and write errors. Completions, registers and memory against the model; the counters no higher than the corrected granules (discarded beats and killed stores are not read) and every log entry traced to an injected error.

The read watchdog tests ``read_timeout``, ``late_fault_after_timeout`` and ``pm_g1_ordered_timeout_next_ar`` above cover the late beat after a timeout. Every test of this section passed in the clean-clone ``.ci/run`` of the RTL of this release, and none is a known issue.

Because a timed-out read or write no longer holds the fence, the fence check of the testbench counts a request only while it is younger than the watchdog limit it was issued under (any age when that limit is 0), and ``drain`` waits for the late responses before the final checks.

Write-model cases
-----------------

Every case of the write model (see Protocol models, cases W1 to W7) is a directed test at the ports. As the model chapter says, its traces put both writes in one store, and we use two unit-stride stores instead. Each test sets ``IRQ_ENABLE`` to 3, reads the log over APB and pops it, and checks the interrupt. AW and B handshakes are logged with their AWID, so the order of a late B and the next AW of the same line is checked from the port. A slave that writes at AW is played by applying the write to the model memory in the cycle after its AW. W2 and W5 have no test of their own because their sequence is that of W1 and W3, and W7 is ``store_tag_reuse``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it drives and checks
   * - ``pm_w1_timeout_holds_overlap``
     - W1 and W2, four rounds. ``WR_WDOG`` is 100. A ``vse64`` S1 writes line A and its B is held 400 cycles, and a ``vse32`` S2 then writes bytes 0 to 31 of A. ``irq`` rises no earlier than 100 cycles after S1's AW and no later than the watchdog bound (133 cycles) plus 4. S2's AW comes after S1's late B, the log holds exactly one entry (cause 3, A, S1's AWID), and memory ends with S2's bytes 0 to 31 and S1's bytes 32 to 63. The AXI model fails any AWID used again before its B.
   * - ``pm_w3_timeout_b_never``
     - W3 and W5, three rounds. ``WR_WDOG`` is 100. A ``vse32`` S1 writes bytes 0 to 31 of A, the slave writes them at AW and never returns the B. After S1 is committed a fence must be accepted, no earlier than 100 cycles after the AW. Then a ``vle64`` of A, a ``vse32`` of bytes 32 to 63 and a ``vse64`` of bytes 0 to 7 are dispatched and committed. The load returns S1's bytes, the disjoint store gets its AW and B, and 2,000 cycles later line A has seen exactly two AWs and the log holds only the cause-3 entry of S1. A reset ends each round, and the registers are checked at their reset values after it.
   * - ``pm_w4_late_error_b``
     - W4, four rounds. ``WR_WDOG`` is 100. A ``vse64`` S1 writes A, and its B comes 400 cycles later with SLVERR. A second ``vse64`` writes A. Its AW comes after the late B, and the log holds one entry (cause 3, S1's AWID) with no overflow and nothing dropped.
   * - ``pm_w6_suppressed_line_leaves``
     - W6, six rounds. A ``vse64`` at LMUL 2 writes lines A and B. After it completes and before its commit, two bits of one granule of the data slot that holds B's data are flipped. After the commit the fence must be accepted within 3,000 cycles, and a ``vle64`` of B then returns B's old bytes. A gets one AW, B none, and the log holds one entry of cause 4 with B's address.

The four tests need the write watchdog, and ``pm_w6_suppressed_line_leaves`` also SECDED on the store data slots. All four pass.

Fence, reset and APB during traffic
-----------------------------------

The fence check of the testbench lets go of timed-out requests as described above. Tests whose response never comes end with a reset, because ``drain`` waits for every response. A concurrent assertion in the testbench fails any ready or valid output that is high while ``rst_n`` is low (the bound checkers have none at the ports), and another fails ``irq`` when it is high after a reset edge.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it drives and checks
   * - ``fence_after_timeout``
     - Six rounds, alternately a ``vle64`` whose R beat never comes under ``RD_WDOG`` of 64 to 164 and a ``vse64`` whose B never comes under the same range of ``WR_WDOG``. The load traps with an access fault at element 0, the store is committed. The fence must then be accepted, no earlier than the limit after the request. Six loads and stores of other lines follow and are checked against the model. The write round logs exactly one entry of cause 3, the read round none. Each round ends with a reset and a check of every register's reset value.
   * - ``reset_in_flight``
     - Twelve resets under traffic in four kinds: with at least four reads and two writes outstanding at the AXI port; while a store's data is being read on VRF port B; with a kill in the cycle before reset; and with kill, commit of a completed op, dispatch and fence all raised in the first reset cycle, where they must be ignored. Ops queued during the reset are offered in the first cycle after it, along with a kill of a tag that is not held, a fence, and an APB read of ``ID`` or a write and read back of ``IRQ_ENABLE``. Every third reset the first op is illegal or has vl = 0, so it completes and is committed as early as the core can. The TLB and the memory answer these first requests in 1 to 3 cycles. Every register then reads its reset value, and the traffic after the reset is checked against the model.
   * - ``reset_errors``
     - Six rounds. ``IRQ_ENABLE`` is 7 and both limits are set to other values, a store gets two to seven BRESP errors (more than four make the log overflow), ``irq`` rises, and a reset follows in the middle of random traffic. After it the log, its status, ``IRQ_STATUS``, ``IRQ_ENABLE``, the counters and ``irq`` are zero and both limits are 0x1000. The error lines lie outside the pages of the random ops.
   * - ``reset_ecc_state``
     - Four rounds. Single errors in every reassembly and data-slot write make ``CE_RB`` and ``CE_SD`` count, a write whose B never comes times out under ``WR_WDOG`` = 100 and raises ``irq``, and a reset follows in mid-traffic. The counters, the log and ``irq`` are then clear and ``WR_WDOG`` is 0x1000. The timed-out write lies outside the pages of the random ops, because a load of its line may read the bytes from before the write (Interface specification, Ordering).
   * - ``apb_during_traffic``
     - 600 random ops of the built kinds under backpressure and kills, with APB accesses every 0 to 6 cycles while they run: writes of ``RD_WDOG`` and ``WR_WDOG`` (0, or 0x400 to 0xFFFF, with random upper bits), ``IRQ_ENABLE``, ``IRQ_STATUS``, the three ``CE_*`` clears and ``ELOG_POP`` on the empty log, reads of every listed register but ``ELOG_POP`` against the values the test keeps, and reads and writes of unlisted word addresses, which must set ``pslverr`` and read 0. No op logs an error, so status, log and counters read 0 and ``irq`` stays low. Completions, registers and memory are checked against the model.

All five pass. ``reset_in_flight``, ``reset_errors`` and ``apb_during_traffic`` also passed on the RTL before the watchdogs and SECDED were built, while ``fence_after_timeout`` needs both watchdogs and ``reset_ecc_state`` needs SECDED on both buffers and the write watchdog.

Not driven at the top level
---------------------------

- A read timeout whose error entry waits behind a long wb job while the late beat arrives (design review S6). The rtrk unit testbench drives it (a timeout storm whose late beats meet their pending timeout entries, and random traffic with half the reads timed out and a slow consumer), and the rtrk checker assertion ``a_timed_free`` runs in every top-level run, but no top-level test sets up the case on purpose.

Cover points
------------

The AGU, st and xlat checkers contain ``cover property`` statements (port-A contention, abort during a walk, overlap holds, kills during capture, full TLB credits). ``make coverage`` counts them over every run and fails when one is never hit; the Coverage chapter gives the counts.
