Coverage
========

We measure coverage with Verilator's own instrumentation over the same runs as ``make test``. ``make coverage`` builds the top-level testbench and the unit testbenches (agu, agu_elem, coal, rtrk, st) from the same sources and flags as the test flow, adding ``--coverage-line`` and ``--coverage-user``. The coverage counters split combinational blocks, so Verilator reports loops that the plain build does not have, and the builds turn off that warning (``UNOPTFLAT``). It then runs every line of ``dv/tests/list.txt`` with its seed and each unit testbench with seed 1, one run per core at a time, each run writing its own data file. The data files are merged with ``verilator_coverage`` and the RTL files of ``rtl/ojv_lsu.f`` are reported. The testbench and the bound checkers are left out of the figures. Build products, logs and the annotated sources go to ``build/cov/``.

The requirements ask for 90% of the RTL's lines and branches, every exclusion with a reason, and the cover points of the test plan.

What the figures count
----------------------

Verilator 5.052 has no option of its own for branch coverage. ``--coverage-line`` places two kinds of points, and the figures below are the tool's own counts of each:

.. list-table::
   :header-rows: 1

   * - Figure
     - Point
   * - line
     - a block of statements in an ``always`` block, an ``else if`` body or a ``case`` item
   * - branch
     - each arm of an ``if`` and each side of a ``?:`` operator, also in continuous assignments

A continuous assignment without ``?:`` carries no point, so boolean logic written as ``assign`` (most of the decode in ``ojv_disp``, for example) is measured by neither figure. The purely structural files ``ojv_agu.v``, ``ojv_st.v`` and ``ojv_lsu.v`` have no points at all. Expression and toggle coverage (``--coverage-expr``, ``--coverage-toggle``) would measure that logic and are not collected. A parameterized module gets one set of points per parameter set, so ``ojv_fifo`` appears five times in its counts.

Method
------

Each run's points carry the instance path of its own testbench, so a line of ``ojv_agu_contig`` seen by the agu unit testbench and by the top level would be two points. We drop the path and merge a second time, so every source point counts once and is covered when any run hits it. A run that fails is left out of the merge, because its counts stop at the failure. Failed runs are listed, and a failed run that is not in ``dv/tests/known_issues.txt`` fails the target.

The line and branch figures are parsed from ``verilator_coverage --report summary``, once over all RTL points and once per file. ``verilator_coverage --annotate`` writes each RTL file to ``build/cov/annotate/`` with the count of each point, and an unhit point is marked ``%000000``. If the tool gives no line or no branch points, or its summary cannot be parsed, the target prints ``not computed`` and fails. The last line of the run reads ``coverage line <x>% branch <y>% target 90%``.

The target fails when either figure is below 90%, when a cover property in ``dv/chk/`` was never hit, when the number of cover points in the data differs from the number of ``cover property`` statements in ``dv/chk/``, or when a run failed outside the known issues.

Exclusions
----------

No point is excluded. An exclusion goes in ``dv/coverage_waivers.txt``, one per line, as ``rtl/<file>.v:<line>`` or ``rtl/<file>.v:<first>-<last>`` followed by its reason. Every point whose line falls in the range is removed before the figures are taken, and the run prints how many points the waivers removed. A waiver without a reason fails the target.

Results
-------

The figures below come from one ``make coverage`` run on 8 cores, after the element engine and the list-store logic landed. It merged 133 runs, the passing top-level runs of ``dv/tests/list.txt`` and the five unit testbenches; the known issues were left out. The step took 359 s in all, builds included. The list-store logic of ``ojv_xlat_plist``, ``ojv_xlat`` and ``ojv_ord`` was reached by no run, because ``ojv_disp`` did not perform list stores then, which accounts for most of the missed points. List stores are performed now, and ``make coverage`` has not been run since.

