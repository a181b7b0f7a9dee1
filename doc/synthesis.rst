Synthesis
=========

We synthesize the full-size ``ojv_lsu`` (VLEN 512, 64 read IDs, 32 store slots) flat with the stock OpenROAD flow on ASAP7 and time the netlist at the slow corner against the 425 MHz clock (2350 ps). ``make synth`` runs it. It is not part of ``make ci``, because it needs the flow (``FLOW_HOME`` must name the ``flow`` folder of OpenROAD-flow-scripts) and a full-size run takes 35 to 100 minutes, depending on the load of the machine.

Build
-----

``make synth`` copies what the flow needs into ``build/synth``: the sources named in ``rtl/ojv_lsu_syn.f`` with ``ojv_defs.vh``, and ``syn/config.mk``, ``syn/constraints.sdc`` and ``syn/synth_report.tcl``. It then calls the flow's ``synth`` step there with ``WORK_HOME`` set to ``build/synth/flow`` and four cores, so that results, logs and reports land under ``build/synth/flow`` and nothing is written into the source tree or into ``FLOW_HOME``. Last, ``synth_report.tcl`` loads the netlist into OpenROAD through the flow's ``run`` target and writes two reports to ``build/synth/flow/reports/asap7/ojv_lsu/base``:

* ``synth_summary.rpt`` holds the cell and macro count, the area, WNS and TNS at the slow corner, the number of failing endpoints, the five worst endpoints, the worst register-to-register path and every path from an input port to an output port. ``make synth`` prints it.
* ``synth_paths_wc.rpt`` holds the same five paths in full, with slews, loads and fanout.

The target fails when a flow step fails, when a step runs longer than ``SYNTH_TIMEOUT`` (5400 s), when a line of the summary or one of the five paths is missing, or when the summary lists a path from an input port to an output port.

The file list is read from ``rtl/ojv_lsu_syn.f`` (files, include folder and the ``OJV_SYNTH_MACROS`` define), so the synthesis build never keeps its own copy of it. The main settings of ``syn/config.mk`` are:

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Setting
     - Value
     - Note
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same front end as ``make lint`` and ``make elab``
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - skips the generic ABC pass inside Yosys' ``synth``, because the flow maps to ASAP7 cells with its own ABC run afterwards
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_64x64``, ``fakeregfile_128x64``
     - the register-file macros that ``ojv_ram_macro`` instantiates
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - synthesis maps against the slow libraries
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's NLDM libraries and ``ADDITIONAL_LIBS``
     - so the macros are timed at both corners
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - ``2 2``, ``fake.*``
     - for a later layout: a 2 µm ring around each macro, and no GDS needed for the macros
   * - ``ADDER_MAP_FILE``
     - empty
     - adds stay generic logic that ABC can restructure, because mapped full and half adders are not optimized afterwards

Register-file macros
--------------------

The synthesis build defines ``OJV_SYNTH_MACROS``, so ``ojv_ram_1r1w`` hands every array of more than 4,096 bits to ``ojv_ram_macro``, which tiles it with 64-bit wide 1R1W register files. Arrays of up to 64 words take ``fakeregfile_64x64`` tiles and arrays of 65 to 128 words ``fakeregfile_128x64`` tiles; a deeper array, the page list of 1,024 entries, is split into banks of 128-word tiles with a registered bank select.

.. list-table::
   :header-rows: 1

   * - Array
     - Unit
     - Words x bits
     - Tiles
   * - Reassembly buffer
     - ``ojv_rtrk``
     - 64 x 576
     - 9 ``fakeregfile_64x64``
   * - Read descriptors
     - ``ojv_rtrk``
     - 64 x 364
     - 6 ``fakeregfile_64x64``
   * - Store data slots
     - ``ojv_st``
     - 32 x 576
     - 9 ``fakeregfile_64x64``
   * - Operand images
     - ``ojv_st``
     - 16 x 576
     - 9 ``fakeregfile_64x64``
   * - Page list
     - ``ojv_xlat``
     - 1,024 x 36
     - 8 ``fakeregfile_128x64``, one per bank

The reassembly buffer, the store data slots and the operand images carry their 64 check bits beside the data in the same word, so each takes nine tiles. With the six tiles of the read descriptors that makes 33 ``fakeregfile_64x64``, and the page list adds 8 ``fakeregfile_128x64``, which are the 41 macros of the last two runs below.

The pins of both macros in their LEF and Liberty views are ``rclk``, ``wclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wen_in``, ``waddr_in``, ``wdata_in`` and ``wmask_in``, with 6 address bits on the 64x64 macro, 7 on the 128x64 macro, and 64 data and mask bits. They match the simulation models ``syn/fakeregfile_64x64.v`` and ``syn/fakeregfile_128x64.v`` that ``make lint`` reads with the synthesis build. Note that the macros' Liberty files describe one typical corner only (0.7 V, 25 C), so the same macro timing is used at WC and BC, and OpenSTA warns that the library already exists when the BC corner reads it.

