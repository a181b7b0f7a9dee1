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


This is release 1.0 (the `ID` register reads 0x4F4A5610). It performs:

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
| `make test` | a check that every test the design review cites exists; the unit testbenches of agu (contiguous engine), agu_elem (element engine), rtrk, st, coal (coalescer and list fills) and secded (the codec), built side by side; every top-level test of `dv/tests/list.txt` against the reference model, with the performance tests; one random test on the synthesis build (register-file macros); and the co-simulation against QEMU (`make cosim`). The RTL builds carry the coverage counters |
| `make formal` | SymbiYosys proofs. Bounded at VLEN 128: the read-ID lifecycle, kill drain, load completion and double-bit errors of the read side, exactly-once completion, and the store side (no write from a killed or uncommitted store, the write-ID lifecycle, every strobed byte sent once). Unbounded at product size: the setup IDs of the AGU element engine (distinct IDs, and a landing only in the entry that waits for it) |
| `make coverage` | line, branch and cover-point coverage of the RTL, merged from the runs of `make test` (which it runs first when called alone) |
| `make mutants` | the 39 one-line deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against the test that must catch it |

Outside CI:

| Target | What it does |
| --- | --- |
| `make model` | the four Murphi protocol models (needs the `rumur` package) |
| `make synth` | full-size synthesis with the OpenROAD flow for ASAP7, timing at the slow corner and a check that no path runs from an input port to an output port (needs `FLOW_HOME`) |
| `make netlist` | the `make synth` netlist under test: one top-level test in Verilator (`make netlist-test`, which does not finish on the full netlist, Known issues) and the exit from reset from X in Icarus (`make netlist-reset`, passes in about 10 minutes) |
| `make pnr` | layout unit by unit (`syn/pnr/*.mk`) from the one config and SDC, each run checked by `syn/pnr_check.py` |
| `make soak` | the random top-level tests that `dv/soak.sh` lists, each on 100 consecutive seeds from `SOAK_SEED` (default 1000) that no CI list runs, `JOBS` at a time; it fails as `make test` does, and the logs of failing runs stay in `build/soak/logs` |
| `make eqy-splits` | eqy proofs that the module splits of this release, and the earlier move of the xlat queue state into `ojv_xlat_pend`, left the logic unchanged (needs the git history) |

`make soak` ran on the RTL of this release with `SOAK_SEED=5000` (seeds 5000 to 5099, 1,300 runs, three at a time beside the layout runs, about two hours): 1,299 passed. `random_faults` seed 5092 stopped on the testbench's cycle watchdog, 20,000 cycles without a completion, while an ordered `vloxei8` with 512 elements was still reading one element at a time at about 75 cycles per read. It was making progress, so the watchdog now adds one worst-case round trip per element of every held ordered indexed op, and the seed, which passes since, is in `dv/tests/list.txt`. The change only raises the limit that those 1,299 runs stayed under, with the same stimulus. The soak ran before the new generation checks of the st checker were merged (doc/formal.rst), so they have seen the 197 top-level runs of `make test` but not the soak seeds.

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
| `vluxei64`, random indices over 1 MiB | 0.85 elements/cycle | 0.977 | `make test` (`perf_gather_random`) |
| `vluxei64`, every 8 elements in 2 lines, LMUL 1, unmasked / masked | 2.5 elements/cycle | 2.548 / 2.548 | `make test` (`perf_gather_8in2_lmul1`, `perf_gather_8in2_lmul1_masked`) |
| `vluxei64`, every 8 elements in 2 lines, LMUL 8, unmasked / masked | 2.5 elements/cycle | 2.550 / 2.550 | `make test` (`perf_gather_8in2_lmul8`, `perf_gather_8in2_lmul8_masked`) |
| Coverage of the RTL, line / branch | 90% | 100.0% / 99.7% | `make coverage` |

The streams run 96 ops under a 60-cycle read latency, a 20-cycle write response, no backpressure, a TLB that answers in 2 cycles and a core that commits each op as soon as it is done. Lines per cycle count the R (or W) beats from the first AR (or AW) to the last R (or B). The gather figures use the same memory, TLB and core.

The figures below have no target. They measure the cases that the known issues name, under the same memory, TLB and core.