.. list-table::
   :header-rows: 1

   * - File
     - Line
     - Branch
   * - ``ojv_fifo.v``
     - 100.0% (20/20)
     - 97.1% (68/70)
   * - ``ojv_ram_1r1w.v``
     - 100.0% (5/5)
     - 90.0% (18/20)
   * - ``ojv_cpl_arb.v``
     - 100.0% (15/15)
     - 100.0% (10/10)
   * - ``ojv_disp.v``
     - 100.0% (34/34)
     - 100.0% (32/32)
   * - ``ojv_ord.v``
     - 96.4% (27/28)
     - 91.9% (79/86)
   * - ``ojv_agu_porta.v``
     - 100.0% (2/2)
     - 100.0% (8/8)
   * - ``ojv_agu_contig.v``
     - 100.0% (17/17)
     - 100.0% (56/56)
   * - ``ojv_agu_walk.v``
     - 100.0% (7/7)
     - 100.0% (36/36)
   * - ``ojv_agu_elem_pipe.v``
     - 100.0% (14/14)
     - 100.0% (26/26)
   * - ``ojv_agu_elem.v``
     - 100.0% (27/27)
     - 98.7% (75/76)
   * - ``ojv_agu_elem_rest.v``
     - 100.0% (7/7)
     - 100.0% (14/14)
   * - ``ojv_agu_coal.v``
     - 100.0% (34/34)
     - 100.0% (66/66)
   * - ``ojv_agu_lfill.v``
     - 100.0% (16/16)
     - 100.0% (10/10)
   * - ``ojv_agu.v``
     - 100.0% (2/2)
     - 100.0% (54/54)
   * - ``ojv_xlat_pcache.v``
     - 100.0% (6/6)
     - 100.0% (10/10)
   * - ``ojv_xlat_miss.v``
     - 100.0% (10/10)
     - 100.0% (28/28)
   * - ``ojv_xlat_pend.v``
     - 100.0% (14/14)
     - 100.0% (28/28)
   * - ``ojv_xlat_plist.v``
     - 83.3% (5/6)
     - 50.0% (7/14)
   * - ``ojv_xlat.v``
     - 89.5% (17/19)
     - 80.6% (58/72)
   * - ``ojv_rtrk.v``
     - 100.0% (8/8)
     - 100.0% (30/30)
   * - ``ojv_wb_list.v``
     - 100.0% (10/10)
     - 100.0% (16/16)
   * - ``ojv_wb_rest.v``
     - 100.0% (5/5)
     - 100.0% (16/16)
   * - ``ojv_wb.v``
     - 100.0% (19/19)
     - 97.1% (68/70)
   * - ``ojv_st_cap.v``
     - 100.0% (21/21)
     - 100.0% (48/48)
   * - ``ojv_st_asm.v``
     - 100.0% (16/16)
     - 100.0% (28/28)
   * - ``ojv_st_wtrk.v``
     - 100.0% (9/9)
     - 100.0% (18/18)
   * - ``ojv_st.v``
     - no points
     - no points
   * - ``ojv_regs.v``
     - 100.0% (30/30)
     - 100.0% (18/18)
   * - ``ojv_lsu.v``
     - no points
     - no points
   * - ``total``
     - 99.0% (397/401)
     - 96.4% (925/960)

Both totals are above the 90% target, and every cover point was hit. Note that these figures cover only the parts that are built: SECDED and the watchdogs are not in the RTL yet, so they neither add points nor miss them.

Points not hit
--------------

.. list-table::
   :header-rows: 1

   * - Point
     - What it needs
   * - ``ojv_fifo.v:44``, ``ojv_fifo.v:47``
     - pointer wrap in the error-log FIFO (46 bits by 4 entries), that is, a run that logs four write errors
   * - ``ojv_wb.v:499``, ``ojv_wb.v:500``
     - a line's read error and the pass-end error of the same tag in one cycle, with the end element not above the line's element
   * - ``ojv_xlat.v:567``
     - a store line that faults and is not the last line of its pass. Store lines reach the line port only in a perform pass, where a fault breaks the TLB contract of the architecture (Contracts with the neighbors), and the TLB model keeps that contract.

A first run missed four lines of ``ojv_regs.v`` (the write-watchdog limit write, the three counter clears and a pop of the empty log); ``apb_regs`` now makes those accesses. The figures above are from the ``make ci`` run in a clean clone that followed.

Cover points
------------

Every ``cover property`` in the bound checkers is counted with ``--coverage-user``. The counts are summed over all merged runs.

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover point
     - Hits
   * - ``ojv_agu_chk``
     - ``c_contend`` (port-A contention)
     - 294
   * - ``ojv_agu_chk``
     - ``c_abort`` (abort during a walk)
     - 529
   * - ``ojv_agu_chk``
     - ``c_kill_item``
     - 739
   * - ``ojv_agu_chk``
     - ``c_back_to_back``
     - 23980
   * - ``ojv_agu_chk``
     - ``c_fill_wait``
     - 1443
   * - ``ojv_st_chk``
     - ``c_line_held`` (overlap hold)
     - 7504
   * - ``ojv_st_chk``
     - ``c_kill_in_capture``
     - 494
   * - ``ojv_st_chk``
     - ``c_kill_mask_in_flight``
     - 565
   * - ``ojv_st_chk``
     - ``c_end_item``
     - 3033
   * - ``ojv_xlat_chk``
     - ``c_retry``
     - 7205
   * - ``ojv_xlat_chk``
     - ``c_abort``
     - 2423
   * - ``ojv_xlat_chk``
     - ``c_full_credits``
     - 39
   * - ``ojv_xlat_chk``
     - ``c_kill_waiting``
     - 3348

The port-A contention point counts contention between the AGU's prefetch and st's capture of mask registers only, because indexed ops are not built. The test plan's case of a gather contending with a masked or indexed store is still open.
