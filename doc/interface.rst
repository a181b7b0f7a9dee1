Oujda-VLSU interface specification
==================================

Oujda-VLSU executes the vector memory instructions of RVV 1.0 for a vector unit with VLEN = 512 and ELEN = 64. A vector register and a memory line are both 64 bytes. The core dispatches micro-ops by tag, the LSU reads its operands from the vector register file (VRF), translates through the core's TLB, moves lines over one AXI4 master and writes load data back to the VRF. Every accepted micro-op ends with exactly one completion unless it is killed first.

This chapter is what is seen at the ports of ``ojv_lsu``. It is written so that a testbench and a reference model can be built from it alone.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``VLEN``
     - 512
     - vector register and line width in bits
   * - ``NUM_RIDS``
     - 64
     - AXI read IDs, one single-beat read each
   * - ``NUM_WIDS``
     - 32
     - AXI writes in flight (write-tracker entries)
   * - ``NUM_SLOTS``
     - 32
     - store data slots of one register each
   * - ``NUM_IMGS``
     - 16
     - operand images (captured mask and index registers of stores)
   * - ``NUM_OPS``
     - 8
     - op table entries
   * - ``QUEUE_DEPTH``
     - 8
     - dispatch queue entries
   * - ``PC_ENTRIES``
     - 8
     - page cache entries of 4 KiB pages
   * - ``TLB_CREDITS``
     - 4
     - TLB requests in flight
   * - ``PA_W``
     - 48
     - physical address width
   * - ``AXI_ID_W``
     - 6
     - AXI ID width

The product is built with the defaults. The formal harness builds the same RTL with ``VLEN = 128`` and ``NUM_RIDS = 4``, and with four tags instead of 64 through its own copy of the definitions header.

Clock and reset
---------------

There is one clock ``clk`` and one synchronous active-low reset ``rst_n``. While ``rst_n`` is low every ready output (``s_disp_ready``, ``s_fence_ready``, ``m_axi_rready``, ``m_axi_bready``, ``s_apb_pready``) and every valid output is low, so no port accepts or offers a transfer. Reset clears the dispatch queue, the tag table, the op table, the read-ID free list (every ID free), the page cache, the write tracker, the counters, the error log and the interrupt. It does not clear the RAM contents (reassembly buffer, store slots, operand images, read descriptors), which are never read before they are written. The AXI, APB, TLB and core peers must be reset together with the block: a response that arrives in the first cycle after reset for a request made before reset is a protocol error. Every port may be used in the first cycle after ``rst_n`` rises. A reset in mid-traffic abandons every op, read and write without a completion, log entry or interrupt; the peers are reset with the block, so nothing of the old traffic returns.

Outputs come from flops, and no input reaches an output in the same cycle. The exception is ``rst_n``. It gates every valid and ready output, which holds them low during reset before the flops behind them have been cleared, and it also reaches ``irq`` and, through the port-A grant that selects the register number, ``m_vrfa_reg``. ``make synth`` fails when it finds a path from any other input to an output.

Micro-op dispatch
-----------------

A micro-op is accepted in a cycle with ``s_disp_valid`` and ``s_disp_ready`` both high. The fields are the RVV 1.0 instruction fields, the CSR values at dispatch, the scalar operands and the physical register numbers chosen by vector issue.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_disp_tag``
     - 6
     - op tag
   * - ``s_disp_store``
     - 1
     - 1 for a store, 0 for a load
   * - ``s_disp_mop``
     - 2
     - 0 unit-stride, 1 indexed unordered, 2 strided, 3 indexed ordered
   * - ``s_disp_umop``
     - 5
     - lumop or sumop, read only when ``mop`` = 0: 0 normal, 8 whole register, 11 mask, 16 fault-only-first (loads only)
   * - ``s_disp_nf``
     - 3
     - number of fields minus one
   * - ``s_disp_width``
     - 3
     - element width field: 0 8-bit, 5 16-bit, 6 32-bit, 7 64-bit
   * - ``s_disp_vm``
     - 1
     - 1 unmasked, 0 masked by ``v0``
   * - ``s_disp_vtype``
     - 8
     - ``vlmul`` [2:0], ``vsew`` [5:3], ``vta`` [6], ``vma`` [7]
   * - ``s_disp_vill``
     - 1
     - ``vtype.vill``
   * - ``s_disp_vl``
     - 10
     - ``vl``
   * - ``s_disp_vstart``
     - 10
     - ``vstart``
   * - ``s_disp_base``
     - 64
     - base virtual address (``rs1``)
   * - ``s_disp_stride``
     - 64
     - byte stride (``rs2``), strided ops only
   * - ``s_disp_vd``
     - 7
     - first physical register of the data group (destination of a load, source of a store)
   * - ``s_disp_vs2``
     - 7
     - first physical register of the index group
   * - ``s_disp_vmask``
     - 7
     - physical register that holds ``v0``
   * - ``s_disp_vdold``
     - 7
     - physical group that held the previous value of the load destination (see Contracts)