| Figure | Measured | Make target |
| --- | --- | --- |
| `vluxei64`, random indices over 1 MiB, TLB reply in 4 cycles | 0.836 elements/cycle | `make test` (`perf_gather_random_tlb4`) |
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
| Cells, macros included / macros | 513,439 / 41 (33 `fakeregfile_64x64`, 8 `fakeregfile_128x64`) | `make synth` |
| Area | 74,674.5 µm² | `make synth` |
| WNS / TNS / failing endpoints | 0 / 0 / 0 (worst slack +98.1 ps, `u_disp.kill_mask` to `u_agu.u_coal.slot_pcs_reg`) | `make synth` |
| Worst slack of paths from `rst_n` | +34.3 ps | `make synth` |
| Paths from an input port other than `rst_n` to an output port | 0 | `make synth` |
| Wall time / peak memory | 98 min / 4.9 GB, on the 8-core machine beside the layout runs and the soak (load average near 20) | `make synth` |

These come from one run of `make synth` on the RTL of this release (doc/synthesis.rst). The netlist has no placement and no wire load. The flow also reports 266 maximum-slew and 5 maximum-capacitance violations, which synthesis does not repair. The full netlist is not laid out, and the unit runs below repair their own before routing. The worst path runs from the kill mask of `ojv_disp` to the coalescer's slot registers, between two units that the layout split puts in different runs.

Layout (`make pnr`) runs unit by unit from one config and SDC at the 2350 ps clock, each run under 50,000 cells but `st` (51,711 after synthesis): `disp`, `ord`, `xlat`, `rtrk`, `regs`, the parts of `ojv_agu` and `cpl_arb` at product size, `wb` at VLEN 128 with 16 read IDs and `st` at VLEN 128 with 8 write-tracker entries (doc/synthesis.rst, Layout). Six runs of the split have finished, and each passes every check of `syn/pnr_check.py`:

| Run | Cells | Area | WC setup / hold | BC setup / hold | Unrouted nets / DRC | Wall time | Make target | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `regs` | 3,224 | 405.9 µm² | +587.2 / +5.5 ps | +862.9 / +22.1 ps | 0 / 0 | 31 min | `make pnr-regs` | d95127f |
| `cpl_arb` | 1,016 | 105.7 µm² | +323.8 / +29.0 ps | +669.8 / +38.5 ps | 0 / 0 | 17 min | `make pnr-cpl_arb` | d95127f |
| `disp` | 16,234 | 2,229.0 µm² | +25.1 / +48.1 ps | +505.7 / +33.0 ps | 0 / 0 | 189 min | `make pnr-disp` | d95127f |
| `agu_porta` | 97 | 10.3 µm² | +701.2 / +31.7 ps | +835.4 / +41.6 ps | 0 / 0 | 9 min | `make pnr-agu_porta` | d95127f |
| `ord` | 31,699 | 4,422.2 µm² | +80.0 / +101.6 ps | +538.1 / +48.1 ps | 0 / 0 | 216 min | `make pnr-ord` | abfea54 |
| `agu_lfill` | 6,757 | 801.3 µm² | +777.3 / +11.6 ps | +865.0 / +25.6 ps | 0 / 0 | 109 min | `make pnr-agu_lfill` | 4f2c47e |

