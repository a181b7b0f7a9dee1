Protocol models
===============

The ordering, kill and read-ID rules of the LSU are model-checked in Murphi
with rumur before the ordering and kill-drain logic is written. There are two
models under ``model/``. The message model follows one op at a time through
dispatch, translation, AXI and wb, with every message as its own step, so any
interleaving of messages is explored. The pipeline model steps ord, the queue
and the AGU one clock at a time with all their tables and asks whether the
scheduling can stall forever or leak an entry. ``make model`` builds both with
rumur into ``build/model/``, compiles them with ``cc -O2 -mcx16``, and runs
each under a 300 s limit. It fails when a checker reports an error, times out,
or does not print its normal completion line. It is not part of CI.

Message model
-------------

The model holds the ops from dispatch until a load commits or a store leaves
ord. Each op has two elements and each element is one line. A core process
dispatches in order, commits the oldest op once it has completed, and kills
any uncommitted op. A kill marks the op and every younger op at once, and the
kill is applied in a later step, so every other message can fall between the
kill and its effect. An op dispatched in that window is killed as well.

Loads are unit-stride (exact physical range) or ordered indexed (wide). Stores
are unit-stride or ordered indexed. A pass sends one TLB request per active
element in element order. The TLB replies in order with a hit, a fault or a
miss-retry, and a miss-retry goes back to the tail of the outstanding
requests. xlat releases results in element order, binds the first fault, and
drops the later lines of that op. A released load line takes a free read ID
and waits for ARREADY, then for its beat. A read can also time out, after which
the late beat still arrives. wb consumes beats and error entries in any order.
A store completes when its check has ended. After commit its perform pass
sends each checked line below the trap element with a write-tracker entry and
waits for B.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Ops in flight (committed stores included)
     - 2
   * - Ops dispatched before the model starts over
     - 2
   * - Elements per op, lines per element
     - 2, 1
   * - Tags
     - 2
   * - Read IDs
     - 2
   * - Write-tracker entries
     - 2
   * - TLB requests outstanding
     - 4
   * - Virtual pages, frames
     - 2, 2 (two start states, with the two pages on two frames or both on
       frame 0)
   * - Masks
     - both elements active, or element 1 only
   * - Page pairs per op (element 0, element 1)
     - (1, 0) or (1, 1)

The model checks these properties:

* Every active element below the trap element of a committed load was written
  to the VRF exactly once, and every such element of a store that leaves ord
  was written to memory exactly once. No element is written twice.
* wb never writes the VRF, counts a line or records an error for a read ID
  whose op was killed. The discard bit must block all three.
* A read ID is never reissued while its AR is still held by the slave.
* A load read sees every older store to the same physical line. A read is
  flagged when, at its AR handshake, an older store still has an unwritten
  line on that frame, which covers two pages mapped to one frame.
* A store reaches memory only after commit, never for a killed op, and never
  at or above its trap element.
* Writes to one physical line reach memory in commit order and, within a
  store, in element order.
* A kill never reaches a committed op. At most one uncommitted op holds a tag.
* No deadlock. Once every op, ID, TLB request and tracker entry has drained
  the model starts over, so a state whose only moves stutter is reported.

Pipeline model
--------------

One rule is one clock cycle. The environment picks, for every cycle, a
dispatch (none, load, load whose range meets every older store, store,
indexed store), a kill of any uncommitted op, a commit of the oldest op, a TLB
reply, one R beat and one B. Inside the cycle the registered kill from the
previous cycle is applied first, then beats, B and TLB replies are taken, the
AGU runs, ord names the next op, completions, commits and store departures are
made, the queue moves into ord, and the new kill and dispatch are registered.

The AGU runs one pass at a time and sends one line per cycle. It stalls only
when no TLB credit, read ID (load pass) or tracker entry (perform pass) is
free. A TLB credit is reused in the cycle its reply arrives. While a pass runs,
ord names the next op: the oldest committed store that still has to perform,
otherwise the oldest op in ord that is not held. That op starts in the cycle
after the last line of the current pass. Holds are decided when the next op is
named, and a held load is not named. A load is held while an older store in
ord has not ended its check, and also while any older store is in ord if its
range meets the store. A store reserves its data slot (and its operand image
if indexed) when it moves from the queue into ord, completes when its check
ends, performs after commit in commit order, and leaves ord when its perform
pass has ended and its writes in flight are zero. A load leaves ord when its
pass ends and completes when its reads are back.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Ops from dispatch to commit or departure
     - 3
   * - Dispatch queue, op table
     - 1, 2
   * - Lines per pass
     - 2
   * - Store data slots, operand images
     - 2, 1
   * - Write-tracker entries, read IDs, TLB credits
     - 2, 2, 2
   * - Ops dispatched before the model starts over
     - 4

The model checks that the slot and image counts always equal what the stores
in ord hold, that ord and the queue never overflow, that every busy read ID
belongs to a live op or is discarded, that every tracker entry belongs to a
committed store, and that no state is stuck. Once everything has drained the
model starts over, so a hold that never releases, a slot that is never freed
or a pass that never ends shows up as a state whose only moves stutter. Every
other move makes progress (a line sent or returned, an op moved on), so
there is no cycle without progress that stuttering detection would miss.

Results
-------

Both models were run with rumur 2025.02.02 on eight threads, through
``make model``.