Constraints
-----------

``syn/constraints.sdc`` is the one SDC for synthesis and for a later layout.

.. list-table::
   :header-rows: 1

   * - Ports
     - Constraint
     - Value (ps)
   * - ``clk``
     - clock ``clk``, period
     - 2350
   * - every other input, ``rst_n`` included
     - ``set_input_delay -max`` / ``-min``
     - 705 / 50
   * - every output
     - ``set_output_delay -max`` / ``-min``
     - 705 / 50

Every neighbor of the block (core, VRF, TLB, AXI fabric, APB) launches and captures on ``clk`` through its own flops and some wiring, so we give it 30% of the period on each side and keep 70% for the block. A path that runs straight from an input to an output would therefore have only 40% of the period (940 ps), too little to survive layout, so the design has none (next section). The 50 ps minimum stands for the shortest delay outside the block, so that hold repair in layout also covers the port paths. The SDC has no timing exception.

Paths from input to output
--------------------------

Every output of ``ojv_lsu`` comes from a flop, apart from the gating of the valid and ready outputs by ``rst_n``, which holds them low during reset before the flops behind them have been cleared. ``synth_report.tcl`` checks this on the netlist with ``report_checks -from`` every input except ``clk`` and ``rst_n`` ``-to [all_outputs]``, unconstrained paths included. It writes the number of such paths (one per output at most) to the summary line ``synth: port-to-port paths`` and the paths below it, and ``make synth`` fails unless the number is 0. ``rst_n`` is left out because its paths to the outputs are the intended reset gating, and they are timed with the reset tree (below).

Before the check was added we searched the elaborated RTL for such paths with Yosys: after ``flatten``, the cone of every input except ``clk`` and ``rst_n`` through combinational cells only (flops and memories stop it), intersected with the outputs. It found two, both now removed:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Through
     - Removed by
   * - ``s_kill_valid``, ``s_kill_tag``
     - ``m_cpl_valid``
     - the kill filter of the completion output register
     - a pick killed in its own cycle never enters the register, and a completion in the register when its op is killed is presented and discarded by the core (review row L6)
   * - ``s_tlb_valid``
     - ``m_tlb_valid``
     - reuse of a TLB credit in the cycle of its reply
     - the credit comes back in the cycle after the reply (review row L7)

The same search from ``rst_n`` reaches 15 outputs: every valid and ready output, ``irq``, ``s_apb_pready``, and ``m_vrfa_reg``, whose select depends on the port-A grant.

We ran the search again on the RTL of this release, with the read ports of memories kept in the cone, because before Yosys's ``memory`` pass they are asynchronous and a path through one is combinational. The result was the same: no input but ``rst_n`` reaches an output, and ``rst_n`` reaches the same 15.

The synthesized netlist has no placement and therefore no wire load, and its reset tree is buffered only by ABC. The report script keeps paths that start at ``rst_n`` out of WNS, TNS and the path list, because their real buffering comes with placement, and reports their worst slack on a line of its own. Only paths that start at ``rst_n`` are left out, and a data path that runs through the same reset gates is still timed. This exception lives in the report script, not in the SDC, so layout times the reset paths in full.

Results
-------

