Coverage
========

We measure coverage with Verilator's own instrumentation on the runs of ``make test`` itself, so the suite is built and run once. ``dv/run_tests.sh`` and ``dv/unit/run_unit.sh`` build the top-level testbench and the unit testbenches with ``--coverage-line`` and ``--coverage-user``, and every run writes its own data file next to its log (``build/tb/dat/`` and ``build/unit/<unit>/coverage.dat``). The coverage counters split combinational blocks, so Verilator reports loops that the plain build does not have, and these builds turn off that warning (``UNOPTFLAT``). The synthesis build of ``make test`` stays plain and still stops on it. ``make coverage`` depends on the unit tests and the top-level runs, so it runs them first when it is called alone, and then takes every line of ``dv/tests/list.txt`` with its seed and the agu, agu_elem, coal, rtrk and st testbenches with seed 1. The data files are merged with ``verilator_coverage`` and the RTL files of ``rtl/ojv_lsu.f`` are reported. The testbench and the bound checkers are left out of the figures. The merged data, logs and the annotated sources go to ``build/cov/``.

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

A continuous assignment without ``?:`` carries no point, so boolean logic written as ``assign`` (most of the decode in ``ojv_disp``, for example) is measured by neither figure. The purely structural files ``ojv_agu.v``, ``ojv_agu_elem.v`` and ``ojv_lsu.v`` have no points at all. Expression and toggle coverage (``--coverage-expr``, ``--coverage-toggle``) would measure that logic and are not collected. A parameterized module gets one set of points per parameter set, so ``ojv_fifo`` appears five times in its counts.

Method
------

Each run's points carry the instance path of its own testbench, so a line of ``ojv_agu_contig`` seen by the agu unit testbench and by the top level would be two points. We drop the path and merge a second time, so every source point counts once and is covered when any run hits it. A run counts when it printed its pass line, exited with status 0 and left a data file. A run that fails is left out of the merge, because its counts stop at the failure, and so is a run that is missing (after a ``TEST_LIST`` run of a few tests, for example). Failed and missing runs are listed, and one that is not in ``dv/tests/known_issues.txt`` fails the target. The expected failures of ``dv/tests/expected_failures.txt`` stop on a checker error and are never merged.

The line and branch figures are parsed from ``verilator_coverage --report summary``, once over all RTL points and once per file. ``verilator_coverage --annotate`` writes each RTL file to ``build/cov/annotate/`` with the count of each point, and an unhit point is marked ``%000000``. If the tool gives no line or no branch points, or its summary cannot be parsed, the target prints ``not computed`` and fails. The last line of the run reads ``coverage line <x>% branch <y>% target 90%``.

The target fails when either figure is below 90%, when a cover property in ``dv/chk/`` was never hit, when the number of cover points in the data differs from the number of ``cover property`` statements in ``dv/chk/``, or when a run failed outside the known issues.

Exclusions
----------

No point is excluded. An exclusion goes in ``dv/coverage_waivers.txt``, one per line, as ``rtl/<file>.v:<line>`` or ``rtl/<file>.v:<first>-<last>`` followed by its reason. Every point whose line falls in the range is removed before the figures are taken, and the run prints how many points the waivers removed. A waiver without a reason fails the target.

Results
-------

The figures below come from the ``make coverage`` step of a clean-clone ``.ci/run`` on 8 cores of commit dbeb3fa. It merged 195 runs of ``make test`` (the 192 lines of ``dv/tests/list.txt`` less its two expected failures, and the five unit testbenches) in 3 s and took 46 s in all. The RTL has not changed since, but the tests have. Later commits changed ``reset_in_flight`` and added its seed 3009, added ``writes_32_in_flight`` with seeds 1 to 3 and ``random_faults`` seed 5092, raised the testbench's cycle watchdog by a round trip per element of every held ordered indexed op, gave the st checker its generation checks, made the st and agu_elem unit testbenches call their drivers once, and changed the port checker for the netlist build only. The clean-clone ``.ci/run`` of commit e6d0121, which holds all of these, passed its coverage step (README, CI time), and its figures are not in the tables below. The logic of ``ojv_agu.v`` has since moved unchanged into ``ojv_agu_link.v``, so the points of the ``ojv_agu.v`` row below now fall in that file.