``s_disp_ready`` depends only on the queue's fill level and reset, never on ``s_disp_valid``. The decode stage holds one op besides the ``QUEUE_DEPTH`` queue entries, so while the op table takes no op the LSU accepts ``QUEUE_DEPTH`` + 1 ops before ``s_disp_ready`` falls.

Decode and element counts
~~~~~~~~~~~~~~~~~~~~~~~~~

For unit-stride and strided ops the data EEW comes from ``width``. For indexed ops the data EEW is SEW and ``width`` gives the index EEW. EMUL = EEW / SEW x LMUL; a fractional EMUL uses one register. The effective element count evl is ``vl`` for normal and fault-only-first ops, ``ceil(vl / 8)`` bytes for mask ops (EEW 8), and ``nf x VLEN / EEW`` for whole-register ops. For segment ops an element is a segment, and ``vstart`` and evl count segments.

An op is illegal, and completes at once with a trap of cause 2 (illegal instruction) and ``vstart`` unchanged, when any of these holds: ``vill`` is set (except for whole-register and mask ops, which ignore ``vtype``); ``width`` is not 0, 5, 6 or 7; the data or index EEW is above 64; EMUL (data or index) is above 8 or below 1/8; EMUL x nf is above 8; a whole-register op has nf + 1 other than 1, 2, 4 or 8 or is masked; a mask op has nf or ``width`` other than 0, or is masked; a unit-stride op has a ``umop`` that is not one of the encodings above for its direction (fault-only-first is a load only); or a register group is not aligned to its size (EMUL registers) or runs past register 127. ``vlmul`` = 4 is reserved and illegal.

Legality is checked first, so an illegal op traps with cause 2 whatever its evl and ``vstart``. A legal op with evl = 0 or ``vstart`` >= evl completes at once as done. An op that completes at once makes no TLB, AXI or VRF access, and its completion is presented 3 cycles after its acceptance when the dispatch queue holds no other op and no other completion is offered.

Commit, kill and fence
----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_commit_valid``, ``s_commit_tag``
     - 1, 6
     - the op with this tag is committed
   * - ``s_kill_valid``, ``s_kill_tag``
     - 1, 6
     - the op with this tag and every op accepted after it are removed
   * - ``s_fence_valid``, ``s_fence_ready``
     - 1, 1
     - empty the page cache

A tag is held from the cycle its op is accepted until the cycle it is committed or killed. A commit names a held tag whose completion has been seen; the LSU then performs a store and forgets a load. A committed store still performs after commit, and its tag may be reused at once. A kill of a tag that is not held has no effect. A kill of a held tag removes that op and every held op accepted after it, including an op accepted in the same cycle as the kill. From the cycle after ``s_kill_valid`` on, a removed op never writes the VRF and never completes; it never writes memory at all, because only committed stores do. In the kill cycle itself its VRF write and its completion may still be seen (see Completion). Their reads drain in the background and no AXI read ID is reused before its beat has returned. A committed store is never removed by a kill, even when a younger op holds the same tag.

Kill and commit may arrive in the same cycle for different tags. The removed ops leave the dispatch queue in the cycle after the kill. A new op is accepted at most 6 cycles after a kill that leaves a queue entry free, whatever reads are outstanding.

The fence handshake completes only when the LSU holds no op other than completed loads and ops that completed at once, which wait only for their commit, has no read, write or TLB request outstanding (a read or write that has timed out no longer counts, so with its watchdog enabled a response that never comes does not hold the fence) and no completion pending. A store therefore holds the fence until its writes after commit have ended. The page cache is empty from the next cycle on. Until a fence it may keep a translation that the page table no longer holds. The core must fence on every change of privilege, ``satp``, ``SUM`` or ``MXR`` and on every ``SFENCE.VMA``, which software executes after it changes a page-table entry.

