Mutant runs
===========

We check the tests themselves by planting one-line faults in the RTL and running the test that should catch each one. The faults are deliberate test bugs. Each is applied to a copy of ``rtl/`` under ``build/mutants/<id>/`` and never to the product, and no switch in the RTL selects them.

Drawing the table
-----------------

``dv/mutants/draw.py`` drew 30 lines once, with ``shuf`` reading a fixed random source, spread over the eight units (four each for ``disp``, ``ord``, ``agu``, ``xlat``, ``rtrk`` and ``wb``, three each for ``st`` and ``regs``). Half of them are control lines (a line that names a condition, a handshake, a state, a count, a pointer, a kill or a commit), half are data lines. Comments, declarations, port connections and bare ``begin``/``end`` lines are never drawn. A drawn line takes the first operator of this fixed list that applies to it, and only its first occurrence is changed:

.. list-table::
   :header-rows: 1

   * - Old
     - New
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``&``, ``|``
     - ``|``, ``&``
   * - ``+``, ``-``
     - ``-``, ``+``
   * - ``<``, ``>``
     - ``>=``, ``<=``
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - ``~``, ``!``
     - removed

Running the script again on the RTL of the commit that added the table gives the same 30 lines and changes. ``draw.py`` numbers the rows in the order it draws them and gives each the default test of its unit, ``unit:<unit>`` for ``agu``, ``rtrk``, ``st`` and ``secded`` and ``top:random 1`` for the others. Where another test reaches the line more directly, or the default does not catch the row, the test column of ``table.tsv`` names that test instead. ``draw.py --add N`` appends rows numbered on from the highest number in the table, so a row that left keeps its number unused, and it never redraws the existing ones.

``draw.py --add N --files FILE...`` draws the added rows from the named RTL files only. Half of the rows in those files are control lines, rounded up and counting the rows already drawn there, so a later draw over the same files makes up for a row that left. A shared module outside the eight units is a unit of its own, named after the second word of its file name (``secded`` for ``ojv_secded_enc.v``). Added draws skip the header of a ``for`` loop, because a changed step gives a loop that never ends, which does not build (``M04``, ``M32`` and ``M38``).

A row leaves the table only when its mutant does not build or its line is gone. A commit that moves a drawn line must also update the row's line number, because ``run.sh`` looks for the old text on exactly that line.

Running a row
-------------

``make mutants`` runs ``dv/mutants/run.sh`` for the rows of every unit in ``dv/mutants/units.txt``, which lists the units whose own tests pass. For each row the script copies ``rtl/``, checks that the old text is on the named line and replaces it, runs ``slang`` on the copy, then builds the row's test from the copy with the same Verilator command as ``dv/unit/run_unit.sh`` or ``dv/run_tests.sh``, with bound checkers and assertions on. We build at ``-O0`` because compile time dominates and every run is short. One job runs per core by default (``MUTANT_JOBS``). ``MUTANT_ROWS`` takes row ids separated by spaces and runs only those rows of the listed units; an id that is not among them fails the run.

Before trusting a kill, the script also builds the unmodified RTL once per testbench and runs every named test on it. A row whose test fails without the mutant is reported as unchecked.

The verdict of a run comes from the testbench alone: a ``FAIL`` line, a failed assertion or the testbench's own cycle watchdog. Every testbench that the table names bounds a run in cycles (a watchdog, and in the ``st`` testbench a cycle limit per batch of stores), so a mutant that stops progress is caught after a fixed number of cycles, however slow the machine is. The wall-clock limit of one test run (``MUTANT_TIMEOUT``, one hour) only stops a simulator that hangs inside one evaluation. It is far above the longest correct run, and a run it stops counts as no kill. An earlier limit of 120 s was reached by correct runs of ``top:random 1``, ``top:random_gather 1`` and ``unit:st`` on a loaded 8-core machine, which made ten rows unchecked.

A mutant changes one line, so nearly all of the C++ that Verilator writes for it is the same as for the unmodified build. The builds therefore compile through ccache (``OBJCACHE``) with its cache in ``build/ccache/``, keep one C++ file per split (``--output-groups 0``) and leave out the precompiled header, whose contents differ from build to build and would make every file miss. They also turn off Verilator's DFG optimizer (``-fno-dfg``). It declares its temporaries in the model's class header, which every C++ file includes, and with it 9 of the 39 rows added or removed one there and recompiled the whole testbench. Without it no row changes a header, and the C++ of a row differs from that of the unmodified build in one to eight files. Verilator then reports four word-level combinational loops of the unmodified RTL (``UNOPTFLAT``), which the mutant builds waive as the coverage build does. ``make elab`` finds no combinational loop in the RTL.