``make synth`` was run ten times. The ninth, on the RTL of the eighth, gave the same cells, area and slacks in 54 minutes at a peak of 4.9 GB, so the table leaves it out. The tenth ran on the RTL of this release (commit 2f6b37f), in which ``ojv_disp`` also looks up a kill among the op accepted in the kill cycle, in 49 minutes at a peak of 5.0 GB beside one layout run and four simulation jobs. The first three ran on the RTL before the element engine landed: first as the flow was set up, then after each of two changes to the kill filter of the completion output. The fourth ran on the RTL with the element engine, the coalescer and the list fills, before the list-store logic of ``ojv_ord``, ``ojv_xlat`` and the page list landed. The fifth ran on the RTL with the list-store logic, and a sixth run of that same RTL gave the same figures. The seventh ran on the RTL of commit cfdcca2, with SECDED on the three arrays, both watchdogs and the complete register map, before commit 6037081 added a compare with zero to the index read-ahead limit of ``ojv_agu_elem_walk``. The eighth ran on the RTL of commit 4f2c47e, which removed the two paths from an input to an output, split five modules and changed the identification register. Earlier runs of this RTL did not finish, because they were stopped by the kernel for lack of memory or to free the machine. The first three took 14 to 19 minutes, the fourth to sixth about 35 minutes each and the seventh about 50 minutes on a loaded machine, most of it in ABC. The eighth took 98 minutes on a machine with a load average above 20 (88 minutes in the Yosys step, most of it in ABC, and 9 minutes for the report), and Yosys peaked at 4.9 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - First run
     - After the cover set
     - After the offer filter
     - With the element engine
     - With list stores
     - cfdcca2
     - 4f2c47e
     - This release (2f6b37f)
   * - Cells, macros included
     - 223,336
     - 226,282
     - 225,859
     - 472,486
     - 478,157
     - 515,172
     - 513,439
     - 514,946
   * - Macros (``fakeregfile_64x64``)
     - 26
     - 26
     - 26
     - 29
     - 29 and 8 ``fakeregfile_128x64``
     - 33 and 8 ``fakeregfile_128x64``
     - 33 and 8 ``fakeregfile_128x64``
     - 33 and 8 ``fakeregfile_128x64``
   * - Area of cells and macros
     - 35,551 µm²
     - 35,937 µm²
     - 35,849 µm²
     - 65,304 µm²
     - 68,473 µm²
     - 74,851 µm²
     - 74,675 µm²
     - 74,681 µm²
   * - WNS at WC
     - -197.9 ps
     - -105.9 ps
     - -1.3 ps
     - 0 (worst slack +36.8 ps)
     - 0 (worst slack +116.4 ps)
     - 0 (worst slack +74.7 ps)
     - 0 (worst slack +98.1 ps)
     - 0 (worst slack +11.6 ps)
   * - TNS at WC
     - -197.9 ps
     - -4,783.9 ps
     - -1.3 ps
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Failing endpoints at WC
     - 1
     - 64
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Worst slack of paths from ``rst_n`` at WC
     - +262.3 ps
     - +147.3 ps
     - +484.7 ps
     - +13.5 ps
     - +228.1 ps
     - +154.0 ps
     - +34.3 ps
     - +182.5 ps
   * - Worst register-to-register slack at WC
     - +647.3 ps
     - +515.5 ps
     - +702.4 ps
     - +36.8 ps
     - +152.5 ps
     - +110.6 ps
     - +98.1 ps
     - +11.6 ps
   * - Max slew / max capacitance violations
     - 88 / 3
     - 91 / 3
     - 101 / 5
     - 112 / 3
     - 225 / 5
     - 156 / 4
     - 266 / 5
     - 158 / 4

In the first run the one failing path ran from the kill port to the completion port within the same cycle. ``ojv_disp`` selected the killed tag's sequence number (64 to 1), formed 64 sequence distances into a kill mask, and ``ojv_cpl_arb`` selected the output tag's bit of that mask (64 to 1) to gate ``m_cpl_valid``. The interface then required that no completion is seen in the cycle of its kill, so the gate stayed combinational until the interface changed (review row L6).

The first change registers, for the completion picked into the output register, the set of held tags at or before it in dispatch order, so the output gate is one lookup of that set by ``s_kill_tag``. That moved the failure to the set itself, because the pick still depended on the kill of the same cycle through the offer filter. The second change filters offers by the registered kill only; an offer granted in the cycle of its kill reaches the output register and is suppressed there one cycle later (review row L5). After it, the kill port reaches only the output gate and the registered kill mask. The path from ``s_kill_tag`` to ``m_cpl_valid`` (a 64-to-1 select and one gate, in the 940 ps that the SDC leaves for a path from an input to an output) failed by 1.3 ps in the third run and passed in the fourth, with the same RTL on that path, so its margin is within what ABC's mapping moves from run to run.