Completion
----------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_cpl_valid``
     - 1
     - completion of one op this cycle (no ready)
   * - ``m_cpl_tag``
     - 6
     - op tag
   * - ``m_cpl_trap``
     - 1
     - 1 trap, 0 done
   * - ``m_cpl_cause``
     - 5
     - exception cause when trapping
   * - ``m_cpl_vstart``
     - 10
     - element at which the op trapped, 0 when done
   * - ``m_cpl_vl_valid``, ``m_cpl_vl``
     - 1, 10
     - new ``vl`` of a fault-only-first load that was trimmed

Causes are the RISC-V exception codes: 2 illegal instruction, 5 load access fault, 7 store access fault, 13 load page fault, 15 store page fault, 19 hardware error. Every accepted op gets exactly one completion unless it is killed first. Completions of different ops come in any order.

The completion output is registered, so it cannot react to a kill in the same cycle. A completion may still be presented in the cycle in which the core kills its tag or an older one, and the core discards it, as it ignores the VRF write of a removed load in that cycle. From the cycle after the kill on, no completion of a removed op is presented. For example, when the core kills tag 5 in cycle N while ``m_cpl_valid`` carries tag 7, which was accepted after tag 5, the core drops that completion. Tag 7 may be dispatched again in cycle N + 1, and every later completion with tag 7 belongs to the new op.

A load completes when every element below the trap element (or every element, when it does not trap) has been written to the VRF as Element semantics requires, active elements with their memory values and agnostic masked-off and tail elements with all ones. It writes no VRF byte after the cycle of its completion. A store completes when its data has been captured and every page it touches has been checked; its memory writes happen after commit.

VRF ports
---------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_vrfa_valid``, ``m_vrfa_reg``
     - 1, 7
     - port A read request (mask and index registers)
   * - ``s_vrfa_data``
     - 512
     - port A data, exactly two cycles after the request
   * - ``m_vrfb_valid``, ``m_vrfb_reg``
     - 1, 7
     - port B read request (store data)
   * - ``s_vrfb_data``
     - 512
     - port B data, exactly two cycles after the request
   * - ``m_vrfw_valid``, ``m_vrfw_reg``
     - 1, 7
     - write request
   * - ``m_vrfw_data``, ``m_vrfw_be``
     - 512, 64
     - write data and byte enables; byte k of a register is bits 8k+7 to 8k

Reads can be issued every cycle and cannot be refused. A write takes effect at the clock edge of its cycle; the VRF never refuses it. Element i of a group of EEW bytes starting at register r lives in register r + (i x EEW) / 64, bytes (i x EEW) mod 64 onward. Mask bit i is bit i of the mask register.

TLB port
--------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_tlb_valid``, ``m_tlb_vpn``, ``m_tlb_store``
     - 1, 52, 1
     - translation request for virtual page ``vpn`` (address bits 63 to 12), for a store when ``m_tlb_store`` is set
   * - ``s_tlb_valid``, ``s_tlb_status``, ``s_tlb_ppn``
     - 1, 2, 36
     - reply: status 0 translated to ``ppn``, 1 page fault, 2 access fault, 3 miss, retry later

The LSU sends at most one request per cycle and has at most four without a reply. A reply frees its credit for the next cycle, not for its own, so a TLB that replies within three cycles of the request still takes one request per cycle. The TLB replies in request order, at least one cycle after the request. It must reply to every request exactly once. A reply carries no tag and the port has no watchdog, so a reply that never comes is not detected and nothing is logged. Its request stays outstanding until reset, so no fence is accepted, and the line or page check that waits for it is never released unless its op is killed. A waiting line holds every later load and store line behind it, because ``xlat`` releases lines in order, and a waiting page check holds every later page check. Replies are matched to requests by their order alone, so a TLB that skips a reply and answers later requests has each of those replies taken for the request before it. A store request checks write permission; a load request checks read permission only.

