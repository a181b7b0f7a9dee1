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

``make synth`` was run eleven times. The ninth, on the RTL of the eighth, gave the same cells, area and slacks in 54 minutes at a peak of 4.9 GB, so the table leaves it out. The tenth ran on the RTL of commit 2f6b37f, in which ``ojv_disp`` also looks up a kill among the op accepted in the kill cycle, in 49 minutes at a peak of 5.0 GB beside one layout run and four simulation jobs. The eleventh ran on the RTL of this release (commit 3352fee), with the coalescer's skid change, the kill path change of ``ojv_xlat_rel`` and the AGU's own logic moved into ``ojv_agu_link`` (Layout), in 50 minutes at a peak of 4.9 GB beside layout runs and a simulation soak. The first three ran on the RTL before the element engine landed: first as the flow was set up, then after each of two changes to the kill filter of the completion output. The fourth ran on the RTL with the element engine, the coalescer and the list fills, before the list-store logic of ``ojv_ord``, ``ojv_xlat`` and the page list landed. The fifth ran on the RTL with the list-store logic, and a sixth run of that same RTL gave the same figures. The seventh ran on the RTL of commit cfdcca2, with SECDED on the three arrays, both watchdogs and the complete register map, before commit 6037081 added a compare with zero to the index read-ahead limit of ``ojv_agu_elem_walk``. The eighth ran on the RTL of commit 4f2c47e, which removed the two paths from an input to an output, split five modules and changed the identification register. Earlier runs of this RTL did not finish, because they were stopped by the kernel for lack of memory or to free the machine. The first three took 14 to 19 minutes, the fourth to sixth about 35 minutes each and the seventh about 50 minutes on a loaded machine, most of it in ABC. The eighth took 98 minutes on a machine with a load average above 20 (88 minutes in the Yosys step, most of it in ABC, and 9 minutes for the report), and Yosys peaked at 4.9 GB.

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
     - 2f6b37f
     - This release (3352fee)
   * - Cells, macros included
     - 223,336
     - 226,282
     - 225,859
     - 472,486
     - 478,157
     - 515,172
     - 513,439
     - 514,946
     - 513,629
   * - Macros (``fakeregfile_64x64``)
     - 26
     - 26
     - 26
     - 29
     - 29 and 8 ``fakeregfile_128x64``
     - 33 and 8 ``fakeregfile_128x64``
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
     - 74,713 µm²
   * - WNS at WC
     - -197.9 ps
     - -105.9 ps
     - -1.3 ps
     - 0 (worst slack +36.8 ps)
     - 0 (worst slack +116.4 ps)
     - 0 (worst slack +74.7 ps)
     - 0 (worst slack +98.1 ps)
     - 0 (worst slack +11.6 ps)
     - 0 (worst slack +125.1 ps)
   * - TNS at WC
     - -197.9 ps
     - -4,783.9 ps
     - -1.3 ps
     - 0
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
     - +126.6 ps
   * - Worst register-to-register slack at WC
     - +647.3 ps
     - +515.5 ps
     - +702.4 ps
     - +36.8 ps
     - +152.5 ps
     - +110.6 ps
     - +98.1 ps
     - +11.6 ps
     - +125.1 ps
   * - Max slew / max capacitance violations
     - 88 / 3
     - 91 / 3
     - 101 / 5
     - 112 / 3
     - 225 / 5
     - 156 / 4
     - 266 / 5
     - 158 / 4
     - 259 / 2

In the first run the one failing path ran from the kill port to the completion port within the same cycle. ``ojv_disp`` selected the killed tag's sequence number (64 to 1), formed 64 sequence distances into a kill mask, and ``ojv_cpl_arb`` selected the output tag's bit of that mask (64 to 1) to gate ``m_cpl_valid``. The interface then required that no completion is seen in the cycle of its kill, so the gate stayed combinational until the interface changed (review row L6).

The first change registers, for the completion picked into the output register, the set of held tags at or before it in dispatch order, so the output gate is one lookup of that set by ``s_kill_tag``. That moved the failure to the set itself, because the pick still depended on the kill of the same cycle through the offer filter. The second change filters offers by the registered kill only; an offer granted in the cycle of its kill reaches the output register and is suppressed there one cycle later (review row L5). After it, the kill port reaches only the output gate and the registered kill mask. The path from ``s_kill_tag`` to ``m_cpl_valid`` (a 64-to-1 select and one gate, in the 940 ps that the SDC leaves for a path from an input to an output) failed by 1.3 ps in the third run and passed in the fourth, with the same RTL on that path, so its margin is within what ABC's mapping moves from run to run.