.. list-table::
   :header-rows: 1

   * - File
     - Line
     - Branch
   * - ``ojv_fifo.v``
     - 100.0% (16/16)
     - 100.0% (56/56)
   * - ``ojv_secded_enc.v``
     - 100.0% (2/2)
     - 100.0% (2/2)
   * - ``ojv_secded_dec.v``
     - 100.0% (4/4)
     - no points
   * - ``ojv_ram_1r1w.v``
     - 100.0% (5/5)
     - 100.0% (20/20)
   * - ``ojv_cpl_arb.v``
     - 100.0% (15/15)
     - 100.0% (10/10)
   * - ``ojv_disp.v``
     - 100.0% (32/32)
     - 100.0% (32/32)
   * - ``ojv_ord_range.v``
     - 100.0% (16/16)
     - 100.0% (36/36)
   * - ``ojv_ord_cpl.v``
     - 100.0% (14/14)
     - 100.0% (30/30)
   * - ``ojv_ord.v``
     - 100.0% (15/15)
     - 100.0% (34/34)
   * - ``ojv_agu_porta.v``
     - 100.0% (2/2)
     - 100.0% (8/8)
   * - ``ojv_agu_contig_image.v``
     - 100.0% (19/19)
     - 100.0% (16/16)
   * - ``ojv_agu_contig.v``
     - 100.0% (4/4)
     - 100.0% (42/42)
   * - ``ojv_agu_walk.v``
     - 100.0% (7/7)
     - 100.0% (36/36)
   * - ``ojv_agu_elem_setup.v``
     - 100.0% (16/16)
     - 100.0% (56/56)
   * - ``ojv_agu_elem_walk.v``
     - 100.0% (22/22)
     - 100.0% (40/40)
   * - ``ojv_agu_elem_pipe.v``
     - 100.0% (14/14)
     - 100.0% (26/26)
   * - ``ojv_agu_elem.v``
     - no points
     - no points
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
     - 100.0% (56/56)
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
     - 100.0% (6/6)
     - 100.0% (14/14)
   * - ``ojv_xlat_rel.v``
     - 100.0% (14/14)
     - 97.7% (43/44)
   * - ``ojv_xlat_check.v``
     - 100.0% (5/5)
     - 100.0% (6/6)
   * - ``ojv_xlat.v``
     - 100.0% (6/6)
     - 100.0% (28/28)
   * - ``ojv_wdog_tick.v``
     - 100.0% (2/2)
     - 100.0% (4/4)
   * - ``ojv_rtrk.v``
     - 100.0% (14/14)
     - 100.0% (42/42)
   * - ``ojv_wb_list.v``
     - 100.0% (10/10)
     - 100.0% (16/16)
   * - ``ojv_wb_dbe.v``
     - 100.0% (8/8)
     - 100.0% (18/18)
   * - ``ojv_wb_rest.v``
     - 100.0% (5/5)
     - 100.0% (16/16)
   * - ``ojv_wb_place.v``
     - 100.0% (13/13)
     - 100.0% (24/24)
   * - ``ojv_wb_cpl.v``
     - 100.0% (6/6)
     - 96.0% (48/50)
   * - ``ojv_wb.v``
     - 100.0% (6/6)
     - 100.0% (10/10)
   * - ``ojv_st_cap_data.v``
     - 100.0% (9/9)
     - 100.0% (20/20)
   * - ``ojv_st_cap_img.v``
     - 100.0% (18/18)
     - 100.0% (30/30)
   * - ``ojv_st_cap.v``
     - 100.0% (9/9)
     - 100.0% (14/14)
   * - ``ojv_st_asm.v``
     - 100.0% (18/18)
     - 100.0% (34/34)
   * - ``ojv_st_wtrk.v``
     - 100.0% (10/10)
     - 100.0% (28/28)
   * - ``ojv_st.v``
     - 100.0% (4/4)
     - 100.0% (4/4)
   * - ``ojv_regs.v``
     - 100.0% (37/37)
     - 100.0% (28/28)
   * - ``ojv_lsu.v``
     - no points
     - no points
   * - ``total``
     - 100.0% (492/492)
     - 99.7% (1083/1086)