AXI4 master
-----------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - 1, 1
     - read request handshake
   * - ``m_axi_arid``, ``m_axi_araddr``
     - 6, 48
     - read ID and line address
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - 8, 3, 2
     - always 0, 6 and 1 (INCR)
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - 1, 1
     - read data handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - 6, 512, 2, 1
     - read beat
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - 1, 1
     - write request handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``
     - 6, 48
     - write-tracker entry and line address
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - 8, 3, 2
     - always 0, 6 and 1 (INCR)
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - 1, 1
     - write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - 512, 64, 1
     - line data, byte strobes, and ``wlast``, which is set on every W beat
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - 1, 1
     - write response handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - 6, 2
     - write response

Every transfer is a single 64-byte beat: ``arlen`` and ``awlen`` are 0, ``arsize`` and ``awsize`` are 6, the burst type is INCR and addresses are line-aligned. ``m_axi_arid`` is the read ID (0 to 63). R beats may return in any order across IDs and must have ``rlast`` set. ``m_axi_rready`` is high in every cycle outside reset. A response of SLVERR or DECERR on a read is an access fault at the lowest active element of the line.

A write puts AW and W out in the same cycle; each stays valid until its own handshake. ``m_axi_awid`` is the write-tracker entry (0 to 31). ``m_axi_wstrb`` marks exactly the active bytes of the line, and a line with no active byte is not sent. Two writes in flight never share a strobed byte of one line: the second waits for the first's B response. B responses may return in any order. A BRESP of SLVERR or DECERR is an imprecise error, logged and signalled on ``irq``.

APB slave and registers
-----------------------

The APB slave (``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``, ``s_apb_paddr`` [11:0], ``s_apb_pwdata`` [31:0], ``s_apb_prdata`` [31:0], ``s_apb_pready``, ``s_apb_pslverr``) has no wait states: ``pready`` is high in the access phase outside reset. Registers are 32 bits wide at word addresses. An access to an unlisted address reads 0, ignores the write and sets ``pslverr``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4F4A5610
     - [31:8] block identifier 0x4F4A56 ("OJV" in ASCII), [7:4] major and [3:0] minor release, 1.0 in this release
   * - 0x004
     - ``CONFIG``
     - RO
     - see contents
     - [15:0] VLEN, [23:16] read IDs, [31:24] write-tracker entries
   * - 0x008
     - ``RD_WDOG``
     - RW
     - 0x00001000
     - [15:0] read response limit in cycles, 0 disables the read watchdog
   * - 0x00C
     - ``WR_WDOG``
     - RW
     - 0x00001000
     - [15:0] write response limit in cycles, 0 disables the write watchdog
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] imprecise error logged, [1] log overflow, [2] uncorrectable load error logged
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [2:0] enables for the bits of ``IRQ_STATUS``
   * - 0x020
     - ``CE_RB``
     - RO, write clears
     - 0
     - [15:0] corrected errors in the reassembly buffer, saturating
   * - 0x024
     - ``CE_SD``
     - RO, write clears
     - 0
     - [15:0] corrected errors in the store data slots, saturating
   * - 0x028
     - ``CE_OI``
     - RO, write clears
     - 0
     - [15:0] corrected errors in the operand images, saturating
   * - 0x030
     - ``ELOG_STATUS``
     - RO
     - 0
     - [2:0] entries in the error log (0 to 4), [8] overflow (a copy of ``IRQ_STATUS`` [1]), [23:16] errors dropped because the log was full, saturating at 255 and cleared with ``IRQ_STATUS`` [1]
   * - 0x034
     - ``ELOG_CAUSE``
     - RO
     - 0
     - [3:0] cause of the oldest entry, [13:8] AXI ID of its transfer (write-tracker entry or read ID, 0 when [16] is clear), [16] the ID field is valid
   * - 0x038
     - ``ELOG_ADDR_LO``
     - RO
     - 0
     - physical address bits [31:0] of the oldest entry's line
   * - 0x03C
     - ``ELOG_ADDR_HI``
     - RO
     - 0
     - [15:0] physical address bits [47:32] of the oldest entry's line
   * - 0x040
     - ``ELOG_POP``
     - WO
     - none
     - writing any value removes the oldest entry

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. The error log is a four-entry FIFO, described under Errors below. A write of 1 to ``IRQ_STATUS`` [1] also clears the dropped count. A write to a counter register ``CE_*`` clears it, whatever the value written. Writes to the read-only registers are ignored without ``pslverr``, and ``ELOG_POP`` reads 0. Bits that the table does not name, such as ``RD_WDOG`` and ``WR_WDOG`` [31:16] and ``IRQ_ENABLE`` [31:3], read 0 and ignore writes. The C header ``sw/ojv_regs.h`` gives the same map.