Each unmodified build is a job of its own and fills the cache for its testbench. A row starts as soon as the unmodified build of its testbench has finished, so the unit rows run while the top-level build, which is as large as the unit builds together, is still compiling. That build starts first and compiles with half of the jobs. The rows with an equivalence proof start before the others because they take longest, and each row recompiles only the few files that its line touches. Without ccache the script says so and compiles everything.

Each equivalence proof of a row joins all bits of a net into one partition (``join *`` in its ``[collect]`` section). Left to itself, eqy gives every bit of a wide net a partition of its own and runs Yosys once per partition, so nearly all of its time went to one-bit proofs of unchanged logic. Joining changes only how the matched nets are grouped. Every matched bit is still compared, and a partition still assumes equal values only on the matched nets that drive it from outside. A bit of a joined net that feeds another bit of the same net is computed inside the partition instead of being assumed equal, so a joined proof assumes less than the proof per bit, never more. As a control, ``M35.eqy`` was run against a copy of ``ojv_wb_list.v`` that flips the lowest bit of every selected piece, and it failed on the four joined partitions of ``piece``.

.. list-table::
   :header-rows: 1

   * - Row
     - Partitions, one per bit
     - Partitions, one per net
   * - ``M12``
     - 2,313
     - 204
   * - ``M35``
     - 4,333
     - 45
   * - ``M42``
     - 2,244
     - 137
   * - ``M44``
     - 7,454
     - 179

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Counts as
   * - ``KILLED``
     - the test printed ``FAIL``, an assertion fired, or the testbench cycle watchdog fired
     - passed
   * - ``EQUIVALENT``
     - the test passed and ``dv/mutants/eqy/<id>.eqy`` proves the mutant equivalent
     - passed
   * - ``WAIVED``
     - the test passed and the table gives a reason
     - passed
   * - ``SURVIVED``
     - the test passed
     - failed
   * - ``NOT-A-KILL``
     - the copy did not build, the line is gone, the run hit the wall-clock limit, or it ended without a verdict
     - failed
   * - ``UNCHECKED``
     - the named test fails on the unmodified RTL
     - failed

The last line is ``N passed, M failed``, and the target fails on any failed row.

Results
-------