In the fourth run the worst paths run from the op record of an ``ojv_ord`` entry into the slot registers of the coalescer (``u_agu.u_coal.slot_pcs_reg``) with +36.8 ps, and the reset fan-out has +13.5 ps. In the fifth run, on the RTL with the list-store logic and the page list of 1,024 entries in eight 128-word tiles, no endpoint fails: the worst paths run from the op record of an ``ojv_ord`` entry to the port-A register output ``m_vrfa_reg`` (+116.4 ps) and into the coalescer's slots (+152.5 ps), and the reset fan-out has +228.1 ps. The mapping moves these figures from run to run by tens of picoseconds, as the kill path shows. In the seventh run, with 576-bit arrays and the SECDED encoders and decoders, the worst endpoint is the kill path from ``s_kill_tag`` to ``m_cpl_valid`` (+74.7 ps), the worst register-to-register paths run from the registered kill mask of ``ojv_disp`` into the coalescer's slots (+110.6 ps), and the reset fan-out has +154.0 ps. The reassembly buffer, the data slots and the operand images take nine 64x64 tiles each and the read descriptors six, so the design has 33 ``fakeregfile_64x64`` and 8 ``fakeregfile_128x64``. In the eighth run, on the RTL of this release, no endpoint fails and the summary lists no path from an input to an output, so the port-to-port check of ``make synth`` passes on the full netlist. The five worst endpoints, which are also the worst register-to-register paths, run from the registered kill mask of ``ojv_disp`` into the coalescer's slots (``u_agu.u_coal.slot_pcs_reg``) with +98.1 ps. The reset fan-out has only +34.3 ps, the smallest margin it has had since the fourth run, and is still left to layout, where the reset tree is buffered. In the tenth run, on the RTL of 2f6b37f, no endpoint fails and no path runs from an input to an output. The five worst endpoints run from the op record of an ``ojv_ord`` entry into the coalescer's slots with +11.6 ps, and the reset fan-out has +182.5 ps. The change of ``ojv_disp`` is on neither path, and no path through its kill lookup is among the five worst. All these figures will shrink in layout, because the netlist has no wire parasitics yet and its high-fanout nets are buffered only by ABC. In the eleventh run, on the RTL of this release, no endpoint fails and no path runs from an input to an output. The five worst endpoints again run from the op record of an ``ojv_ord`` entry into the coalescer's slots, now with +125.1 ps, and the reset fan-out has +126.6 ps. None of the changes is on those paths, so the gain over the tenth run is again the spread of the mapping.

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

``make netlist`` was run on the netlist of the eleventh ``make synth`` run (RTL of this release, commit 3352fee, 513,629 cells), under ``/usr/bin/time`` beside a layout run on the 8-core machine. It passed both steps in 4 min 39 s at a peak of 5.1 GB, with the same results as on the tenth run's netlist: the 16 control outputs known in each of the 64 cycles after reset, the 16 ops completed in 408 cycles with 21 ARs and 11 AWs, and the ``+corrupt`` run failing at cycle 28. The table below gives the step times of the tenth run's netlist (RTL of commit 2f6b37f, 514,946 cells), from a second run under ``/usr/bin/time`` that gave the same results as the first. The earlier netlists of the eighth and ninth runs (RTL of 4f2c47e) passed both steps as well. The progress lines of the netlist run show the same counts of completions, ARs and AWs at every 100 cycles as the RTL run.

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

The full design has 513,629 cells, well past the 40,000 at which a layout is still run whole. The layout is therefore made unit by unit from this configuration and SDC, with ``wb``, ``st`` and the AGU's element engine at reduced size (Layout, below).

Layout
------

At about 515,000 cells the full-size block is far past the 40,000 cells that one layout run should take, and a reduced-size build of the whole block is no help: at VLEN 128 with four read IDs, four write-tracker entries and eight store slots it still synthesizes to 278,409 cells, because the address side, the op table and the tag tables do not scale with VLEN. So ``make pnr`` lays the block out unit by unit. Each run is a file ``syn/pnr/RUN.mk`` that sets the design name (``OJV_DESIGN``) and, where the unit is too large at full size, its parameters (``OJV_PARAMS``), and then reads ``syn/config.mk``. Every run uses the same sources (``rtl/ojv_lsu_syn.f``), the same flow settings and the same SDC, so each unit's ports get the same 30% input and output delays as the block's ports. That is stricter than the real neighbourhood of most unit ports, which see another unit's flops and a short wire. Two runs add a floorplan setting of their own, described below: ``agu_link`` sets its die, and ``rtrk`` places its macros.