A read returns the register as it was in the cycle of the setup phase, and a write takes effect at the end of its access phase, so a read that follows a write sees it. An event of some cycle (an error report or a corrected-error count) is seen by a read whose setup phase is in a later cycle, and it raises ``irq`` in the next cycle. When a write and an event meet in one cycle, the event is never lost:

- A write of 1 to an ``IRQ_STATUS`` bit and an event that sets the bit: the bit stays set.
- A write of 1 to ``IRQ_STATUS`` [1] and drops in the same cycle: the dropped count restarts at the number of drops of that cycle.
- A write to ``CE_*`` and a corrected-error count in the same cycle: the counter restarts at that cycle's count.
- A write to ``ELOG_POP`` and reports in the same cycle: the oldest entry is removed first, so the reports can use its place. A pop of the empty log has no effect.

Errors
------

Every 64-bit granule of the reassembly buffer, of the store data slots and of the operand images is stored with eight check bits of a (72,64) SECDED code (Hsiao code: data bit i has the i-th odd-weight column, the 56 weight-3 columns in ascending order and then the first eight weight-5 columns). The check bits are written with the data, never read back into it, and never scrubbed. A read that finds a single-bit error corrects it and adds one to the buffer's ``CE_*`` counter per corrected granule. The counters saturate at 0xFFFF. Reads happen as follows, so a permanent error is counted at every read that meets it:

- wb reads a reassembly slot once, for a beat with RRESP OKAY whose ID is not discarded. A discarded beat, an error beat and a timeout are not decoded and not counted.
- st reads a data slot once per line assembled from it (a contiguous store reads each slot once).
- The AGU reads an operand image once per pass that needs it, through ``st``, which decodes it.

wb decodes all eight granules of a reassembly slot that it reads, so a single-bit error there is counted whether or not an active element uses its granule.

A double-bit error (any uncorrectable syndrome) has these outcomes:

.. list-table::
   :header-rows: 1

   * - Where
     - Outcome
   * - reassembly buffer, granule used by an active element of the line
     - precise trap, cause 19, at the lowest active element of the line with a byte in a bad granule (a fault-only-first load with that element above 0 is trimmed instead), and a log entry of cause 7 with the line's physical address and read ID, which sets ``IRQ_STATUS`` [2]. No byte of the line at or above that element is written. A line of a killed op is not decoded and is not logged.
   * - reassembly buffer, granule used by no active element of the line
     - ignored
   * - store data slot, read after commit
     - the line is not sent (no AW, no W), log entry of cause 4 with the line's physical address
   * - operand image, read by the check pass of a strided or indexed store (before commit)
     - precise trap, cause 19, at the lowest element at or above ``vstart`` and below evl whose mask bit lies in a bad granule (active or not), or that is active and whose index lies in a bad granule
   * - operand image, read by a perform pass (after commit)
     - the elements whose mask bit or index lies in a bad granule are not sent, log entry of cause 5 with address 0, one entry per image read that finds a bad granule

An op with several errors reports the lowest element. A granule that no active element uses is decoded and counted like any other in the slots and images. A line assembled from a data slot with a bad granule is suppressed only when it strobes a byte of that granule; otherwise the line is sent and nothing is logged.

**Read watchdog.** With ``RD_WDOG`` = L not zero, a read whose R beat has not arrived L cycles after its AR handshake times out, at the latest L + L/4 + 8 cycles after the handshake (a coarse timer serves all 64 IDs). A timeout is an access fault (cause 5) at the lowest active element of the line, reported like an RRESP error. The read ID stays allocated, and its late beat, whenever it comes, only frees it: the beat writes nothing and reports nothing. An ordered indexed op does not issue its next line before the late beat of a timed-out line, so another master still sees its accesses in element order. If that beat never comes, no later ordered load line, of the same op or a later one, is issued until reset. The first of them waits at the head of the read issue, and every later load and store line waits behind it, because ``xlat`` releases lines in order. A change from 0 arms only the reads issued after it. A change to 0 stops the watchdog at once, so reads in flight then wait for their beats. A change between two non-zero values also applies to reads in flight, which then time out no earlier than the smaller and no later than the bound of the larger limit. With L = 0 a read waits for its beat forever. A beat that never comes then leaves its op without a completion and its read ID allocated until reset, nothing is logged, and no fence is accepted, even after the op is killed. When the line is ordered, the later lines wait as above.

