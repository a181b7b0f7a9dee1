Test plan
=========

The block is verified at three levels. Bound checkers (``dv/chk/``) carry concurrent assertions on every handshake, queue and unit invariant and run in every simulation. The hardest units have testbenches of their own (``dv/unit/``). The top-level testbench (``dv/tb/``) drives ``ojv_lsu`` through models of the core, the VRF, the TLB, the AXI memory and the APB master, and checks every completion, every VRF write and the final memory against a transaction-level reference model written from the Interface specification. All runs use fixed seeds and start from random initial state.

``make test`` runs the unit testbenches and then every line of ``dv/tests/list.txt``. It then builds the top-level testbench a second time with the synthesis file list (``rtl/ojv_lsu_syn.f``) and the register-file macro models of ``syn/``, in its own build folder, and runs the lines of ``dv/tests/list_macros.txt`` on it (one seed of ``random``). A test named in ``dv/tests/known_issues.txt`` is reported but does not fail the run; when it starts to pass, the run fails until the list is updated.

Top-level checks
----------------

Every top-level test checks, whatever its stimulus:

- each completion's tag, trap, cause, vstart and vl against the reference model;
- each load's destination group at commit, byte by byte, with the freedom the specification gives above a trap element;
- that every byte of a live load's group is written at most once, that prestart bytes are never written, and that a killed load writes nothing from the cycle after its kill;
- AXI rules: single 64-byte beats, no read ID reused before its beat, no write before the store's commit, strobes only on bytes the model writes, no two writes in flight with a common strobed byte of one line;
- the final memory against the model after the test has drained;
- a cycle watchdog, so a hang is a failure.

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
     - every legality rule and the kinds this release does not perform; ops with nothing to do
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
   * - ``store_remap_before_perform``
     - a completed store's pages are remapped without a fence before its commit; the store writes the frames found by its check and the TLB is not asked again
   * - ``store_trap_partial_load``, ``store_trap_partial_load_alias``
     - a store that traps at element 1 after its line with element 0 was sent; a younger load of that line, directly or through an aliased page, issues no AR before that line's B
   * - ``load_remap_after_check``
     - a contiguous load is checked while two older stores wait for their B, one of them on its bytes through an alias page; younger loads push its pages out of the page cache and its pages are remapped, without a fence, onto the frame the other store wrote. The load must read the frames of its check, and no TLB request for its pages may follow the check. One-page and page-crossing loads at every EEW.
   * - ``load_fault_at_check_then_mapped``
     - as above with one older store, but the load's second page faults at its check and is mapped before the pass. The load must trap with a load page fault at the lowest active element on that page, or trim there when it is fault-only-first, masked and unmasked. Both tests are known issues until checked loads keep what their check found.
   * - ``fence_after_killed_miss``
     - a killed load's TLB request is still outstanding; the fence waits for its reply, and a page remapped after the fence is seen
   * - ``fence``
     - fence after traffic, and a page remapped after the fence
   * - ``bresp_error``, ``apb_regs``
     - BRESP errors in the error log with the interrupt; register reset values and access rules
   * - ``random``, ``random_faults``, ``random_kills``, ``random_quick``
     - random mixes of every built kind with backpressure, random TLB latency and misses, faults, read errors and kills, ten seeds each
   * - ``reset_traffic``, ``reset_outputs``
     - reset in mid-traffic, then every port used in the first cycle after reset; outputs held low in reset
   * - ``perf_vle64_aligned``, ``perf_vle64_misaligned``, ``perf_vse64_aligned``, ``perf_vse64_misaligned``
     - the stream targets under a 60-cycle read latency, a 20-cycle write response, no backpressure and a 2-cycle TLB
   * - ``read_timeout``, ``late_fault_after_timeout``
     - a read held past the watchdog limit, alone and before a page fault on a later line; known issues until the watchdog is built

Seeds 101 to 130 of ``random``, ``random_faults``, ``random_kills`` and ``reset_traffic`` were run once outside CI, and all 120 runs passed.

Unit testbenches: ``dv/unit/agu`` (line walk, fills, active bytes, abort, kill, back-to-back throughput), ``dv/unit/rtrk`` (ID lifecycle under out-of-order beats, kills and ARREADY backpressure, including a kill in the cycle of the last beat; ordered reads one at a time, also when the earlier one is killed; descriptors with piece lists; list lines through rtrk and wb together with agnostic fills, read errors, destination restores, kills and tag reuse), ``dv/unit/st`` (capture, assembly, strobes, the overlap hold, kills during capture, store throughput).

Planned
-------

These cases belong to parts that are not built yet. Each is written down here so that it lands with its part.

- Strided, indexed and segment ops of every form, against the same reference model, and the 8-in-2 and random gather targets with a 4-cycle TLB run beside them.
- A gather with vd equal to vs2 trapping at element 3, then resumed (design review S2).
- An ordered indexed store whose first write's B is held: the second AW must wait (S4).
- A read timeout whose error waits behind a long wb job while the late beat arrives (S6).
- The register-contract checker firing on a bad dispatch sequence, run as an expected failure (R1).
- Port-A contention between a gather and a masked or indexed store (R2).
- SECDED errors in every array, the write watchdog and the corrected-error counters.

Cover points
------------

The AGU, st and xlat checkers contain ``cover property`` statements (port-A contention, abort during a walk, overlap holds, kills during capture, full TLB credits). ``make coverage`` counts them over every run and fails when one is never hit; the Coverage chapter gives the counts.