In the fourth run the worst paths run from the op record of an ``ojv_ord`` entry into the slot registers of the coalescer (``u_agu.u_coal.slot_pcs_reg``) with +36.8 ps, and the reset fan-out has +13.5 ps. In the fifth run, on the RTL with the list-store logic and the page list of 1,024 entries in eight 128-word tiles, no endpoint fails: the worst paths run from the op record of an ``ojv_ord`` entry to the port-A register output ``m_vrfa_reg`` (+116.4 ps) and into the coalescer's slots (+152.5 ps), and the reset fan-out has +228.1 ps. The mapping moves these figures from run to run by tens of picoseconds, as the kill path shows. In the seventh run, with 576-bit arrays and the SECDED encoders and decoders, the worst endpoint is the kill path from ``s_kill_tag`` to ``m_cpl_valid`` (+74.7 ps), the worst register-to-register paths run from the registered kill mask of ``ojv_disp`` into the coalescer's slots (+110.6 ps), and the reset fan-out has +154.0 ps. The reassembly buffer, the data slots and the operand images take nine 64x64 tiles each and the read descriptors six, so the design has 33 ``fakeregfile_64x64`` and 8 ``fakeregfile_128x64``. In the eighth run, on the RTL of this release, no endpoint fails and the summary lists no path from an input to an output, so the port-to-port check of ``make synth`` passes on the full netlist. The five worst endpoints, which are also the worst register-to-register paths, run from the registered kill mask of ``ojv_disp`` into the coalescer's slots (``u_agu.u_coal.slot_pcs_reg``) with +98.1 ps. The reset fan-out has only +34.3 ps, the smallest margin it has had since the fourth run, and is still left to layout, where the reset tree is buffered. In the tenth run, on the RTL of this release, no endpoint fails and no path runs from an input to an output. The five worst endpoints run from the op record of an ``ojv_ord`` entry into the coalescer's slots with +11.6 ps, and the reset fan-out has +182.5 ps. The change of ``ojv_disp`` is on neither path, and no path through its kill lookup is among the five worst. All these figures will shrink in layout, because the netlist has no wire parasitics yet and its high-fanout nets are buffered only by ABC.

Netlist simulation
------------------

``make netlist`` runs the netlist of the last ``make synth`` (``build/synth/flow/results/asap7/ojv_lsu/base/1_2_yosys.v``, or the file that ``NETLIST`` names) in Icarus Verilog 13, with the ASAP7 cell models of the flow (the ``*RVT*.v`` files and ``empty.v`` in ``platforms/asap7/verilog/stdcell`` of ``FLOW_HOME``) and the register-file models ``syn/fakeregfile_64x64.v`` and ``syn/fakeregfile_128x64.v``. Every flop of the netlist starts at X and nothing has an initial value. The target fails when the netlist or the cell models are missing. It is not part of ``make ci``.

* ``make netlist-test`` builds the directed testbench ``dv/tb/ojv_tb_gate_test.sv`` (below) with the netlist and runs it twice on that build: as it is, where it must print ``PASS gate_test``, and with ``+corrupt``, where it must print ``FAIL gate_test``.
* ``make netlist-reset`` compiles ``dv/tb/ojv_tb_gate_reset.sv`` with the netlist. The testbench holds every input at a known value, keeps ``rst_n`` low for four cycles and then releases it. In each of the 64 cycles from the first cycle after reset it samples the 16 control outputs just before the clock edge and fails on any X or Z: ``s_disp_ready``, ``s_fence_ready``, ``m_cpl_valid``, ``m_cpl_vl_valid``, ``m_vrfa_valid``, ``m_vrfb_valid``, ``m_vrfw_valid``, ``m_tlb_valid``, ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``.

Both steps keep their build and run logs in ``build/netlist/test`` and ``build/netlist/reset`` and print their build and run times. Each Icarus build and each run fails after ``NETLIST_TIMEOUT`` (14,400 s).

Gate-level test
~~~~~~~~~~~~~~~

The top-level testbench of ``make test`` does not run on the netlist. It needs Verilator, for its classes and its reference model, and Verilator 5.052 does not build a netlist of this size: its module inliner counts the instances of a cell type once for every instance, so its work grows with the square of counts such as the 89,301 ``AO21x1``, and a build was still inlining after 74 minutes. With the cells kept out of inlining, the build stalled in scope creation instead. We therefore test the netlist with a small testbench of its own, in plain SystemVerilog that Icarus compiles (no classes, no SVA, no DPI). It instantiates ``ojv_lsu`` by its ports exactly as the reset testbench does, so the same file runs on the RTL. ``make gate-rtl`` builds it on the RTL of ``rtl/ojv_lsu_syn.f`` with the register-file models and runs it with and without ``+corrupt``, and ``make test`` includes that target, so the testbench stays correct between netlist runs.

The models sample the outputs and drive the inputs at the falling edge of the clock. A model therefore answers in the cycle in which it sees a request, and the design takes the answer at the next rising edge. No output of ``ojv_lsu`` depends on an input of the same cycle (other than ``rst_n``), so this is free of races on the RTL and on a zero-delay netlist alike. The random choices come from ``$random`` with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Model
     - Behaviour
   * - VRF
     - 128 registers of random data, with the mask pattern ``0xC3A596F03C5A69E1`` repeated in ``p2``. Ports A and B return the register exactly two cycles after the request. The write port applies its byte enables, and a write to a register that no accepted load owns fails the test.
   * - TLB
     - replies in request order, 2 to 4 cycles after the request. The two pages at VA 0x4000_0000 map to PA 0x123_0000 and 0x123_1000 with every permission, and every other page is a page fault. A fifth request without a reply fails the test.
   * - AXI
     - 8 KiB of random bytes at PA 0x123_0000. ``arready``, ``awready`` and ``wready`` are high in three cycles of four at random. Each AR gets one R beat 1 to 8 cycles later, and among the beats that are due one is picked from a random ID onward, so beats return out of order. AW and W are paired in order, and each write gets one B 1 to 8 cycles later. Memory takes the write with its B, so a read that overtakes a write it depends on sees the old bytes.
   * - Core
     - dispatches the program in order, with the op's index as its tag, commits the oldest op from the cycle after its completion, and raises ``s_fence_valid`` once every op has committed.
   * - APB
     - writes 7 to ``IRQ_ENABLE`` and reads back ``ID`` (0x4F4A5610) and ``IRQ_ENABLE`` after reset, and reads ``IRQ_STATUS`` (0) after the fence.