A reduced size shrinks only counts and widths (VLEN, read IDs, write-tracker entries) and never a pipeline or datapath stage, so each unit is placed and routed with the structure of the product in at least one run:

.. list-table::
   :header-rows: 1

   * - Run
     - Design
     - Parameters
   * - ``disp``, ``ord``, ``xlat``, ``rtrk``, ``regs``
     - the unit
     - product
   * - ``agu_contig``, ``agu_coal``, ``agu_lfill``, ``agu_elem_rest``, ``agu_porta``, ``agu_link``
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

``ojv_agu`` holds only its parts and the wires between them, because its own logic (pass routing, check flags, the line-stream, image-read and fill muxes) sits in ``ojv_agu_link``, which has a run of its own. ``ojv_lsu`` holds the wiring between the units and one gate, the AND of the units' idle signals that forms ``s_fence_ready``. That wiring and that gate are in no run.

``make pnr-RUN`` runs one layout. ``make pnr`` runs all of them one after another, goes on when one fails, prints the check result of every run at the end and fails if any run did not pass. Each run copies the sources, ``syn/config.mk``, the SDC, the timing-repair hook ``syn/hold_repair.tcl``, the macro placement script ``syn/macro_grid.tcl`` and the two report scripts into ``build/pnr/RUN`` and calls the flow's ``finish`` target there (synthesis, floorplan with 40% utilization, placement, clock tree, global and detailed routing, fill). ``syn/pnr_report.tcl`` then loads the final database with its parasitics (extracted where the platform has extraction rules, else from the global route, as the flow's own final report does) and writes ``pnr_summary.rpt``: cells and macros without fill and tap cells, area, the number of signal nets and of those without a routed wire, and the worst setup and hold slack with their TNS at WC and at BC. ``syn/pnr_check.py`` reads that summary and the detailed router's log. It fails when the summary or the log is missing, when a summary line does not parse or a figure is missing, when a net is unrouted, when the router's last violation count is not 0, or when any worst slack is negative, and it prints the figures on two lines per run. A run that stops in the flow, or runs past ``PNR_TIMEOUT`` (4 hours), has no check result and fails.

Detailed routing takes most of a run's memory: 6 GB for ``disp`` (2,232 µm² of cells) and 15 GB for ``agu_contig`` (6,513 µm²). A machine with 24 GB therefore routes one of the large units at a time, and ``make pnr`` never runs two.

Hold repair
~~~~~~~~~~~

The SDC's 50 ps minimum input delay is well below the insertion delay of a unit's clock tree (about 390 ps at the slow corner in ``ojv_rtrk``), so every flop and macro pin fed straight from an input port fails hold after CTS and needs 250 to 350 ps of hold buffering. The platform marks every ``xp67`` cell don't-use, which leaves the flow's hold repair only ``BUFx2``, about 13 ps at the fast corner. With it the units with wide inputs filled up with buffer chains: ``rtrk`` needed 18,205 of them and its detailed placement could not place them, ``ord`` took 4,484 and ``disp`` 1,370.

``syn/hold_repair.tcl`` is the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hook. It wraps the flow's ``repair_timing_helper`` so that each repair runs in two steps: setup with the platform's cell set, then hold with the library's delay buffers (``HB1xp67`` to ``HB4xp67``) allowed for that step alone. The resizer picks its hold buffer by delay per area, which gives ``HB4xp67``, about 34 ps at the fast corner for the area of a ``BUFx4``, twice the delay per area of ``BUFx2``. The hook also lets each repair insert as many buffers as the design has instances, instead of the default 20%, because with the default CTS stopped with RSZ-0060 in ``agu_lfill`` and ``rtrk``. That limit bounds only the repair effort. With the delay buffers ``rtrk`` takes 5,850 hold buffers in CTS, ``ord`` 724, ``agu_lfill`` 576 (1,598 before) and ``disp`` 5.

``syn/config.mk`` also sets ``SETUP_SLACK_MARGIN`` and ``HOLD_SLACK_MARGIN`` to 20 ps, so that both repairs aim 20 ps past zero slack. They run on estimated parasitics, and in earlier runs the routed design lost up to 10 ps of setup (``agu_coal``) and 13 ps of BC hold (``st``, where the routed clock of a slot macro arrived later than the estimate) after the last repair. The margins only make the repair work harder. The clock, the port delays, the corners and the checks are unchanged.