**Write watchdog.** With ``WR_WDOG`` = L not zero, a write whose B has not arrived L cycles after its AW handshake times out within the same bound. A timeout logs cause 3 with the line's physical address and write-tracker entry and counts the write as finished for its store, so the store can leave the op table. The write-tracker entry stays allocated until the late B, so its ID is not reused and a later write with a common strobed byte to the same line keeps waiting for it. The late B frees the entry and reports nothing, whatever its BRESP. If the B never comes, the entry stays allocated until reset. A later write with a common strobed byte on that line then never goes out, and neither does any later ordered write when the lost one was ordered. The waiting line stalls its own perform pass and every later load and store line, because ``st`` sends store lines in order and ``xlat`` releases all lines in order. The cause-3 entry is then the only report, because a logged hang is preferred to a silent overwrite. With L = 0 a write waits for its B forever, so a B that never comes is not logged, its store never leaves the op table and no fence is accepted. A change of ``WR_WDOG`` applies at once to every write in flight, so a write issued before a change between two non-zero limits times out between the bounds of the old and the new limit. Writes do not age while the limit is 0, so a write issued then times out between L and L + L/4 + 8 cycles after a change to L. Writes that time out together are logged one per cycle, lowest write-tracker entry first.

**Write errors.** A BRESP of SLVERR (cause 1) or DECERR (cause 2) is logged with the line's physical address and write-tracker entry. Memory may or may not hold the line's data. A BRESP error is an event of the cycle after its B handshake (APB slave and registers). For a B handshake in cycle N, the first ``IRQ_STATUS`` read to see the error is one set up in cycle N + 2, and ``irq`` rises in cycle N + 2 when the status bit that the error sets is enabled.

**The error log** is a FIFO of four entries with the oldest visible in ``ELOG_CAUSE``, ``ELOG_ADDR_LO`` and ``ELOG_ADDR_HI``; ``ELOG_POP`` removes it. While the log is empty these registers read 0. Causes 1 to 5 set ``IRQ_STATUS`` [0], cause 7 sets ``IRQ_STATUS`` [2]. An error that finds the log full is dropped, counted in ``ELOG_STATUS`` [23:16] and sets ``IRQ_STATUS`` [1]. A dropped error sets no other status bit. Errors of one cycle enter the log in this order: write tracker, store assembly, operand images, wb. Up to four errors can arrive in one cycle, and those that find no free entry are the ones dropped (for example, with three entries in the log, a write-tracker and a wb error in one cycle log the write-tracker error and drop the wb error). Cause 6 (a fault reply to a perform-pass translation) is reserved and never logged, because a perform pass never translates: contiguous stores carry the frames of their check and list stores read theirs from the page list.

Element semantics
-----------------

For an op with data group ``vd`` (EMUL x nf registers), evl, ``vstart``, mask ``v0`` and policies ``vta`` and ``vma``, element i is:

- prestart when i < ``vstart``: never written, never accessed;
- active when ``vstart`` <= i < evl and (``vm`` = 1 or mask bit i is 1);
- masked off when ``vstart`` <= i < evl and ``vm`` = 0 and mask bit i is 0;
- tail when i >= evl, up to the end of the destination group.

A load writes every active element with the memory value. A masked-off element is written with all ones when ``vma`` = 1 and is left unchanged otherwise. A tail element is written with all ones when ``vta`` = 1 and left unchanged otherwise. A mask load (``vlm.v``) treats its tail as agnostic, so its bytes from evl to the end of the register are all ones. Whole-register loads have no tail. With a fractional EMUL the tail runs to the end of the one register.

A store writes the bytes of every active element to memory and nothing else. Within one op, when several elements write one byte, the highest element's value is the one left in memory. For an unordered indexed store whose elements reach one byte through different virtual pages mapped to one frame, any of those elements' values may be left, because RVV 1.0 leaves its element order free (Vector Memory Consistency Model).