.. list-table:: Model runs
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - messages
     - 1,950,610
     - 8,915,136
     - 45 s
     - no error found
   * - pipeline
     - 385,214
     - 5,496,812
     - 83 s
     - no error found

Two faults were planted in copies of the message model to confirm that its
properties fire: wb writing without looking at the discard bit, and a kill
that does not set the discard bit of an ID still waiting for ARREADY. Both
were reported as a killed tag reaching wb, within 3 s.

Larger sizes did not finish within the limit. Without a limit on dispatches
the message model passed 36 million states in 300 s (before symmetry
reduction was used), and with three ops per round and both elements always
active it passed 15 million states in 300 s. The pipeline model with rumur's
liveness properties (the op table drains, each held op starts) did not finish
its liveness proof in 290 s, which is why stuttering detection with a restart
replaces them.

Decisions
---------

The models needed the following rules. The design must follow them.

* An op with several errors reports the lowest element, whatever their
  order of arrival. A page fault that xlat releases after wb has already taken
  a bus error or timeout for a lower element must not replace it.
* A store's physical range, recorded by its check, stays in force until the
  store leaves ord. A load compares against the whole range, including lines
  the store has already sent and lines whose B has returned, never against
  the lines still to send.
* wb gates error entries on the discard bit as well as VRF writes and line
  counts. Otherwise a timeout of a killed op would set the trap of the next
  op that uses the same tag.
* The kill mask applied in the cycle after a kill covers the ops accepted up
  to and including the kill cycle, selected by dispatch sequence number. An op
  accepted in the cycle the mask is applied is not covered, even when it
  reuses the killed tag.
* The core does not reuse a killed tag in the kill cycle itself. It may reuse
  it from the next cycle on. It never commits an op in the cycle it kills that
  op or an older one.
* A VRF write that wb makes in the cycle the kill arrives is not blocked,
  because the kill takes effect one cycle later. Vector issue must not give a
  killed op's destination registers to another op before the cycle after the
  kill.
* Kill sets the discard bit by tag. This also marks a timed-out ID of an
  already committed load whose tag was reused. That is harmless because its
  late beat is dropped by the timeout flag.
* The read watchdog runs from the AR handshake. A beat and a timeout in the
  same cycle count as the beat.
* Replies for requests of killed ops are dropped by their position in xlat's
  in-order request queue, never matched by tag.
* The model treats a contiguous load whose pre-translation faults as wide.
  The RTL takes the narrower rule that the faulting page adds no range to the
  load, because the load's own pass takes that page's fault from the check,
  without a new translation, so no byte of the page is read.
* A perform pass of the next committed store may start while the previous
  store still waits for B, because writes to common bytes wait in st anyway.
* The op named during a pass starts in the cycle after the pass's last line,
  and the next op is named again when the named op is killed.

Counterexamples and their tests
-------------------------------

Both counterexamples came from the message model while it was written. The
design rule already covered each of them, and the model was wrong. They
become directed top-level tests because the RTL can make the same mistake.
The pipeline model reported a commit and a kill of the same op in one cycle.
That is outside the core's contract, so it is an assertion in the core model
and the bound checker, not a test.

.. list-table:: Directed tests from the models
   :header-rows: 1

   * - Case
     - Sequence and timing
     - Expected outcome
   * - Late page fault above a timed-out line
     - Set the watchdog limit to its minimum. Dispatch a unit-stride load
       whose first line is on page A and whose second line is on page B.
       The TLB hits for A and faults for B. AXI holds the read of the first
       line past the watchdog limit and returns it afterwards.
     - Trap with an access fault at the first line's lowest active element
       (vstart of that element), not the page fault on the second line. No
       VRF write for the first line, the late beat is dropped, and the ID is
       freed after it.
   * - Load after a committed, partly sent store
     - Dispatch a store whose element 0 is on line L of page A and whose next
       element faults on page B, then a younger load that reads line L
       (a second run reads it through another virtual page mapped to the
       frame of A). The store completes with a trap at the faulting element
       and is committed. Its write of line L goes out and the memory holds
       its B for 50 cycles.
     - The load issues no AR for line L until B has returned and the store
       has left ord. The load returns the store's data.

What the models leave out
-------------------------

The message model leaves out the following: fence and the page cache,
unordered indexed and strided loads, fault-only-first (it differs from a
unit-stride load only in what the completion reports), segments, masks with
element 0 only or no element active, element 0 on page 0, byte strobes
(overlap is per line), line splitting and coalescing, operand capture (a store is captured at dispatch), SECDED, AXI
error responses other than the read timeout, two kills in consecutive cycles
(one kill is pending at a time), and more than two ops per round. Its wb
consumes entries in any order, which covers the arrival order. An ordered
indexed op issues its next line only after wb has consumed the previous one,
a little later than the design's R arrival.

The pipeline model leaves out addresses, data and faults: a load's range
either meets every older store or none. It has no miss-retry and no read
timeout, allocates a read ID when the AGU sends the line instead of at the AR,
lets wb consume a beat in its arrival cycle, and may return a beat before its
TLB reply. It does not model VRF port A, prefetch, capture timing or fence.
At most four ops are dispatched per round.

The fence acceptance rule (no op held, no write or TLB request outstanding) is
not checked by either model.