The program has 16 ops with SEW equal to EEW. Offsets are from VA 0x4000_0000, so offset 0xFC0 lies 64 bytes below the page boundary.

.. list-table::
   :header-rows: 1
   :widths: 8 32 12 8 40

   * - Tag
     - Op
     - Offset
     - vl
     - Purpose
   * - 0
     - ``vle64.v``
     - 0x000
     - 8
     - older load of line 0, which must not see tag 1
   * - 1
     - ``vse8.v``
     - 0x000
     - 64
     - one whole line
   * - 2
     - ``vle8.v``
     - 0x000
     - 64
     - the same bytes after the store
   * - 3
     - ``vse32.v``, LMUL 2
     - 0x0A4
     - 25
     - misaligned base, three lines
   * - 4
     - ``vle16.v``, LMUL 2
     - 0x090
     - 60
     - covers tag 3, partial last line
   * - 5
     - ``vse16.v``, masked
     - 0x0B0
     - 32
     - overlaps tag 3
   * - 6
     - ``vle64.v``
     - 0x0A8
     - 7
     - overlaps tags 3 and 5
   * - 7
     - ``vse64.v``, LMUL 2
     - 0xFD8
     - 11
     - crosses the page boundary
   * - 8
     - ``vle32.v``, LMUL 2, masked
     - 0xFC0
     - 30
     - crosses the page boundary, overlaps tag 7
   * - 9
     - ``vlse32.v``, stride 20
     - 0x0A0
     - 12
     - strided over tags 3 and 5
   * - 10
     - ``vse8.v``
     - 0x013
     - 40
     - line 0 again
   * - 11
     - ``vle64.v``
     - 0x008
     - 8
     - lines 0 and 1
   * - 12
     - ``vsse64.v``, stride 72, masked
     - 0x300
     - 6
     - elements 0 and 5 active
   * - 13
     - ``vle8.v``, LMUL 4
     - 0x2F0
     - 200
     - over tag 12, partial last line
   * - 14
     - ``vle32.v``
     - 0x1800
     - 16
     - away from every store
   * - 15
     - ``vle32ff.v``
     - 0x1FD8
     - 16
     - elements 10 and up on the faulting page, so vl is trimmed to 10

Before reset the testbench plays the program in order on its own copies of the registers and the memory, which gives the expected memory image and the expected value of every register byte. Every completion must carry a tag that was accepted and has not completed yet, no trap, ``vstart`` 0 and no vl, except for tag 15, which must carry vl 10. At a load's completion, every byte of its active elements must be in the VRF. After the fence, every op must have completed, no read, write or TLB request may be left, every byte of the memory must match the expected image, and every byte of the 128 registers must match, except the bytes of tag 15 at and above element 10, which the specification leaves free. In every cycle the 16 control outputs of the reset testbench must be known, ``irq`` must be low, and the fields of every valid output must be known. A watchdog fails the test at cycle 3,000 after reset, and a progress line is printed every 100 cycles. The first wrong value ends the run with ``FAIL gate_test:``, the cycle, the value and the value expected.

``+corrupt`` inverts byte 5 of the first R beat of the region's first line, which tag 0 then reports at its completion (``FAIL gate_test: cycle 28: tag 0 vle64.v vl 8 base 0000000040000000 completed with p17 byte 5 = c3, expected 3c`` on the RTL).

On the RTL the test takes 408 cycles after reset, with 21 ARs and 11 AWs. In four runs of ``make gate-rtl`` on the shared 8-core machine, at load averages of 15 to 26, the build took 6 to 22 s, the run 11 to 60 s and the ``+corrupt`` run 1 to 13 s, 20 to 95 s of wall time in all for about 7 s of CPU time, and Icarus stayed near 40 MB. We also ran copies of the testbench with one model broken at a time, and each one failed: a flipped bit in one W beat, a strobed byte that memory does not take, port B data with one bit flipped, port A or port B data one cycle early, the mask inverted in the testbench's own copy, a wrong translation, read data taken from the final memory image, a trim to vl 11 expected, one VRF write byte dropped, a byte of a finished load's register flipped, the data of a write to a line that no load reads inverted, and a commit that never comes (the watchdog). None of these copies is kept. One check is not reached: the design never had more than three TLB requests outstanding in this test, because the three pages stay in its page cache, so the credit limit of four was not tested here.