A load that traps at element e has written every active element below e as above. Elements at and above e may hold their old value, their memory value, or all ones if they are agnostic. A store that traps at e writes exactly its active elements below e after commit and none at or above e. A fault-only-first load whose first fault is at e > 0 completes as done with ``m_cpl_vl_valid`` set and ``m_cpl_vl`` = e; elements at and above e follow the trapping-load rule. A fault at e = 0 traps.

A fault binds to the lowest active element that has a byte on the faulting page (TLB fault) or in the failing line (AXI error). A masked-off element never faults. An op with several faults reports the lowest element, whatever order the faults arrive in. When that element has faults of different causes, for example an element across two pages with a page fault on one and an access fault on the other, either cause may be reported.

An indexed load that traps at e must leave a restart correct even when its destination is also its index register. Before it reports the trap, the LSU writes the destination elements at and above e back from the group named by ``s_disp_vdold``, so the destination holds the pre-instruction values above the trap.

A read that gets no R beat within ``RD_WDOG`` cycles of its AR handshake is an access fault at the lowest active element of its line. Its read ID stays allocated until the late beat has arrived and the error has been taken, and the late beat is then dropped. A beat and a timeout in the same cycle count as the beat.

Ordering
--------

These are the outcomes wherever requests meet on one address or resource:

- A load sees every older store to an overlapping byte, after that store has committed and performed. The core must commit the store for the load to complete. Physical addresses decide, so two virtual pages mapped to one frame are ordered.
- A younger store never affects an older load.
- After a write timeout, its store leaves the op table before the late B, so a younger load held by that store may read the line's bytes as they were before the write. The timeout is logged, and the memory state of a timed-out write is undefined anyway.
- Stores reach memory only after commit, in commit order for common bytes.
- Loads are not ordered with each other, except that an ordered indexed op issues each line only after the previous line's R or B response has arrived, so another master sees its accesses in element order. Lines leave ``xlat`` in one order, so while a line of an ordered indexed load waits for the previous line's R beat, or a line of an ordered indexed store's perform pass waits for the previous line's B, the lines of every later load and store wait behind it.
- A kill and the killed op's last read beat in the same cycle: the op is removed, the beat is discarded and its read ID returns to the free list.
- A kill and the killed op's completion in the same cycle: the completion is presented and the core discards it. No completion of that op follows.
- Commit and kill of the same tag in one cycle: not allowed.
- Fence and traffic: the fence waits as described under Commit, kill and fence; its order with later dispatches is free.
- Two writes to one VRF register in one cycle cannot happen: there is one write port.

Contracts with the neighbors
----------------------------

The core dispatches in program order, uses each tag at most once among uncommitted ops, commits in program order and only after completion, and never kills a committed tag. A tag may be reused as soon as its op is committed, and an op with that tag may be accepted in the commit cycle itself. A killed tag may be reused from the cycle after its kill. The core never commits an op in the cycle in which it kills that op or an older one. Because a kill takes effect one cycle after ``s_kill_valid``, a removed load may still write its own destination group and a removed op may still present its completion in the kill cycle. The core discards that completion, so it neither commits the op nor frees its registers because of it, and vector issue must not hand the destination group to another op before the next cycle.

Vector issue renames onto 128 physical registers and resolves register dependences. It dispatches an op only after every register the op reads has been written. A load's destination group is not read or written by any other op while the load is in the LSU. The destination group handed to a load already holds the previous architectural value of ``vd``, so undisturbed elements keep it; ``s_disp_vdold`` names the group that held that value before renaming and must stay allocated until the load commits. A bound checker in the testbench asserts this contract. The LSU makes every source read request in a cycle before the one in which it presents the op's completion, so vector issue may reuse the source registers once the completion is seen.

The TLB replies in request order. A store's physical pages are taken from its check and used again after commit without a new translation, so page-table changes affect it only after the next fence. A contiguous load that meets an older store in the op table has its pages checked before its pass. It then reads with the frames that the check returned and never translates those pages again, so a page-table change between the check and the pass affects it only after the next fence. A page whose check faulted makes the load trap, or trim if it is fault-only-first, at the lowest active element on that page, without a new translation.

The VRF returns read data exactly two cycles after the request.