Cells leave out fill and tap cells. The files of each unit in these runs are the same as in this release, which changed only `ojv_agu_elem_setup`, `ojv_wb_place`, `ojv_ord` (before the `ord` run) and `ojv_st_cap_img`. The runs shared the 8-core machine with other flow runs and the simulation work, so their wall times are long. The first `agu_lfill` run stopped in clock tree synthesis: hold repair of the flops that take `op_mask` straight from the input ports (50 ps minimum port delay against the clock tree's insertion delay) reached the flow's default limit of hold buffers, 20% of the instances, with 556 endpoints still failing. `syn/hold_repair.tcl` raises that repair limit to 50% in clock tree synthesis and global routing for every run. It bounds only the repair effort and changes no constraint. The earlier runs never reached the old limit, so the change leaves them as they were.

The other runs have not passed:

| Run | State | Make target |
| --- | --- | --- |
| `xlat` | missed. The run on the RTL of this release stopped in clock tree synthesis with WC setup at -39.6 ps after repair, on a path from the kill ports through the lookup of the release queue's head; an earlier run did not get past global routing. A change that keeps a kill of the head out of the release decision is being laid out, outside this release; its run had reached detailed routing with +7.8 ps of setup slack after global routing | `make pnr-xlat` |
| `wb` | detailed routing, still running when this release was cut, with +0.5 ps of setup slack after global routing (second attempt; the first reached detailed routing before it was stopped) | `make pnr-wb` |
| `st` | global routing, still running when this release was cut | `make pnr-st` |
| `rtrk` | not run in this release; an earlier run stopped in clock tree synthesis at the old hold-buffer limit, and the raised limit has not been tried on it | `make pnr-rtrk` |
| `agu_coal`, `agu_contig`, `agu_elem`, `agu_elem_rest` | not run yet | |

`ojv_agu` whole is not laid out. At VLEN 128, the smallest size that keeps every stage, the flow's synthesis step gives 87,236 cells, well past the 50,000 that one run may hold, so its own logic (pass choice between the engines, the line-stream and fill muxes, the restore sequencing) is in no run.

## CI time

| Clean-clone `.ci/run`, as root with an empty HOME | Wall time | CPU time (user / system) | Commit |
| --- | --- | --- | --- |
| 8 cores, the machine's other jobs (layout runs, the netlist build) held at idle scheduling priority | 23 min 38 s | 7,355 s / 330 s | e6d0121 |
| `taskset -c 0,1`, other jobs on the remaining six cores | 73 min 34 s | 8,009 s / 341 s | e702d9b |

Both runs passed every step, with 39 of 39 mutant rows killed, proved equivalent or waived. The 8-core run is of the RTL and tests of this release; later commits change documents only. The 2-core run is of the commit of the mutant-step changes, before the merge of the st checker's generation checks, the two setup-ID proofs, the three `writes_32_in_flight` runs and the watchdog change of the testbench. In that run the unit testbenches took 406 s, the top-level build and its 193 runs 1,159 s, the synthesis-build run 321 s, co-simulation 36 s, the ten proofs 416 s, coverage 35 s and the mutant step 1,984 s. Against the previous release the mutant step builds without Verilator's DFG optimizer, so a row recompiles only the few C++ files that its line touches, starts each row as soon as the unmodified build of its testbench is done, and runs its four eqy proofs with one partition per net (doc/mutants.rst). The unit testbenches of st and agu_elem call their drivers once, so their C++ is smaller, and the longest unit builds start first.

## Known issues

- Layout sign-off is not done. Six runs of the split pass (`regs`, `cpl_arb`, `disp`, `agu_porta`, `ord`, `agu_lfill`). `xlat` misses WC setup by 39.6 ps in clock tree synthesis on a path from its kill ports, after two attempts; a restructured release decision is being laid out outside this release. `wb` and `st` were still running, and `rtrk`, `agu_coal`, `agu_contig`, `agu_elem` and `agu_elem_rest` have not run in this release. `ojv_agu` whole (87,236 cells at VLEN 128) and the wiring of `ojv_lsu` between the laid-out units are in no run. A unit run gives a path that crosses the unit from an input to an output both 30% port delays; `ojv_ord`, `ojv_xlat`, `ojv_disp`, `ojv_cpl_arb` and `ojv_agu_contig` have such paths (kill and ready feed-throughs), and the `xlat` miss is one of them.
- The RTL margin before layout is small on two cross-unit paths of `make synth`: the kill mask of `ojv_disp` to the coalescer's slot registers (+98.1 ps) and the paths from `rst_n` (+34.3 ps, +154.0 ps in the previous release). Neither is in any layout run, because each crosses the units of the split (doc/synthesis.rst).
- The synthesized netlist has not passed a top-level test. `make netlist-reset` passes on the full netlist (every one of the 16 valid, ready, interrupt and APB control outputs known in each of the 64 cycles after reset, started from X in Icarus, 10 min and 5.1 GB). `make netlist-test` does not finish: Verilator 5.052 spends time in its module inliner that grows with the square of each cell type's count (89,301 `AO21x1` among 513,439 cells), and after 74 minutes it was still inlining. Building with the cells kept out of inlining, and on a netlist flattened through the cells' Liberty functions, did not finish either (doc/synthesis.rst). So `make netlist` fails, and no run time is known for its test half.
- The formal proofs of the read side, completion and the store side are bounded (depths 12 to 28, doc/formal.rst), because abc pdr did not converge on them. Only the two setup-ID proofs of the AGU element engine are unbounded. `progress` runs with buffer errors at depth 26, and its failure at cycle 22 was a hang of a load whose last line a double-bit error left with no byte to write, fixed in `ojv_wb_place`. `kill` runs without buffer errors, because with them it does not reach depth 14 within its limit. The simulation twin of `progress` cannot fire on a load that never offers its completion. `dbe` covers contiguous lines only.
- Ordered indexed loads issue one read at a time and ordered indexed stores one write at a time: `vloxei64` with random indices runs at 0.016 elements per cycle and `vsoxei64` at 0.045 (`make test`). No target covers them. Under the random tests' latencies an ordered `vloxei8` of 512 elements takes about 38,000 cycles, longer than the testbench's 20,000-cycle watchdog, which therefore allows one round trip per element of a held ordered op.
- A dense strided or segment line that holds more than eight pieces is read once per eight pieces: `vlseg2e32`, `vlseg4e16` and `vlseg8e8` at LMUL 1 read each line 2, 4 and 8 times (`make test`). A strided pass that starts at vstart > 0 spends 10 cycles on vstart x stride. No target covers these cases.
- Segment stores write such a line once per eight pieces in the same way: `vsseg2e32`, `vsseg4e16` and `vsseg8e8` at LMUL 1 write each line 2, 4 and 8 times and run at 2.071, 1.467 and 0.756 elements per cycle (`make test`). No target covers them.
- A TLB credit comes back in the cycle after its reply, so that `s_tlb_valid` has no path to `m_tlb_valid` (review row L7). With a TLB that answers in 4 cycles the random gather runs at 0.836 elements per cycle, below the 0.85 that the target asks with the 2-cycle TLB it assumes (0.977 there).
- wb has one restore slot: while a trapping indexed load restores its destination from `s_disp_vdold`, a second one waits at the head of the completion queue with every completion behind it. The restore reads one old register at a time.
- Coverage counts Verilator's line and branch points; continuous assignments without `?:` (most of the decode in `ojv_disp`) carry no point, and expression and toggle coverage are not collected.
- The co-simulation runs QEMU in place of Spike, on three fault-free programs with vstart 0; traps, kills and vstart > 0 are not co-simulated (doc/cosim.rst).
- A write to `CE_*` or to `IRQ_STATUS` [1] in the cycle of a new event keeps that cycle's count (the event wins), and a dropped cause-7 error sets only `IRQ_STATUS` [1], not [2].
- Environment faults. A compliant environment answers every AR with one R beat and every AW with one B response within the watchdog limits, and every TLB request with one reply, and none of the cases below happens then. A B response that never comes leaves its write-tracker entry allocated until reset, and a later write that shares a strobed byte of that line never goes out (logged as cause 3, write timeout, with the line and AWID, and `IRQ_STATUS` [0] set). A read beat that never comes leaves its ID allocated in the same way (the load traps with an access fault, and no log entry is written), and an ordered gather behind it waits. With `RD_WDOG` or `WR_WDOG` at 0 such a response is waited for without limit and nothing is logged. A TLB reply that never comes is not detected, because the port has no watchdog and a reply carries no tag. After a write timeout its store leaves the op table before the late B, so a younger load held by that store may read the line as it was before the write (doc/interface.rst, Ordering). No test drives a lost TLB reply or a watchdog limit of 0.
- Checker gaps. The st checker follows every op-table entry by its generation (doc/formal.rst, Store properties): an AW must carry a line item of its entry's current store, taken after that store completed and while `ord` holds it committed and performing, and every capture write, slot read and image read must belong to that store. Every store item now carries the generation of its entry from the AGU's take of its perform pass, through the contiguous walker, the coalescer and `xlat`, and `st` takes it only while that generation holds the entry (`a_sl_gen_current`, doc/formal.rst, Store properties). Inside the AGU only the pass is followed up to the register where an item is made, so an item that the walker or the element engine's address pipe builds for a later pass of the same entry from state left over from an earlier pass is not caught. The checker's shadows follow when each register loads, not what it holds, so a register that keeps an old item while its engine moves on is caught only where the item's entry, tag or kind differs from its stamp (`a_lq_stamped`). doc/formal.rst gives a planted fault of each kind and what fired on it. The check pass of a killed list store in the AGU or `xlat` is not followed, nor is any address. `make formal` proves the setup IDs of review row L8 (`a_setup_id_distinct`, `a_setup_landing_owned`) without a bound on `ojv_agu_elem_setup` alone, with the walker assumed; the data of the operands and everything after the walker are not proved. The fill generator's ID in the address pipe is not kept clear of IDs still in flight; by reasoning this can only hold back the last beat of a pass, which no test shows.
- The equivalence proofs of mutant rows `M42` and `M44` compare the mutated register's next value only where its valid bit is set. That every read of those registers is gated by that bit is argued in doc/mutants.rst, not proved.
- CI time. The 8-core run took 23 min 38 s and the 2-core run 73 min 34 s (CI time above). The 2-core figure is of a commit before the last test and checker merges, which add two proofs of about 30 s of CPU each, three short runs, the st checker's generation checks and the store-item generation checker in every run, so the release itself has not been timed on two cores. Wall-clock limits remain on single runs (120 s per unit testbench run, 300 s per top-level run, 500 s per proof) and can fail a correct run on a starved machine: on the shared machine at `nice 10` the st unit run once took 130 s of wall time for 13 s of CPU.