The cell models were tried in Icarus Verilog 13 on a small netlist of a ``DFFHQNx1_ASAP7_75t_R`` and an inverter. The flip-flops are built from UDP tables with ``$setuphold`` delayed nets. Icarus compiles all five files with messages that ``ifnone`` with an edge-sensitive path is not supported, builds the delayed nets, and over 200 random cycles the flop matched a behavioural flop. ``ojv_tb_gate_reset.sv`` passed on the RTL in Icarus (22 s).

Results
~~~~~~~

``make netlist`` was run on the netlist of the tenth ``make synth`` run (RTL of commit 2f6b37f, 514,946 cells), beside simulation jobs on the 8-core machine. Its figures come from a second run under ``/usr/bin/time``, which gave the same results as the first. The earlier netlists of the eighth and ninth runs (RTL of 4f2c47e) passed both steps as well. The progress lines of the netlist run show the same counts of completions, ARs and AWs at every 100 cycles as the RTL run.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - ``make netlist-reset``
     - passed, 16 control outputs known in each of the 64 cycles after reset
     - 73 s (Icarus build 36 s, run 37 s)
     - 5.1 GB for both steps
   * - ``make netlist-test``
     - passed: 16 ops in 408 cycles, 21 AR, 11 AW; the ``+corrupt`` run failed at cycle 28 on the flipped byte, as it must
     - 131 s (Icarus build 36 s, run 66 s, ``+corrupt`` run 29 s)
     - 5.1 GB for both steps

A copy of the reset testbench that also printed data outputs showed that the netlist really starts at X. Before the first clock edge ``s_apb_pslverr`` and ``m_cpl_tag`` were X, and after reset ``m_axi_wdata`` and ``m_vrfw_data``, which have no reset, were still X while every control output was known.

Layout size
-----------

The full design has 513,439 cells, well past the 40,000 at which a layout is still run whole. The layout runs were therefore made unit by unit from this configuration and SDC, with ``wb`` and ``st`` at reduced size, and not every unit has been run (Layout, below).

Layout
------

At about 515,000 cells the full-size block is far past the 40,000 cells that one layout run should take, and a reduced-size build of the whole block is no help: at VLEN 128 with four read IDs, four write-tracker entries and eight store slots it still synthesizes to 278,409 cells, because the address side, the op table and the tag tables do not scale with VLEN. So ``make pnr`` lays the block out unit by unit. Each run is a file ``syn/pnr/RUN.mk`` that sets the design name (``OJV_DESIGN``) and, where the unit is too large at full size, its parameters (``OJV_PARAMS``), and then reads ``syn/config.mk``. Every run uses the same sources (``rtl/ojv_lsu_syn.f``), the same flow settings and the same SDC, so each unit's ports get the same 30% input and output delays as the block's ports. That is stricter than the real neighbourhood of most unit ports, which see another unit's flops and a short wire.

A reduced size shrinks only counts and widths (VLEN, read IDs, write-tracker entries) and never a pipeline or datapath stage, so each unit is placed and routed with the structure of the product in at least one run:

.. list-table::
   :header-rows: 1

   * - Run
     - Design
     - Parameters
   * - ``disp``, ``ord``, ``xlat``, ``rtrk``, ``regs``
     - the unit
     - product
   * - ``agu_contig``, ``agu_coal``, ``agu_lfill``, ``agu_elem_rest``, ``agu_porta``
     - the parts of ``ojv_agu``
     - product
   * - ``agu_elem``
     - the element engine of ``ojv_agu``
     - VLEN 128 (61,123 cells after synthesis at VLEN 512)
   * - ``cpl_arb``
     - the completion arbiter
     - product
   * - ``wb``
     - ``ojv_wb``
     - VLEN 128, 16 read IDs
   * - ``st``
     - ``ojv_st``
     - VLEN 128, 8 write-tracker entries