Floorplans of agu_link and rtrk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ojv_agu_link`` has 2,848 ports and only a few hundred cells of logic, so at 40% utilization its die perimeter is far too short for the pins (PPL-0024 asked for 274 µm). ``syn/pnr/agu_link.mk`` sets an 80 µm square die with a 2 µm core margin instead of the utilization.

In ``rtrk`` the macro placer put the 15 register-file macros along the die edge, among the 2,149 ports, and detailed placement in CTS could not fit 94 port and hold buffers between them (DPL-0036). ``syn/macro_grid.tcl``, the run's ``MACRO_PLACEMENT_TCL``, places every macro of a run in rows at the centre of the core, in name order, with an 8 µm channel west of each macro, where the register-file macros have all their pins, and one between rows. ``rtrk`` uses two rows of eight. With it, placement, CTS and global routing completed with every buffer placed, but detailed routing stopped at once on nets that it could not route at the west pins of the macros (DRT-0255, Results). The macro positions are aligned to the placement rows and sites, not to the routing tracks of the pins' layer, which is the likely cause.

The kill path of xlat
~~~~~~~~~~~~~~~~~~~~~

The first ``xlat`` run failed setup at CTS on paths from the kill port to the release outputs. With placement parasitics the path from ``kill_mask`` to ``sl_bmask`` took 1,123 ps of the 940 ps that the SDC leaves between an input and an output (-182.8 ps), and CTS's setup repair got no further than -39.6 ps. In ``ojv_xlat_rel`` a kill of the head item in the same cycle cleared its ``head_live``, which steered the whole release decision, so the kill went through the tag lookup, the release logic and then the fan-out of the 64-bit byte mask and the fault fields.

The release decision now takes the head as it stood before this cycle's kill (``head_held`` from ``ojv_xlat_pend``). A kill of the head in the same cycle, looked up from the head's own tag or entry, overrules it afterwards: it pops the head and clears every valid of the release and the fault-state update, which is what the old code did for a killed head. The byte mask and the fault fields no longer depend on the kill, so the fault fields may be nonzero with their valid low in that cycle. The check queue forms its own ``head_live`` from ``head_held``. Yosys (``equiv_make``, ``equiv_simple`` and ``equiv_induct`` of the old and new ``ojv_xlat_rel``, with each data output masked by its valid in a wrapper that no make target runs) proved every register and every output equal, and without the mask every register, every valid and ready and ``sl_bmask`` equal. Of the paths from the kill ports only seven reach an output now, all of them valids, and the ``xlat`` layout passes (Results).

The skid of the coalescer
~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path of the earlier ``agu_coal`` runs (-19.0 ps WC setup after routing) ended at the coalescer's skid register, which was loaded only when the beat register could not take the beat, so its enable carried the whole placement decision (hit matrix, take, ``beat_done``). The skid is read only while its valid bit is set, and that bit is set only in a cycle that loads it, so it now loads every accepted beat. After global routing the run had +8.0 ps of WC setup, on paths into the slot registers (``slot_pcs_reg``), but the routed run misses WC setup by 26.8 ps (TNS -3,651.5 ps) on paths from the ``kill_mask`` input port through the kill of the held beat and the placement decision into those registers. The input's 30% delay leaves that logic 1,645 ps, where in the block the kill mask comes from a flop of ``ojv_disp``. Taking the kill of the beat off the placement decision, and applying it to the slots it writes afterwards, as was done in ``xlat``, would be the next attempt; it is not in this tree.

Results
~~~~~~~