The table below gives the result of every row with all eight units listed, from the ``make mutants`` step of the clean-clone ``.ci/run`` of commit e6d0121 (README, CI time). That step passed all 39 rows: 33 killed, 4 proved equivalent and the 2 waivers, so every named test also passed on the unmodified RTL. The RTL and the table have not changed since. The last column, what caught each row, comes from the earlier runs described in this chapter and was not compared with the log of that step.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Class
     - Test
     - Result
     - Caught by
   * - M01
     - disp
     - ``ojv_disp.v:466``
     - control
     - ``top:us_load 1``
     - killed
     - assertion at ``ojv_disp_chk.sv:91``
   * - M02
     - disp
     - ``ojv_disp.v:465``
     - control
     - ``top:us_load 1``
     - killed
     - assertion at ``ojv_disp_chk.sv:336``
   * - M03
     - disp
     - ``ojv_disp.v:326``
     - data
     - ``top:whole_reg 1``
     - killed
     - assertion at ``ojv_disp_chk.sv:170``
   * - M05
     - ord
     - ``ojv_ord_cpl.v:229``
     - control
     - ``top:us_store 1``
     - killed
     - cycle watchdog
   * - M06
     - ord
     - ``ojv_ord_range.v:466``
     - control
     - ``top:us_store 1``
     - killed
     - assertion ``a_chk_rsp_pending``
   * - M07
     - ord
     - ``ojv_ord_range.v:343``
     - data
     - ``top:store_load 1``
     - killed
     - testbench compare
   * - M08
     - ord
     - ``ojv_ord_range.v:476``
     - data
     - ``top:alias 1``
     - waived
     - 
   * - M09
     - agu
     - ``ojv_agu_walk.v:422``
     - control
     - ``unit:agu``
     - killed
     - testbench compare
   * - M10
     - agu
     - ``ojv_agu_walk.v:357``
     - control
     - ``unit:agu``
     - killed
     - cycle watchdog
   * - M11
     - agu
     - ``ojv_agu_walk.v:403``
     - data
     - ``unit:agu``
     - killed
     - testbench compare
   * - M12
     - agu
     - ``ojv_agu_walk.v:387``
     - data
     - ``unit:agu``
     - equivalent
     - eqy, ``M12.eqy``
   * - M14
     - xlat
     - ``ojv_xlat_check.v:156``
     - control
     - ``top:us_load 1``
     - killed
     - assertion ``a_chk_rsp_pending``
   * - M16
     - xlat
     - ``ojv_xlat_rel.v:330``
     - data
     - ``top:us_store 1``
     - killed
     - assertion ``a_valid_in_reset``
   * - M17
     - rtrk
     - ``ojv_rtrk.v:254``
     - control
     - ``unit:rtrk``
     - killed
     - cycle watchdog
   * - M18
     - rtrk
     - ``ojv_rtrk.v:211``
     - control
     - ``unit:rtrk``
     - killed
     - testbench compare
   * - M19
     - rtrk
     - ``ojv_rtrk.v:346``
     - data
     - ``unit:rtrk``
     - killed
     - testbench compare
   * - M20
     - rtrk
     - ``ojv_rtrk.v:253``
     - data
     - ``unit:rtrk``
     - killed
     - cycle watchdog
   * - M21
     - wb
     - ``ojv_wb_cpl.v:282``
     - control
     - ``top:random 1``
     - killed
     - assertion ``a_pend_ended``
   * - M22
     - wb
     - ``ojv_wb_cpl.v:326``
     - control
     - ``top:kill_meets_completion 1``
     - killed
     - testbench check (older load never completes)
   * - M23
     - wb
     - ``ojv_wb_cpl.v:288``
     - data
     - ``top:random 1``
     - killed
     - assertion ``a_queued_count``
   * - M24
     - wb
     - ``ojv_wb_cpl.v:281``
     - data
     - ``top:random 1``
     - killed
     - cycle watchdog
   * - M25
     - st
     - ``ojv_st_cap_data.v:195``
     - control
     - ``unit:st``
     - killed
     - testbench compare
   * - M26
     - st
     - ``ojv_st_cap_data.v:175``
     - control
     - ``unit:st``
     - killed
     - assertion ``a_slots_conserved``
   * - M27
     - st
     - ``ojv_st_cap_data.v:183``
     - data
     - ``unit:st``
     - killed
     - testbench compare
   * - M30
     - regs
     - ``ojv_regs.v:164``
     - data
     - ``top:apb_regs 1``
     - killed
     - assertion at ``ojv_regs_chk.sv:95``
   * - M31
     - wb
     - ``ojv_wb_place.v:181``
     - control
     - ``top:random 1``
     - waived
     - equivalent, reason in the table
   * - M33
     - xlat
     - ``ojv_xlat_rel.v:460``
     - control
     - ``top:fence 1``
     - killed
     - testbench cycle watchdog (the fence is never accepted)
   * - M34
     - agu
     - ``ojv_agu_contig_image.v:248``
     - control
     - ``unit:agu``
     - killed
     - assertion ``a_setup_no_overrun`` in ``ojv_agu_chk.sv``
   * - M35
     - wb
     - ``ojv_wb_list.v:56``
     - data
     - ``top:random_gather 1``
     - equivalent
     - eqy, ``M35.eqy``
   * - M36
     - wb
     - ``ojv_wb_cpl.v:196``
     - control
     - ``top:random 1``
     - killed
     - test watchdog (no completion for 20,000 cycles)
   * - M37
     - agu
     - ``ojv_agu_link.v:246``
     - control
     - ``unit:agu``
     - killed
     - assertion ``a_done_at_last`` in ``ojv_agu_chk.sv``
   * - M39
     - agu
     - ``ojv_agu_elem_setup.v:297``
     - control
     - ``unit:agu_elem``
     - killed
     - testbench check (the offered mask is not the pass's mask register)
   * - M40
     - agu
     - ``ojv_agu_elem_setup.v:229``
     - control
     - ``unit:agu_elem``
     - killed
     - testbench compare
   * - M41
     - agu
     - ``ojv_agu_elem_walk.v:340``
     - data
     - ``unit:agu_elem``
     - killed
     - testbench compare
   * - M42
     - st
     - ``ojv_st_wtrk.v:302``
     - control
     - ``unit:st``
     - equivalent
     - eqy, ``M42.eqy``
   * - M43
     - wb
     - ``ojv_wb_rest.v:120``
     - control
     - ``top:restore_behind_busy_agu 1``
     - killed
     - assertion ``a_rs_req_stable``
   * - M44
     - agu
     - ``ojv_agu_elem_setup.v:477``
     - data
     - ``unit:agu_elem``
     - equivalent
     - eqy, ``M44.eqy``
   * - M45
     - wb
     - ``ojv_wb_rest.v:110``
     - data
     - ``top:fence_after_killed_miss 1``
     - killed
     - testbench watchdog (the fence after a kill is never accepted)
   * - M46
     - agu
     - ``ojv_agu_elem_walk.v:266``
     - data
     - ``unit:agu_elem``
     - killed
     - testbench compare

``M25`` is caught only by the store testbench's checks that the overlap hold and the list lines were exercised at all. It slows the capture side so much that no two writes meet on a line and few list stores get through, so the kill is real but indirect. ``M27`` used to be caught the same way; since the list-store traffic was added to that testbench, its wrong capture-done timing also shows up as wrong write data.

Rows over the unit internals
----------------------------

``M38`` to ``M46`` were drawn with ``draw.py --add 8 --files`` and, after ``M38`` left, ``--add 1 --files`` over the files that no earlier row covered: the element engine (``ojv_agu_elem*.v``), the coalescer, the list fill generator, store assembly, the write tracker, the SECDED encoder and decoder, the destination restore, the double-bit-error trap and the page list. Four of the eight rows are control lines and four are data lines. The draw put no row in the coalescer, the fill generator, store assembly, the SECDED codec or the page list.

The rows were first run with ``MUTANT_ROWS`` and two jobs on a machine whose load average stood between 30 and 80 from other builds, where ``M42`` to ``M46`` were left open. All eight were then run again through ``run.sh`` with two jobs at a load average near 20, ``M42`` and ``M44`` once more with their eqy configurations, and ``M45`` once more with its new test. The table above gives the results of those runs. Their baseline builds passed every named test on the unmodified RTL (``unit:agu_elem``, ``unit:st``, ``top:restore_behind_busy_agu 1``, ``top:pm_g6_restore_info_cleared 1`` and, after ``M45`` was given its new test, ``top:fence_after_killed_miss 1``).

Before those runs the top-level testbench did not build on this RTL. The bound checker of ``wb`` still named four registers (``s2_dbe_reg``, ``s2_err_elem_reg``, ``err_valid_reg`` and ``err_elem_reg``) at the top of ``ojv_wb``, where the split had moved them into ``ojv_wb_place`` and ``ojv_wb_cpl``. The checker now takes them from those modules.

``M39`` (entry 0 offered to the fill generator whenever it is valid) survived the first ``unit:agu_elem``, because the testbench's stand-in for the fill generator did not look at what it was offered. The testbench now checks that the generator takes every live load pass exactly once before the pass's last beat, with the value of its mask register, as the unit interface requires, and ``run.sh`` reports the row killed by that check. ``M40`` and ``M41`` are killed by wrong pieces.

``M46`` (the group end of a walk of up to four fields) keeps the walker on the first group of every pass whose fields fit in one group. The walker goes on sending beats and never takes the next pass, so the testbench's idle watchdog never fired, and the failures the run had found were lost in the simulator's output buffer when the wall-clock limit stopped it. The testbench now also ends a run when an offered pass has waited 50,000 cycles without being taken, and it flushes each failure line as it prints it. With both, ``run.sh`` reports ``M46`` killed by wrong pieces from the first pass on, and the new watchdog ended that run after about 6 s of wall time.

``M42`` (``st``, the default of the write tracker's done pick) survived ``unit:st`` and is proved equivalent by ``dv/mutants/eqy/M42.eqy``. The default reaches ``done_ent_reg`` only in a cycle in which no store is done, and the only reader of ``st_done_ent``, the op table in ``ojv_ord``, uses it only while ``st_done_valid`` is high. The proof cuts the tracker's two done registers open with ``expose -evert-dff``, so both designs see the same register values, and compares their next values through ``dv/mutants/eqy/ojv_st_wtrk_view.v``, which hides the next entry number where the next done bit is low. Every other register and output of the tracker is compared as it is. The earlier eqy run stopped after 25 minutes because the sat strategy does not finish on the entry writes of the 32 tracker entries. Here sat is stopped after 30 s per partition and the rest goes to ``abc pdr``, which proves such a partition in about 5 s. It took 4 min 32 s on two jobs, with 2 of its 2,244 partitions proved by ``abc pdr``, and ``run.sh`` reports the row equivalent. With one partition per net (Running a row above) it has 137 partitions, of which two (the next line and strobes of the tracker entries) go to ``abc pdr``, and it took 3 min 16 s in ``make mutants`` on two cores beside the other rows. In a first version, which left the done bit matched, sat found the view and ``ended_next`` not equivalent, because eqy then cut the pick off from its valid bit, so the done bit is now unmatched as well.

``M43`` (``wb``, the restore request counted as taken when it is valid or when the AGU is ready) survived ``gather_trap_vd_is_vs2 1``, where the AGU is idle when the request comes. ``pm_g5_restore_with_fill 1`` and ``gather_fault_with_fill 1`` also passed on a copy with the mutant, because the AGU was free again by the time the trap reached the head of the completion queue. The new top-level test ``restore_behind_busy_agu`` puts twelve LMUL-8 ``vle64`` behind a gather that traps, and holds the beats of the gather's lower lines 30 to 105 cycles, so the restore request comes while the AGU is still busy and must stay up. It passes on the unmodified RTL, and on ``M43`` the request drops after one cycle and the ``wb`` checker's assertion ``a_rs_req_stable`` fires.

``M44`` (``agu``, the reset value of the setup entries' prep bits) survived ``unit:agu_elem`` and is proved equivalent by ``dv/mutants/eqy/M44.eqy``. A prep bit is read only together with its entry's valid bit, and an entry clears it when it takes a pass, so the reset value never reaches a valid entry. The proof works on ``ojv_agu_elem_setup`` alone (the earlier run over the whole element engine did not finish partitioning in 20 minutes). It cuts the entries' valid and prep registers open as for ``M42`` and compares their next values through ``dv/mutants/eqy/ojv_agu_elem_setup_view.v``, which hides the prep bit of an entry that will not be valid. It took 13 min on two jobs beside other runs, with 3 of its 7,454 partitions proved by ``abc pdr``, and ``run.sh`` reports the row equivalent. With one partition per net it has 179 partitions, of which three (the next index, mask and record of the entries) go to ``abc pdr``, and it took 4 min 38 s in ``make mutants`` on two cores beside the other rows.

Cutting a register open is sound here only because every read of it is qualified by its valid bit, and eqy does not check that. The RTL shows it for both rows: ``done_ent_reg`` drives only ``st_done_ent``, and ``e_prep_reg`` is read only in ``e0_ready``, together with ``e_valid_reg[0]``, and in its own next value.

``M45`` (``wb``, a tag's restore flag set instead of cleared when the tag is killed) survived ``pm_g6_restore_info_cleared 1``, which kills nothing. With the mutant every killed tag stays flagged until it completes again, so ``wb`` never reports itself idle and no fence is accepted after a kill. ``fence_after_killed_miss 1`` fences after a kill, and on a copy with the mutant it stopped on the testbench watchdog (no completion for 20,000 cycles), so the row now names that test. The test passes on the unmodified RTL, and ``run.sh`` reports the row killed by that watchdog.

Rows that left the table
------------------------

``M38`` (``rtl/ojv_wb_dbe.v`` line 111, ``k = k + 1`` to ``k = k - 1`` in a loop over the pieces) does not build: Yosys stops with ``rtl/ojv_wb_dbe.v:111:5: error: unroll limit of 4000 exhausted`` on a copy with the mutant and reads the unmodified file without error. ``slang -q`` accepted it, and the top-level run hit the wall-clock limit, so the row left the table and added draws now skip loop headers.

``M32`` (``rtl/ojv_ord.v``, ``j = j + 1`` to ``j = j - 1`` in the overlap loop), drawn with ``M31`` to ``M35`` by ``draw.py --add 5``, does not build: Yosys elaboration stops with ``unroll limit of 4000 exhausted`` as for ``M04``. The mutant step's ``slang -q`` accepted it and the simulation hung until the wall-clock limit, which is no kill, so the row left the table.

``M04`` (``rtl/ojv_disp.v`` line 175, ``i = i + 1`` to ``i = i - 1`` in the kill-mask loop) does not build. slang stops with ``rtl/ojv_disp.v:175:5: error: unroll limit of 4000 exhausted``, and Yosys elaboration fails the same way. Verilator accepted it, and the simulation then looped inside one evaluation until the wall-clock limit, so the slang step was added to every mutant build.

The store-slot change and later the slot lookup of list lines moved the lines of ``M25``, ``M26`` and ``M27`` in ``rtl/ojv_st_cap.v``; the image read in the request cycle moved them again, to 493, 473 and 481. Their text is unchanged, so only the line numbers were updated.

``M13`` (``rtl/ojv_xlat.v``, reset value of ``line_tail_reg``) and ``M15`` (``rtl/ojv_xlat.v``, reset value of ``chk_live_reg``) left the table when the pending-translation logic of the line queue and the check queue moved into ``rtl/ojv_xlat_pend.v``, which both queues now instantiate. Neither register exists in ``ojv_xlat.v`` any more, so both lines are gone. The same change and the load page-check change before it moved the lines of ``M05`` to ``M12``, ``M14`` and ``M16`` with their text unchanged, so only their line numbers were updated. The new file has no row yet; ``draw.py --add`` can add rows for it.

The split of ``ojv_xlat``, ``ojv_st_cap`` and ``ojv_agu_contig`` into smaller modules moved the lines of seven rows: ``M14`` to ``ojv_xlat_check.v``, ``M16`` and ``M33`` to ``ojv_xlat_rel.v``, ``M25`` to ``M27`` to ``ojv_st_cap_data.v`` and ``M34`` to ``ojv_agu_contig_image.v``. Their file and line were updated. The formatter realigned the short register blocks of the new files, so the old and new text of ``M14`` and ``M33`` lost the padding before ``<=``, and only that spacing was updated. After the move the old text of all 31 rows was found on its named line, and the moved rows were run again in the ``make mutants`` step given under Results. The change of the kill path in ``ojv_xlat_rel`` moved ``M14`` to line 156, ``M16`` to line 330 and ``M33`` to line 460 with their text unchanged, and the three rows were run again and killed by the same checks as before (``a_chk_rsp_pending``, ``a_valid_in_reset`` and the ``fence 1`` watchdog).

Moving the pass routing and the output muxes of ``ojv_agu`` into ``ojv_agu_link`` moved ``M37`` to ``rtl/ojv_agu_link.v`` line 246 with its text unchanged. Run again alone (``MUTANT_ROWS="M37"``), it is killed by the assertion ``a_done_at_last`` in ``ojv_agu_chk.sv``, in the same cycle as on the RTL before the move.

SECDED on the reassembly buffer and the read watchdog moved the lines of ``M17`` to ``M24`` and ``M31`` in ``rtl/ojv_rtrk.v`` and ``rtl/ojv_wb.v``, and carrying the element size of contiguous load lines to ``wb`` moved ``M09`` to ``M12``, ``M14``, ``M16``, ``M33`` and ``M34``. Only their line numbers were updated, and for ``M31`` the spacing of its old and new text, which the formatter realigned. ``M31`` stays equivalent for the same reason, with the line in stage 2 now loaded from the decode stage.

The split of ``ojv_wb`` and ``ojv_ord`` moved ``M21`` to ``M24`` and ``M36`` to ``rtl/ojv_wb_cpl.v``, ``M31`` to ``rtl/ojv_wb_place.v``, ``M06`` to ``M08`` to ``rtl/ojv_ord_range.v`` and ``M05`` to ``rtl/ojv_ord_cpl.v``, and moving the read watchdog's tick counter into ``ojv_wdog_tick`` moved ``M17`` to ``M20`` up by a few lines in ``rtl/ojv_rtrk.v``. Their text is unchanged, except the spacing of ``M05``'s old and new text, which the formatter realigned in the smaller allocation block. Each moved row's old text was checked on its new line, and the rows were run again in the ``make mutants`` step given under Results.

Survivors
---------

``M31`` (``wb``, the stage-2 live bit kept on a kill) is waived with the reason in the table, which makes two waivers with ``M08``. It survived ``random 1``, ``random_kills 1``, ``kill_last_beat_reuse 1``, ``pm_g9_list_beat_in_kill_window 1`` and ``random_gather 2``, and the ``kill`` proof of ``make formal`` passed on a copy with the mutant.

``M35`` (``wb``, the default of a piece before the group select) is proved equivalent by ``dv/mutants/eqy/M35.eqy``: the group register only names existing groups, so the default is always overwritten. The proof took 3 min 27 s on two jobs.

``M33`` (``xlat``, ``fault_valid_reg`` set at reset) survived ``random 1``, because a random run never waits for the fence, and is caught by ``fence 1``.

``M08`` (``ord``, default of ``chk_store_next``) is waived, with the reason in the table. It is equivalent on every reachable state, but the argument needs an invariant of the RTL (the age matrix has no cycle), and eqy works on matched partitions from an arbitrary state, so it cannot see it. ``M15`` was waived for the same kind of reason until it left the table.

``M12`` (``agu``, the element field of an end item set to all ones instead of zero) is proved equivalent by ``dv/mutants/eqy/M12.eqy``. The unit interface leaves every field of an end item but its kind, last, entry, tag and fault-only-first bits undefined, and ``xlat`` never reads the element of an end item. The proof cuts the walker's item-kind and element registers open with ``expose -evert-dff``, so both designs see the same register values, and compares their next values through ``dv/mutants/eqy/ojv_agu_walk_view.v``, which hides the next element where the next item is an end item. Every other register and output of the walker is compared as it is. A control run with the element of line items changed (``line_elem + 1``) fails the same proof.

``M22`` (``wb``, ``out_killed`` true on every kill) survived its first test. It drops the completion held in the writeback output register whenever any kill arrives, including the completion of an older op that the kill does not remove, and ``random_kills`` with seeds 1 to 3, ``kill_inflight``, ``kill_arready_low``, ``store_tag_reuse``, ``reset_traffic`` and ``random_quick`` 2 all passed with it. The new top-level test ``kill_meets_completion`` sweeps a kill of a younger load across the older load's completion for 200 rounds and kills it, so the row now names that test.

``M28`` (``regs``, a pop of the empty error log sets the overflow flag instead of clearing it) survived ``apb_regs``, which never popped an empty log. ``apb_regs`` now pops the empty log and clears the counters before it checks that every status register reads zero, and kills it.

``M28`` and ``M29`` left the table when the register map was completed, because their lines are gone. A pop of the empty log no longer touches the overflow flag (the flag is now a copy of ``IRQ_STATUS`` [1]), and the status bits are set through a per-cycle set vector instead of ``irq_status_next``. Both were killed in the earlier runs. ``M30`` moved to line 164. Run again alone after the move, it is killed by the read-data stability assertion at ``ojv_regs_chk.sv:95``.

The kill lookup of the op being accepted lengthened ``rtl/ojv_disp.v`` and moved ``M01``, ``M02`` and ``M03`` to lines 466, 465 and 326. Their text is unchanged, so only the line numbers were updated. Run again alone (``MUTANT_ROWS`` set to the three rows), each was killed, ``M02`` now first by the reference decode check at ``ojv_disp_chk.sv:336``.

Run time
--------

``M36`` and ``M37`` were drawn with ``draw.py --add 2`` after ``M28`` and ``M29`` had left the table, from the RTL with SECDED, both watchdogs and the register map, to bring the table back above 30 rows.

``make mutants`` of the 39 rows took 35 min 12 s of wall time on two cores (``taskset -c 0,1``, two jobs, an empty cache), with 63 min of user and 4.5 min of system CPU time, and gave 39 passed, 0 failed. The unmodified top-level build took 525 s at ``-O0`` on one compile job while the other core built the unit testbenches and ran their tests. A top-level row then took 50 to 70 s (``slang``, Verilator, the few changed files, the link and the test run). The equivalence proofs took 44 s (``M12``), 66 s (``M35``), 196 s (``M42``) and 278 s (``M44``) beside the other rows. At ``-O0`` the correct runs of ``top:random 1`` and ``top:random_gather 1`` took 94 s and 79 s, and ``unit:rtrk`` and ``unit:st`` 69 s and 47 s, on those two shared cores. In an earlier whole clean-clone ``.ci/run`` on two cores, before these changes and of a commit that was not recorded, the step took 64 of its 98 minutes. In the clean-clone ``.ci/run`` of commit e702d9b on two cores, which has these changes, the step took 1,984 s (README, CI time).