The wiring of ``ojv_agu`` and ``ojv_lsu`` between these parts is in no run. ``make pnr-RUN`` runs one of them, ``make pnr`` all of them one after another. Each run copies the sources, ``syn/config.mk``, the SDC, the hold-repair hook ``syn/hold_repair.tcl`` and the two report scripts into ``build/pnr/RUN`` and calls the flow's ``finish`` target there (synthesis, floorplan with 40% utilization, placement, clock tree, global and detailed routing, fill). ``syn/pnr_report.tcl`` then loads the final database with its parasitics (extracted where the platform has extraction rules, else from the global route, as the flow's own final report does) and writes ``pnr_summary.rpt``: cells and macros without fill and tap cells, area, the number of signal nets and of those without a routed wire, and the worst setup and hold slack with their TNS at WC and at BC. ``syn/pnr_check.py`` reads that summary and the detailed router's log. It fails when the summary or the log is missing, when a summary line does not parse or a figure is missing, when a net is unrouted, when the router's last violation count is not 0, or when any worst slack is negative, and it prints the figures on two lines per run.

Hold repair
~~~~~~~~~~~

The SDC's 50 ps minimum input delay is well below the insertion delay of a unit's clock tree, so every flop and macro pin fed straight from an input port fails hold after CTS and needs a chain of hold buffers. The flow's ``repair_timing`` inserts hold buffers for at most 20% of the instances (its ``-max_buffer_percent`` default) and then stops with RSZ-0060, which fails the CTS step. That happened in two earlier runs. In ``agu_lfill`` 556 endpoints failed hold by up to 69 ps, most of them ``op_mask`` flops loaded straight from the ports, and CTS stopped after 1,106 buffers. In ``rtrk`` 4,123 endpoints failed by up to 312 ps, at the write-data pins of the descriptor RAM and at input flops, and CTS stopped after 6,359 buffers.

We therefore raise the limit for every ``repair_timing`` of the CTS and global-route steps, first to 50% and then to 100% of the instances. ``syn/hold_repair.tcl`` wraps the flow's ``repair_timing_helper`` so that it adds ``-max_buffer_percent``, and ``syn/config.mk`` names that file as the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks (``make synth`` and ``make pnr`` copy it next to the config). The limit only bounds the effort of the repair. The clock, the port delays and the rest of the flow settings stay as they were. With 50%, CTS of ``agu_lfill`` met hold with 1,598 buffers. ``rtrk`` still stopped at 50%: its AXI read data goes from the ports through one input buffer into the write data of the reassembly macros, whose clock arrives about 355 ps after the edge at the slow corner (390 ps at its flops), and after 15,899 buffers hold was still at -71.2 ps. At 100% CTS met hold with 18,205 buffers, but the detailed placement that follows the repair inside the CTS step could not place all of them (DPL-0036), so ``rtrk`` is listed as missed after these two attempts. Registering the read data before the macros would not help, because the input flops need the same chains.