Every figure below is from ``make pnr-RUN`` (or, for a run continued after a stop, the same flow steps and checks in its build folder) and the output of ``syn/pnr_check.py``, with the flow settings of this tree. Slack is the worst slack, setup / hold, with the parasitics of the final database. Time is the sum of the elapsed times of the flow steps, on the 8-core machine shared with other layout runs, ``make synth`` and simulation, so it says little about a run alone. The RTL of each run is that of this tree: the unit's files are the same at commit 3352fee.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area
     - WC setup / hold
     - BC setup / hold
     - DRC / unrouted
     - Time
     - Check
   * - ``make pnr-regs``
     - 3,182
     - 407.2 µm²
     - +441.1 / +37.4 ps
     - +818.5 / +38.2 ps
     - 0 / 0
     - 28 min
     - pass
   * - ``make pnr-cpl_arb``
     - 1,016
     - 105.7 µm²
     - +323.8 / +29.0 ps
     - +669.8 / +38.5 ps
     - 0 / 0
     - 14 min
     - pass
   * - ``make pnr-agu_porta``
     - 97
     - 10.3 µm²
     - +701.2 / +31.7 ps
     - +835.4 / +41.6 ps
     - 0 / 0
     - 7 min
     - pass
   * - ``make pnr-agu_elem_rest``
     - 4,190
     - 550.6 µm²
     - +268.4 / +32.0 ps
     - +643.4 / +38.0 ps
     - 0 / 0
     - 49 min
     - pass
   * - ``make pnr-agu_lfill``
     - 5,734
     - 743.6 µm²
     - +720.3 / +30.3 ps
     - +840.4 / +37.6 ps
     - 0 / 0
     - 27 min
     - pass
   * - ``make pnr-agu_link``
     - 4,246
     - 335.8 µm²
     - +321.2 / +47.7 ps
     - +652.6 / +43.9 ps
     - 0 / 0
     - 82 min
     - pass
   * - ``make pnr-disp``
     - 15,869
     - 2,209.0 µm²
     - +34.3 / +91.5 ps
     - +492.7 / +50.7 ps
     - 0 / 0
     - 66 min
     - pass
   * - ``make pnr-agu_contig``
     - 46,519
     - 6,460.7 µm²
     - +55.5 / +78.5 ps
     - +537.9 / +31.5 ps
     - 0 / 0
     - 152 min
     - pass
   * - ``make pnr-xlat``
     - 39,479 (8 macros)
     - 7,641.1 µm²
     - +22.8 / +103.9 ps
     - +548.9 / +26.9 ps
     - 0 / 0
     - 99 min
     - pass

The other runs have not passed with the settings of this tree:

* ``make pnr-agu_coal`` missed. It routed with every net and no DRC violation (45,034 cells, 5,811.9 µm²), WC setup -26.8 ps (TNS -3,651.5 ps) on paths from the ``kill_mask`` input port through the kill of the held beat and the placement decision into the slot registers ``slot_pcs_reg``. WC hold is +104.1 ps and BC setup and hold +704.7 and +51.4 ps. The skid path of the earlier runs (-19.0 ps) is gone.
* ``make pnr-rtrk`` missed in both runs of this session. With the macro placer's placement, CTS stopped in detailed placement (DPL-0036) as described under Floorplans. With ``syn/macro_grid.tcl``, placement, CTS (5,850 hold buffers) and global routing completed, with +26.0 ps WC setup and +20.1 ps hold after the repair of global routing, and detailed routing stopped in its first iteration on nets it could not route next to the west pins of the macros (DRT-0255), at a peak of 11.3 GB. Aligning the macros to the routing tracks of their pins is the next thing to try. The earlier runs missed in CTS (Hold repair).
* ``make pnr-st`` reached global routing, with +22.4 ps WC setup and +24.0 ps hold after its repair, 839 hold buffers in CTS and 5 after global routing. Its detailed routing, which would need about 19 GB by the figures above, was not run in this session, so it has no result. Its earlier run routed every net and missed BC hold by 13.3 ps after routing, which the hold margin now covers in the estimate.
* ``make pnr-wb`` reached global routing, with +25.3 ps WC setup after its repair and hold met in CTS with 253 buffers (5,593 with ``BUFx2``). Its detailed routing (16.2 GB in an earlier run, which the out-of-memory killer stopped) was not run in this session, so it has no result.
* ``make pnr-agu_elem`` misses WC setup by 56.2 ps after the repair of global routing, at the output ``pa_req_reg``. The path runs from the kill ports through the walker's request valid and the setup stage's choice of the asking entry (both gated by the kill) to the register number of the port-A request, a path from an input to an output, which has 940 ps in a unit run. Its detailed routing was stopped by the out-of-memory killer at 8.7 GB beside other runs. The RTL change that would take the kill off the register number was not made in this session.
* ``make pnr-ord`` passed every check on the RTL of abfea54 with the earlier flow settings (31,699 cells, 4,422.2 µm², WC +80.0 / +101.6 ps, BC +538.1 / +48.1 ps, 216 min). With the settings of this tree it reached global routing, with +24.6 ps WC setup and +46.4 ps hold after its repair and 724 hold buffers in CTS (4,484 before), and its detailed routing was not run in this session.