Both totals are above the 90% target, and no point is waived. The three branch points not hit are one in ``ojv_xlat_rel.v`` and two in ``ojv_wb_cpl.v``. Before ``ojv_xlat`` and ``ojv_wb`` were split, an earlier run left open ``ojv_xlat.v:714``, a store line that faults and is not the last line of its pass, and two branch points of ``ojv_wb.v`` that the annotated source does not mark line by line. The splits did not change the logic (``make eqy-splits``, see Formal proofs), and the per-file counts suggest the same three points, but the annotated files of this run were not compared with those of the earlier one. Store lines reach the line port only in a perform pass, which never translates again (contiguous stores carry the frames of their check and list stores read theirs from the page list), so the ``xlat`` point is unreachable while the TLB keeps its contract.

Cover points
------------

Every ``cover property`` in the bound checkers is counted with ``--coverage-user``. The counts are summed over all merged runs of the same ``make coverage`` step, and all 34 were hit.

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover point
     - Hits
   * - ``ojv_agu_chk``
     - ``c_poison``
     - 3
   * - ``ojv_agu_chk``
     - ``c_img_err``
     - 167
   * - ``ojv_agu_chk``
     - ``c_contend``
     - 519
   * - ``ojv_agu_chk``
     - ``c_abort``
     - 898
   * - ``ojv_agu_chk``
     - ``c_kill_item``
     - 1584
   * - ``ojv_agu_chk``
     - ``c_back_to_back``
     - 27329
   * - ``ojv_agu_chk``
     - ``c_fill_wait``
     - 1390
   * - ``ojv_agu_chk``
     - ``c_list_line``
     - 114224
   * - ``ojv_agu_chk``
     - ``c_list_ord``
     - 25688
   * - ``ojv_agu_chk``
     - ``c_split_piece``
     - 16637
   * - ``ojv_agu_chk``
     - ``c_restore``
     - 1286
   * - ``ojv_agu_chk``
     - ``c_dest_info``
     - 4273
   * - ``ojv_agu_coal_chk``
     - ``c_four_open``
     - 37232
   * - ``ojv_agu_coal_chk``
     - ``c_ring_full``
     - 243600
   * - ``ojv_agu_coal_chk``
     - ``c_full_line``
     - 45985
   * - ``ojv_agu_coal_chk``
     - ``c_end_item``
     - 535
   * - ``ojv_agu_coal_chk``
     - ``c_kill_held``
     - 2351
   * - ``ojv_agu_coal_chk``
     - ``c_input_stall``
     - 279691
   * - ``ojv_agu_lfill_chk``
     - ``c_fill_wait``
     - 5211
   * - ``ojv_agu_lfill_chk``
     - ``c_take``
     - 11261
   * - ``ojv_st_chk``
     - ``c_line_held``
     - 36872
   * - ``ojv_st_chk``
     - ``c_kill_in_capture``
     - 456
   * - ``ojv_st_chk``
     - ``c_kill_mask_in_flight``
     - 556
   * - ``ojv_st_chk``
     - ``c_ord_held``
     - 143409
   * - ``ojv_st_chk``
     - ``c_list_multi_slot``
     - 44623
   * - ``ojv_st_chk``
     - ``c_timeout``
     - 58
   * - ``ojv_st_chk``
     - ``c_late_b``
     - 48
   * - ``ojv_st_chk``
     - ``c_held_by_timeout``
     - 12924
   * - ``ojv_st_chk``
     - ``c_suppressed``
     - 62
   * - ``ojv_st_chk``
     - ``c_end_item``
     - 3664
   * - ``ojv_xlat_chk``
     - ``c_retry``
     - 10293
   * - ``ojv_xlat_chk``
     - ``c_abort``
     - 4292
   * - ``ojv_xlat_chk``
     - ``c_full_credits``
     - 12379
   * - ``ojv_xlat_chk``
     - ``c_kill_waiting``
     - 3923