The runs of ``regs``, ``cpl_arb`` and ``agu_porta`` (RTL d95127f) and of ``ord`` (RTL abfea54) were made before this change. None of them reached the old limit (``regs`` inserted 193 hold buffers, ``ord`` 4,484, ``cpl_arb`` and ``agu_porta`` none), so the new limit would not have changed them. ``disp`` ran again with the 100% limit on the RTL of 2f6b37f and inserted 1,370 hold buffers in CTS (5 in its earlier run on d95127f). Their units' files are the same on this release's RTL (``git diff`` of each unit's files against the commit it ran on is empty), so their results stand.

The kill path of xlat
~~~~~~~~~~~~~~~~~~~~~

The first ``xlat`` run, on the RTL of 4f2c47e, failed setup at CTS on paths from the kill port to the release outputs. With placement parasitics the path from ``kill_mask`` to ``sl_bmask`` took 1,123 ps of the 940 ps that the SDC leaves between an input and an output (-182.8 ps), and ``ld_valid``, ``wbe_issue_valid``, ``pchk_valid``, ``wbe_end_valid`` and ``abort_valid`` missed by 28 to 68 ps. CTS's setup repair got no further than -39.6 ps on 83 endpoints, so the run was stopped there. In ``ojv_xlat_rel`` a kill of the head item in the same cycle cleared its ``head_live``, which steered the whole release decision, so the kill went through the tag lookup, the release logic and then the fan-out of the 64-bit byte mask and the fault fields.

A change was tried outside this tree, and it is not in it, because it has not run the whole top-level list and its layout did not finish. In it the release decision takes the head as it stood before this cycle's kill (``head_held`` from ``ojv_xlat_pend``), and a kill of the head in the same cycle, looked up from the head's own tag or entry, overrules it afterwards. It pops the head and clears every valid of the release and the fault-state update, which is what the old code did for a killed head. The byte mask and the fault fields no longer depend on the kill, so the fault fields may be nonzero with their valid low in that cycle. The check queue computes its own ``head_live`` from ``head_held`` as before. Yosys (``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on the old and new ``ojv_xlat_rel``, which no make target runs) proved every register and every other output equal. What stayed unproven is the fault state behind the six fault outputs. The 65 top-level runs of the kill, fault, translation and random tests that touch ``xlat`` passed (``dv/run_tests.sh`` with a list of those lines of ``dv/tests/list.txt``), and the whole list was not run. With placement parasitics the kill paths of the second run have at least +175 ps, and CTS's setup repair ended at +2.3 ps on a path from a register to ``pchk_valid``.

Results
~~~~~~~

Every figure below is from ``make pnr-RUN`` and the output of ``syn/pnr_check.py``. Slack is the worst slack, setup / hold, with the parasitics of the final database. Time is the sum of the elapsed times of the flow steps, on a machine shared with other builds. The RTL is the commit whose files of the unit the run read.

.. list-table::
   :header-rows: 1

   * - Run
     - RTL
     - Cells
     - Area
     - WC setup / hold
     - BC setup / hold
     - DRC / unrouted
     - Time
     - Check
   * - ``make pnr-regs``
     - d95127f
     - 3,224
     - 405.9 µm²
     - +587.2 / +5.5 ps
     - +862.9 / +22.1 ps
     - 0 / 0
     - 31 min
     - pass
   * - ``make pnr-cpl_arb``
     - d95127f
     - 1,016
     - 105.7 µm²
     - +323.8 / +29.0 ps
     - +669.8 / +38.5 ps
     - 0 / 0
     - 17 min
     - pass
   * - ``make pnr-disp``
     - 2f6b37f
     - 16,787
     - 2,262.3 µm²
     - +19.5 / +47.3 ps
     - +481.3 / +32.0 ps
     - 0 / 0
     - 39 min
     - pass
   * - ``make pnr-agu_porta``
     - d95127f
     - 97
     - 10.3 µm²
     - +701.2 / +31.7 ps
     - +835.4 / +41.6 ps
     - 0 / 0
     - 9 min
     - pass
   * - ``make pnr-ord``
     - abfea54
     - 31,699
     - 4,422.2 µm²
     - +80.0 / +101.6 ps
     - +538.1 / +48.1 ps
     - 0 / 0
     - 216 min
     - pass
   * - ``make pnr-agu_lfill``
     - 4f2c47e
     - 6,757
     - 801.3 µm²
     - +777.3 / +11.6 ps
     - +865.0 / +25.6 ps
     - 0 / 0
     - 107 min
     - pass

``make pnr-agu_elem_rest`` (4f2c47e, 2,507 cells after synthesis) passed in a later session: 5,245 cells, 611.3 µm², WC +352.9 / +9.5 ps, BC +682.7 / +24.2 ps, no DRC violation or unrouted net, 13 min. The other runs of that session did not pass:

* ``make pnr-st`` (4f2c47e, 51,711 cells after synthesis) routed every net with no DRC violation in 174 min, and ended with 60,961 cells and 8,648.9 µm². It met WC setup (+23.6 ps), WC hold (+32.8 ps) and BC setup (+547.6 ps), and missed BC hold by 13.3 ps (TNS -48.6 ps). The failing paths run from the slot-address flops of ``ojv_st_cap_data`` straight into the write address of a slot macro. The macro's clock arrives 19 ps after the flop's, and its Liberty asks for 50 ps of hold against the flop's 54 ps from clock to output. The flow repairs hold after CTS and after global routing, with estimated parasitics, and not after detailed routing, so the skew of the routed clock is not covered. A hold margin in the repair (``HOLD_SLACK_MARGIN``) would be the next thing to try. The first ``st`` run had not left global routing when its session ended, so this is the second attempt, and ``st`` is listed as missed.
* ``make pnr-rtrk`` (4f2c47e, 28,143 cells after synthesis) missed in CTS in both attempts, as described under Hold repair.
* ``make pnr-wb`` (4f2c47e, 47,444 cells after synthesis) met hold in CTS with 5,593 buffers. Its detailed routing ended the first iteration with 15,695 violations and used 16.2 GB, and the out-of-memory killer stopped it in the second iteration (12,006 violations) while two other layout runs shared the machine. It has no result.
* ``make pnr-agu_elem`` at VLEN 512 (61,123 cells after synthesis) was stopped in detailed routing at 15.6 GB, and ``syn/pnr/agu_elem.mk`` now runs the element engine at VLEN 128 (31,411 cells after synthesis). That run was in detailed routing at the end of the session. ``make pnr-agu_coal`` (42,991 cells) and ``make pnr-agu_contig`` (41,941 cells) met hold in CTS and reached detailed routing (``agu_coal`` with WC setup at -8.9 ps on 46 endpoints after the repair of global routing, ``agu_contig`` with no setup violation), which ran one router at a time to keep within the memory, and both were stopped there to leave the memory to the final CI check, so they have no result.
