# Oujda-VLSU

Oujda-VLSU is the out-of-order load-store unit of a RISC-V V 1.0 vector unit with VLEN 512 and ELEN 64. It moves one 64-byte line per cycle, keeps up to 64 line reads and 32 line writes in flight, and reports traps precise to the element. The RTL is Verilog-2005; the testbench and the bound checkers are SystemVerilog.

```
            dispatch  commit/kill  fence          APB
               |          |          |             |
               v          v          |             v
            +------+   +------+      |         +------+
            | disp |-->| ord  |      |         | regs |--> irq
            +------+   +------+      |         +------+
               |        |    \ page checks
               |        | next pass  \
               |        v             v
               |     +------+     +------+     +------+
               |     | agu  |---->| xlat |<--->| TLB  |
               |     +------+     +------+     +------+
               |      | port A    |      |
               |      | fills     v      v
               |      |        +------+ +------+
               |      |        | rtrk | |  st  |<-- VRF port B
               |      |        +------+ +------+
               |      v           |  AR/R   |  AW/W/B
               |     +------+<----+         |
               |     |  wb  |--> VRF write  |
               |     +------+               |
               v        |                   v
           completion <-+             AXI4 master (512-bit)
```

## Features


The `ID` register reads 0x4F4A5610, version 1.0. This tree is the candidate for that release, which still waits for layout sign-off (Known issues). It performs:

- unit-stride loads and stores (nf = 1), including fault-only-first loads;
- strided loads, indexed loads (unordered and ordered, 8- to 64-bit indices) and segment loads of all three addressing modes (2 to 8 fields), including fault-only-first segment loads and the restore of the destination above the trap element of a trapping indexed load;
- strided stores, indexed stores (unordered and ordered) and segment stores of all three addressing modes, checked against the TLB before commit and performed after commit on the pages of that check;
- whole-register loads and stores (1, 2, 4 and 8 registers) and mask loads and stores;
- masked and unmasked ops, tail and mask agnostic (all ones) and undisturbed, vstart > 0, misaligned bases and elements, ops crossing a page;
- precise page faults and access faults from the TLB, and access faults from AXI read errors and the read watchdog, at the lowest active element;
- SECDED (72,64) on every 64-bit granule of the read reassembly buffer, the store data slots and the operand images: single-bit errors corrected and counted per buffer; a double-bit error on a load element trapped with cause 19 at the lowest active element that uses the bad granule (fault-only-first trims); a double-bit error in a scatter's operand image trapped the same way in its check pass; after commit, a store line with a bad data byte, or the elements behind a bad image granule, not sent and logged;
- a read response watchdog per read ID (an access fault at the line's lowest active element; the late beat only frees the ID) and a write response watchdog (logged; the tracker entry holds its line until the late B);
- kill by tag with read drain, tag reuse after a kill, and commit gating of stores; a completion may be presented in the cycle in which its op is killed, and the core drops it (doc/interface.rst);
- load holds behind older stores on overlapping physical ranges (aliases included);
- the APB register map of doc/interface.rst with the identification and configuration registers, both watchdog limits, saturating corrected-error counters per buffer, a four-entry error log of AXI write errors, write timeouts, store-buffer and load double-bit errors (cause, physical line address, AXI ID, drop count and overflow), and the interrupt with its status and enable; the C header `sw/ojv_regs.h` gives the same map.

Every output port is driven from a flop. The only input that reaches an output in the same cycle is `rst_n`, which holds the valid and ready outputs low during reset and also reaches `irq` and `m_vrfa_reg`. The port-to-port check of `make synth` finds no other path on the full netlist of this release.

## Build and test

```
make ci
```

runs, in order:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the simulation build and on the synthesis build (register-file macros), and the compile-time checks of the C register header |
| `make elab` | Yosys elaboration of the whole design: no latch, no combinational loop, no undriven or multiply driven net |
| `make test` | a check that every test the design review cites exists; the unit testbenches of agu (contiguous engine), agu_elem (element engine), rtrk, st, coal (coalescer and list fills) and secded (the codec), built side by side; every top-level test of `dv/tests/list.txt` against the reference model, with the performance tests; one random test on the synthesis build (register-file macros); the co-simulation against QEMU (`make cosim`); and the directed gate-level testbench on the RTL in Icarus, with its `+corrupt` self-check (`make gate-rtl`). The Verilator RTL builds carry the coverage counters |
| `make formal` | SymbiYosys proofs. Bounded at VLEN 128: the read-ID lifecycle, kill drain, load completion and double-bit errors of the read side, exactly-once completion, and the store side (no write from a killed or uncommitted store, the write-ID lifecycle, every strobed byte sent once). Unbounded at product size: the setup IDs of the AGU element engine (distinct IDs, and a landing only in the entry that waits for it) |
| `make coverage` | line, branch and cover-point coverage of the RTL, merged from the runs of `make test` (which it runs first when called alone) |
| `make mutants` | the 39 one-line deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against the test that must catch it |

Outside CI:

| Target | What it does |
| --- | --- |
| `make model` | the four Murphi protocol models (needs the `rumur` package), each under a wall-clock limit of `MODEL_TIMEOUT` (1200 s unless set) |
| `make synth` | full-size synthesis with the OpenROAD flow for ASAP7, timing at the slow corner and a check that no path runs from an input port to an output port (needs `FLOW_HOME`) |
| `make netlist` | the `make synth` netlist under test in Icarus: one directed top-level test of 16 ops with its `+corrupt` self-check (`make netlist-test`) and the exit from reset from X (`make netlist-reset`) |
| `make pnr` | layout unit by unit (`syn/pnr/*.mk`) from the one config and SDC, each run checked by `syn/pnr_check.py`; it runs every unit, prints every run's check at the end and fails if any run did not pass (needs `FLOW_HOME`) |
| `make soak` | the random top-level tests that `dv/soak.sh` lists, each on 100 consecutive seeds from `SOAK_SEED` (default 1000) that no CI list runs, `JOBS` at a time; it fails as `make test` does, and the logs of failing runs stay in `build/soak/logs` |
| `make eqy-splits` | eqy proofs that the module splits of this release, and the earlier move of the xlat queue state into `ojv_xlat_pend`, left the logic unchanged (needs the git history) |

`make soak` with `SOAK_SEED=7600` ran on the RTL of this release (commit 3352fee), with every bound checker, the generation checkers included: all 1,300 runs passed (3,259 s after a 277 s build, three at a time beside layout runs and `make synth`). Before that it ran twice on the RTL of commit 2f6b37f, before the coalescer's skid change, the kill path change of `xlat` and the move of the AGU's own logic into `ojv_agu_link`, with every bound checker, the generation checkers included, 1,300 runs each. With `SOAK_SEED=7100`, before the core model could kill the op being offered, all 1,300 passed (2,609 s, four at a time beside a layout run and `make synth`). With `SOAK_SEED=7200`, on the core model of this tree, 1,299 passed (1,340 s, six at a time). `random_quick` seed 7279 stopped on `a_walk_in_pass` of the store-item generation checker: behind a store whose perform pass waited in the contiguous walker, eight passes were taken and some of them killed, so the walker's 3-bit pass ID came round again and the checker, which kept one stamp per ID, lost the store's pass. The RTL built every item for the right pass, and the ID only lets the walker's end item wait for a fill of the same ID. The checker now queues the contiguous passes in take order (Formal proofs, Store properties), and the seed, which passes since, is in `dv/tests/list.txt`. After that change `random_quick` seeds 7300 to 7329, and `random_quick` and `random_kills` seeds 7400 to 7449, passed (130 runs by `dv/run_tests.sh` with a list of those seeds). An earlier soak with `SOAK_SEED=5000` on the RTL before the kill lookup change (1,300 runs, 1,299 passed) found a `random_faults` run (seed 5092) that outlived the testbench's cycle watchdog while an ordered `vloxei8` of 512 elements was still making progress, so the watchdog now adds one worst-case round trip per element of every held ordered indexed op, and that seed is in the list too.

`make model` passed on the four models of this tree, each with no error found: `messages` (3,901,252 states) in 71 s, `pipeline` (959,720) in 162 s, `gather` (4,031,007) in 138 s and `writes` (707,848) in 13 s, 6 min 48 s with the builds, beside simulation jobs. The pipeline model lets the core kill the op dispatched in the kill cycle (Protocol models). On a machine at a load average near 20 the earlier runs took up to 525 s for one model, so the limit per model is 1200 s.

`make netlist` passed on the full netlist of the `make synth` run below (513,629 cells). In `make netlist-test` the 16 ops completed in 408 cycles after reset with the same AXI traffic as on the RTL, and the `+corrupt` run failed at cycle 28, as it must. In `make netlist-reset` every one of the 16 control outputs was known in each of the 64 cycles after reset. Both took 4 min 39 s together at a peak of 5.1 GB, beside a layout run.

`make eqy-splits` proved every one of its nine runs equivalent, 9,091 partitions in all, in 42 minutes with two jobs per run on the shared machine (doc/formal.rst): the splits of `ojv_wb`, `ojv_ord`, `ojv_xlat`, `ojv_st_cap` and `ojv_agu_contig`, the piece fields of `ojv_agu_elem_pipe`, the tick counters of both trackers moved into `ojv_wdog_tick`, and the move into `ojv_xlat_pend`.

`.ci/run` installs what the flow needs with apt and calls `make ci`. The co-simulation of the requirements names Spike, which is not served by this machine's package registries, so it runs QEMU 10 (`qemu-riscv64`, RVV 1.0 at VLEN 512) in its place (doc/cosim.rst).

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, with `ojv_lsu.f` as its file list and `ojv_lsu_syn.f` for synthesis |
| `dv/` | top-level testbench, reference model, unit testbenches, bound checkers, test lists, co-simulation programs (`dv/tests/cases/`) and script, mutant table |
| `doc/` | interface specification, architecture, unit interfaces, design review, protocol model, test plan, co-simulation, proofs, coverage, mutants, synthesis and layout |
| `formal/` | SymbiYosys harnesses |
| `model/` | Murphi protocol models |
| `syn/` | elaboration, synthesis and layout scripts |
| `sw/` | C register header |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| LMUL-8 `vle64` stream, line-aligned base | 0.9 lines/cycle | 0.910 | `make test` (`perf_vle64_aligned`) |
| LMUL-8 `vle64` stream, base 64m + 8 | 0.9 lines/cycle | 0.927 | `make test` (`perf_vle64_misaligned`) |
| LMUL-8 `vse64` stream, line-aligned base | 0.9 lines/cycle | 0.948 | `make test` (`perf_vse64_aligned`) |
| LMUL-8 `vse64` stream, base 64m + 8 | 0.9 lines/cycle | 0.977 | `make test` (`perf_vse64_misaligned`) |
| Kill with 64 reads outstanding to the next accepted op (unit-stride loads) | 6 cycles | 1 | `make test` (`perf_kill_64_reads`) |
| Kill with 64 reads outstanding from one gather to the next accepted op | 6 cycles | 1 | `make test` (`perf_kill_64_reads_gather`) |
| `vluxei64`, random indices over 1 MiB | 0.85 elements/cycle | 0.977 on seeds 1 to 8 | `make test` (`perf_gather_random`, seed 1) |
| `vluxei64`, every 8 elements in 2 lines, LMUL 1, unmasked / masked | 2.5 elements/cycle | 2.548 / 2.548 | `make test` (`perf_gather_8in2_lmul1`, `perf_gather_8in2_lmul1_masked`) |
| `vluxei64`, every 8 elements in 2 lines, LMUL 8, unmasked / masked | 2.5 elements/cycle | 2.550 / 2.550 | `make test` (`perf_gather_8in2_lmul8`, `perf_gather_8in2_lmul8_masked`) |
| Coverage of the RTL, line / branch | 90% | 100.0% / 99.7% | `make coverage` |

Every figure in this table and the next (seed 1 where a range of seeds is given) was measured again, with the same values, by the 8-core clean-clone `.ci/run` of commit 3352fee (CI time), whose RTL is that of this tree. The streams run 96 ops under a 60-cycle read latency, a 20-cycle write response, no backpressure, a TLB that answers in 2 cycles and a core that commits each op as soon as it is done. Lines per cycle count the R (or W) beats from the first AR (or AW) to the last R (or B). The gather figures use the same memory, TLB and core, and count the vl elements of every op (masked-off ones included) from the first AR to the last R. The random stream is 40 LMUL-8 ops on bases less than 16 KiB apart, which all use one set of 64 random 8-byte aligned indices over 1 MiB, and the 8-in-2 streams alternate between two adjacent lines within every group of eight elements. `make test` runs seed 1 of each test. Where a range of seeds is given, seeds 2 to 8 are runs of the same test on this tree by `dv/run_tests.sh`, with a test list that names those seeds.

The figures below have no target. They measure the cases that the known issues name, under the same memory, TLB and core.

| Figure | Measured | Make target |
| --- | --- | --- |
| `vluxei64`, random indices over 1 MiB, TLB reply in 4 cycles | 0.780 to 0.836 elements/cycle on seeds 1 to 8 (0.836 on seed 1) | `make test` (`perf_gather_random_tlb4`, seed 1) |
| `vloxei64` (ordered), random indices over 1 MiB, LMUL 8 | 0.016 elements/cycle, 1.00 reads per distinct line | `make test` (`perf_gather_ordered_random`) |
| `vsoxei64` (ordered), random indices over 1 MiB, LMUL 8 | 0.045 elements/cycle, 1.00 writes per distinct line | `make test` (`perf_scatter_ordered_random`) |
| `vlseg2e32`, LMUL 1 | 2.312 elements/cycle, 0.144 lines/cycle, 2.00 reads per line | `make test` (`perf_vlseg2e32_lmul1`) |
| `vlseg4e16`, LMUL 1 | 1.052 elements/cycle, 0.033 lines/cycle, 4.00 reads per line | `make test` (`perf_vlseg4e16_lmul1`) |
| `vlseg8e8`, LMUL 1 | 1.012 elements/cycle, 0.016 lines/cycle, 8.00 reads per line | `make test` (`perf_vlseg8e8_lmul1`) |
| `vsseg2e32`, LMUL 1 | 2.071 elements/cycle, 0.129 lines/cycle, 2.00 writes per line | `make test` (`perf_vsseg2e32_lmul1`) |
| `vsseg4e16`, LMUL 1 | 1.467 elements/cycle, 0.046 lines/cycle, 4.00 writes per line | `make test` (`perf_vsseg4e16_lmul1`) |
| `vsseg8e8`, LMUL 1 | 0.756 elements/cycle, 0.012 lines/cycle, 8.00 writes per line | `make test` (`perf_vsseg8e8_lmul1`) |

| Synthesis at the slow corner (WC), 2350 ps clock | Measured | Make target |
| --- | --- | --- |
| Cells, macros included / macros | 513,629 / 41 (33 `fakeregfile_64x64`, 8 `fakeregfile_128x64`) | `make synth` |
| Area | 74,712.7 µm² | `make synth` |
| WNS / TNS / failing endpoints | 0 / 0 / 0 (worst slack +125.1 ps, `u_ord.rec_reg` to `u_agu.u_coal.slot_pcs_reg`) | `make synth` |
| Worst slack of paths from `rst_n` | +126.6 ps | `make synth` |
| Paths from an input port other than `rst_n` to an output port | 0 | `make synth` |
| Wall time / peak memory | 50 min / 4.9 GB, on the 8-core machine beside layout runs and a simulation soak | `make synth` |

These come from the run of `make synth` on the RTL of this tree, commit 3352fee (Synthesis, Results). The netlist has no placement and no wire load. The flow also reports 259 maximum-slew and 2 maximum-capacitance violations, which synthesis does not repair. The full netlist is not laid out, and the unit runs below repair their own before routing. The worst paths run from the op record of an `ojv_ord` entry to the coalescer's slot registers, between two units that the layout split puts in different runs. The run before it, on 2f6b37f, gave +11.6 ps on the same paths and +182.5 ps from `rst_n`. The changes since touch neither path, so the difference is the spread of ABC's mapping from run to run (Synthesis, Results).

Layout (`make pnr`) runs unit by unit from one config and SDC at the 2350 ps clock (Synthesis, Layout). `disp`, `ord`, `xlat`, `rtrk`, `regs`, `cpl_arb` and the parts of `ojv_agu` other than the element engine run at product size; `wb` runs at VLEN 128 with 16 read IDs, `st` at VLEN 128 with 8 write-tracker entries and `agu_elem` at VLEN 128 (61,123 cells at product size). The logic of `ojv_agu` itself now sits in `ojv_agu_link`, which has a run of its own, so `ojv_agu` holds only its parts and their wiring. `ojv_lsu` holds the wiring between the units and the AND of their idle signals that forms `s_fence_ready`, and these are in no run. The hold repair of every run uses the library's delay buffers, and the setup and hold repairs aim 20 ps past zero slack; `agu_link` sets its own die for its 2,848 ports and `rtrk` places its macros in a central grid (Synthesis, Hold repair). With these settings nine runs have passed every check of `syn/pnr_check.py`, all on the RTL of this tree:

| Run | Cells | Area | WC setup / hold | BC setup / hold | DRC / unrouted | Wall time | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `regs` | 3,182 | 407.2 µm² | +441.1 / +37.4 ps | +818.5 / +38.2 ps | 0 / 0 | 28 min | `make pnr-regs` |
| `cpl_arb` | 1,016 | 105.7 µm² | +323.8 / +29.0 ps | +669.8 / +38.5 ps | 0 / 0 | 14 min | `make pnr-cpl_arb` |
| `agu_porta` | 97 | 10.3 µm² | +701.2 / +31.7 ps | +835.4 / +41.6 ps | 0 / 0 | 7 min | `make pnr-agu_porta` |
| `agu_elem_rest` | 4,190 | 550.6 µm² | +268.4 / +32.0 ps | +643.4 / +38.0 ps | 0 / 0 | 49 min | `make pnr-agu_elem_rest` |
| `agu_lfill` | 5,734 | 743.6 µm² | +720.3 / +30.3 ps | +840.4 / +37.6 ps | 0 / 0 | 27 min | `make pnr-agu_lfill` |
| `agu_link` | 4,246 | 335.8 µm² | +321.2 / +47.7 ps | +652.6 / +43.9 ps | 0 / 0 | 82 min | `make pnr-agu_link` |
| `disp` | 15,869 | 2,209.0 µm² | +34.3 / +91.5 ps | +492.7 / +50.7 ps | 0 / 0 | 66 min | `make pnr-disp` |
| `agu_contig` | 46,519 | 6,460.7 µm² | +55.5 / +78.5 ps | +537.9 / +31.5 ps | 0 / 0 | 152 min | `make pnr-agu_contig` |
| `xlat` | 39,479 (8 macros) | 7,641.1 µm² | +22.8 / +103.9 ps | +548.9 / +26.9 ps | 0 / 0 | 99 min | `make pnr-xlat` |

Wall time is the sum of the flow steps on the 8-core machine shared with other layout runs, `make synth` and simulation. The other runs have not passed with these settings; each is a known issue:

| Run | State | Make target |
| --- | --- | --- |
| `agu_coal` | missed: routed with every net and no DRC violation (45,034 cells, 5,811.9 µm²), WC setup -26.8 ps (TNS -3,651.5 ps) on paths from the `kill_mask` input port through the kill of the held beat and the placement decision into the slot registers `slot_pcs_reg`, with WC hold +104.1 ps and BC +704.7 / +51.4 ps. The skid path of the earlier runs (-19.0 ps) is gone | `make pnr-agu_coal` |
| `rtrk` | missed. With the macros in a central grid, placement, CTS (5,850 hold buffers) and global routing completed with +26.0 ps WC setup and +20.1 ps hold after repair, and detailed routing then stopped on nets it could not route at the west pins of the macros (DRT-0255). The macros are aligned to the placement rows, not to the routing tracks of their pins. With the macro placer's placement along the die edge, CTS could not place 94 buffers (DPL-0036) | `make pnr-rtrk` |
| `st` | no result: global routing reached with +22.4 ps WC setup and +24.0 ps hold after repair; its detailed routing (about 19 GB) was not run in this session. Its earlier run missed BC hold by 13.3 ps after routing | `make pnr-st` |
| `wb` | no result: global routing reached with +25.3 ps WC setup after repair, hold met in CTS with 253 buffers; its detailed routing (16.2 GB in an earlier run) was not run in this session | `make pnr-wb` |
| `agu_elem` | missed: -56.2 ps WC setup after the repair of global routing, on a path from the kill ports through the choice of the port-A request to the output `pa_req_reg`; detailed routing was stopped by the out-of-memory killer | `make pnr-agu_elem` |
| `ord` | passed on the RTL of abfea54 with the earlier flow settings (31,699 cells, WC +80.0 / +101.6 ps, BC +538.1 / +48.1 ps); with these settings global routing reached +24.6 ps WC setup and +46.4 ps hold, and its detailed routing was not run in this session | `make pnr-ord` |

Detailed routing of the large units takes 15 to 19 GB (15.2 GB for `agu_contig`), so the 24 GB machine routes one of them at a time. The passing runs above took 7 to 152 minutes each on the shared machine.

## CI time

| Clean-clone `.ci/run`, as root with an empty HOME | Wall time | CPU time (user / system) | Commit |
| --- | --- | --- | --- |
| 8 cores, one layout run in detailed routing (6 threads) for the first 15 minutes | 20 min 31 s | 5,862 s / 323 s | 3352fee |
| 8 cores, the machine's other jobs (layout runs, the netlist build) held at idle scheduling priority | 23 min 38 s | 7,355 s / 330 s | e6d0121 |
| `taskset -c 0,1`, short simulation runs on the other six cores for about ten minutes | 38 min 36 s | 4,186 s / 249 s | 4e26f3c |
| `taskset -c 0,1`, the other jobs (two layout runs in detailed routing, simulation builds) moved to the remaining six cores | 48 min 49 s | 5,249 s / 337 s | 6584061 |
| `taskset -c 0-5`, the other jobs (one layout run in detailed routing, simulation runs) moved to the remaining two cores | 20 min 56 s | 5,279 s / 354 s | 2f8d984 |

Every run passed every step, with 39 of 39 mutant rows killed, proved equivalent or waived. The first row is of this tree but for later changes to documents and to the comment of one layout run file. It ran the 214 top-level runs, the macro build, co-simulation, `make gate-rtl`, the twelve proofs, coverage (100.0% of lines, 99.7% of branches, 34 of 34 cover points) and the mutant step, and gave every performance figure of Measured results. The other rows are of earlier commits, with the RTL before the coalescer's skid change, the kill path change of `xlat` and the `ojv_agu_link` split, and the last three with fewer tests and the RTL before the kill lookup change. No 2-core time was taken of this tree; the 2-core runs of the earlier commits took 38 min 36 s and 48 min 49 s. The CI of 9aca61d, the last landed commit before this tree, passed in 1,035 s on the CI machine.

## Known issues

- Layout sign-off is not done. Nine of the 15 runs pass with the flow settings of this tree (`regs`, `cpl_arb`, `agu_porta`, `agu_elem_rest`, `agu_lfill`, `agu_link`, `disp`, `agu_contig`, `xlat`), and `make pnr` fails until every run passes. `agu_coal` misses WC setup by 26.8 ps after routing, on paths from its `kill_mask` input through the kill of the held beat and the placement decision into its slot registers; the input's 30% delay leaves that logic 1,645 ps, where in the block the kill mask comes from a flop. `rtrk` missed: its detailed routing could not route nets at the west pins of its macros (DRT-0255) after +26.0 ps WC setup and +20.1 ps hold at global routing. `agu_elem` missed by 56.2 ps of WC setup at global routing on a path from its kill ports to the output `pa_req_reg`, which needs an RTL change that takes the kill off the request's register number. `st` and `wb` reached global routing with positive setup and hold and were not routed in this session, and `ord`, which passed with the earlier settings, was not routed again with these. The wiring of `ojv_agu` and `ojv_lsu` between the laid-out units and the fence-ready gate of `ojv_lsu` are in no run. A unit run gives a path that crosses the unit from an input to an output both 30% port delays; `ojv_ord`, `ojv_xlat`, `ojv_disp`, `ojv_cpl_arb`, `ojv_agu_contig`, `ojv_agu_link` and `ojv_agu_elem` have such paths (kill and ready feed-throughs), and the `agu_elem` miss is one of them.
- The RTL margin before layout on the cross-unit paths into the coalescer's slot registers moves from run to run of `make synth`: +125.1 ps from the op record of `ojv_ord` on this tree, and +11.6 to +152.5 ps in the earlier runs from `ojv_ord` or from the kill mask of `ojv_disp`. The paths from `rst_n` have +126.6 ps (between +13.5 and +484.7 ps in the earlier runs, Synthesis, Results). None of these paths is in any layout run, because each crosses the units of the split (doc/synthesis.rst).
- The synthesized netlist runs one directed test of 16 ops (`make netlist-test`), not the top-level testbench with its reference model and checkers, because Verilator 5.052 does not build a netlist of 513,439 cells (its module inliner grows with the square of each cell type's count) and Icarus does not run that class-based testbench (Synthesis, Netlist simulation). The netlist is not shown equivalent to the RTL by a formal check.
- The formal proofs of the read side, completion and the store side are bounded (depths 12 to 28, doc/formal.rst), because abc pdr did not converge on them. Only the two setup-ID proofs of the AGU element engine are unbounded. `progress` runs with buffer errors at depth 26, and its failure at cycle 22 was a hang of a load whose last line a double-bit error left with no byte to write, fixed in `ojv_wb_place`. `kill` runs without buffer errors, because with them it does not reach depth 14 within its limit. The simulation twin of `progress` cannot fire on a load that never offers its completion. `dbe` covers contiguous lines only.
- Ordered indexed loads issue one read at a time and ordered indexed stores one write at a time, and the lines of later ops wait behind them (Interface specification, Ordering): `vloxei64` with random indices runs at 0.016 elements per cycle and `vsoxei64` at 0.045 (`make test`). No target covers them. Under the random tests' latencies an ordered `vloxei8` of 512 elements takes about 38,000 cycles, longer than the testbench's 20,000-cycle watchdog, which therefore allows one round trip per element of a held ordered op.
- A dense strided or segment line that holds more than eight pieces is read once per eight pieces: `vlseg2e32`, `vlseg4e16` and `vlseg8e8` at LMUL 1 read each line 2, 4 and 8 times (`make test`). A strided pass that starts at vstart > 0 spends 10 cycles on vstart x stride. No target covers these cases.
- Segment stores write such a line once per eight pieces in the same way: `vsseg2e32`, `vsseg4e16` and `vsseg8e8` at LMUL 1 write each line 2, 4 and 8 times and run at 2.071, 1.467 and 0.756 elements per cycle (`make test`). No target covers them.
- A TLB credit comes back in the cycle after its reply, so that `s_tlb_valid` has no path to `m_tlb_valid` (review row L7). A TLB that answers in 4 cycles then takes at most four requests in five cycles, and nearly every element of the random gather needs a request of its own (2,350 to 2,537 requests for its 2,560 elements). With such a TLB the random gather runs at 0.780 to 0.836 elements per cycle on seeds 1 to 8 (Measured results), below the 0.85 that the target asks with the 2-cycle TLB it assumes (0.977 there).
- wb has one restore slot: while a trapping indexed load restores its destination from `s_disp_vdold`, a second one waits at the head of the completion queue with every completion behind it. The restore reads one old register at a time.
- Coverage counts Verilator's line and branch points; continuous assignments without `?:` (most of the decode in `ojv_disp`) carry no point, and expression and toggle coverage are not collected.
- The co-simulation runs QEMU in place of Spike, on three fault-free programs with vstart 0; traps, kills and vstart > 0 are not co-simulated (doc/cosim.rst).
- A write to `CE_*` or to `IRQ_STATUS` [1] in the cycle of a new event keeps that cycle's count (the event wins), and a dropped cause-7 error sets only `IRQ_STATUS` [1], not [2].
- Environment faults. A compliant environment answers every AR with one R beat and every AW with one B response within the watchdog limits, and every TLB request with exactly one reply, and then none of the cases below happens. Where a line waits for such a response, every later load and store line waits behind it until reset, because `xlat` releases lines in one order. A read beat that never comes makes its load trap with an access fault (cause 5) at the watchdog limit, with no log entry and no interrupt, and its read ID stays allocated until reset. If the line is ordered, the next ordered load line never issues. A B response that never comes is logged as cause 3 with the line and AWID and sets `IRQ_STATUS` [0]. Its write-tracker entry stays allocated until reset, so a later write with a strobed byte in common on that line never goes out, and neither does any later ordered write when the lost one was ordered. With `RD_WDOG` or `WR_WDOG` at 0 the op waits for its response forever, nothing is logged and no fence is accepted. A TLB reply that never comes stops every later line with nothing logged, because the port has no watchdog, and a TLB that skips one reply and answers later requests has each of those replies taken for the request before it, because a reply carries no tag. After a write timeout its store leaves the op table before the late B, so a younger load held by that store may read the line as it was before the write (Interface specification, Ordering). No test drives a lost TLB reply or a watchdog limit of 0.
- Reference model and core model gaps, found by reading and reached by no test. The reference model expects the highest element's value on every byte that a store writes, also for an unordered indexed store whose elements reach one byte through two virtual pages mapped to one frame, where the interface specification leaves the value free (Element semantics), so such a test would fail on a correct block. The reference model and the decode in `ojv_lsu_chk` take a mask op with `width` 5, 6 or 7 as legal, while the block traps it with cause 2 as the specification says, and `illegal` dispatches no such op, no illegal op with vl = 0 and no op other than unit-stride with a nonzero `umop`. The core model never dispatches a tag in the cycle of its commit, which only the bounded proof `once` covers (doc/formal.rst). No check of the testbench would catch a source register read requested in the cycle of the op's completion.
- Checker gaps. The st checker follows every op-table entry by its generation (doc/formal.rst, Store properties): an AW must carry a line item of its entry's current store, taken after that store completed and while `ord` holds it committed and performing, and every capture write, slot read and image read must belong to that store. Every store item now carries the generation of its entry from the AGU's take of its perform pass, through the contiguous walker, the coalescer and `xlat`, and `st` takes it only while that generation holds the entry (`a_sl_gen_current`, doc/formal.rst, Store properties). Inside the AGU only the pass is followed up to the register where an item is made, so an item that the walker or the element engine's address pipe builds for a later pass of the same entry from state left over from an earlier pass is not caught. The checker's shadows follow when each register loads, not what it holds, so a register that keeps an old item while its engine moves on is caught only where the item's entry, tag or kind differs from its stamp (`a_lq_stamped`). doc/formal.rst gives a planted fault of each kind and what fired on it. The check pass of a killed list store in the AGU or `xlat` is not followed, nor is any address. `make formal` proves the setup IDs of review row L8 (`a_setup_id_distinct`, `a_setup_landing_owned`) without a bound on `ojv_agu_elem_setup` alone, with the walker assumed; the data of the operands and everything after the walker are not proved. The fill generator's ID in the address pipe is not kept clear of IDs still in flight; by reasoning this can only hold back the last beat of a pass, which no test shows.
- The equivalence proofs of mutant rows `M42` and `M44` compare the mutated register's next value only where its valid bit is set. That every read of those registers is gated by that bit is argued in doc/mutants.rst, not proved.
- CI time. The 2-core clean-clone run of 4e26f3c took 38 min 36 s (CI time above). Wall-clock limits remain on single runs (120 s per unit testbench run, 300 s per top-level run, 500 s per proof) and can fail a correct run on a starved machine: on the shared machine at `nice 10` the st unit run once took 130 s of wall time for 13 s of CPU.
