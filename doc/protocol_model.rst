Protocol models
===============

The ordering, kill and read-ID rules of the LSU are model-checked in Murphi
with rumur before the ordering and kill-drain logic is written. There are four
models under ``model/``. The message model follows one op at a time through
dispatch, translation, AXI and wb, with every message as its own step, so any
interleaving of messages is explored. The pipeline model steps ord, the queue
and the AGU one clock at a time with all their tables and asks whether the
scheduling can stall forever or leak an entry. The gather model checks the
rules that came with the list ops (ordered issue, checked load frames,
destination restore of gathers, wide list loads) at message level. The write
model checks the write tracker, the write watchdog and the imprecise errors
before that part of st is written.
``make model`` builds them with rumur into ``build/model/``, compiles them
with ``cc -O2 -mcx16``, and runs each on two threads under the wall-clock
limit ``MODEL_TIMEOUT`` (1200 s unless set). It
fails when a checker reports an error, times out, or does not print its normal
completion line. It is not part of CI.

Every model lets the core kill any uncommitted op, so a state that is stuck
until something is killed always has a way out and would never be reported as
a deadlock. Each model therefore has a ``no kill`` step that gives up kills
for the rest of the round. The stuck state then has a copy without kills, and
that copy is reported.

Message model
-------------

The model holds the ops from dispatch until a load commits or a store leaves
ord. Each op has two elements and each element is one line. A core process
dispatches in order, commits the oldest op once it has completed, and kills
any uncommitted op. A kill marks the op and every younger op at once, and the
kill is applied in a later step, so every other message can fall between the
kill and its effect. An op dispatched in that window is killed as well. A
completion of a removed op may also fall in that window, which stands for the
kill cycle; the core discards it and never commits the op. Kills
are allowed until the round's ``no kill`` step.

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
indexed store), a kill of any uncommitted op or of the op dispatched in the
same cycle (until the round's ``no kill`` step), a commit of the oldest op, a
TLB reply, one R beat and one B. Inside the cycle the registered kill from the
previous cycle is applied first, then beats, B and TLB replies are taken, the
AGU runs, ord names the next op, completions, commits and store departures are
made, the queue moves into ord, and the new kill and dispatch are registered.

The kill lookup counts the op being dispatched as held, so a kill that names
it removes that op alone when the kill is applied in the next cycle. A
dispatch in the cycle that applies a kill takes the killed tag, because the
core may reuse it from then on.

The AGU runs one pass at a time and sends one line per cycle. It stalls only
when no TLB credit, read ID (load pass) or tracker entry (perform pass) is
free. A TLB credit is free again in the cycle after its reply. While a pass runs,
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
committed store, and that no state is stuck. A ghost flag marks, from the
core's side, every op that a kill removes: the named op and every younger
one, the op dispatched in the kill cycle included. Once the kill has been
applied, such an op must be gone. It never sends a line, has a beat counted,
completes or is committed, and its tag must be free for the dispatch of the
next cycle. The model has no VRF, so the counted beat stands for the VRF
write. Once everything has drained the model starts over, so a hold that
never releases, a slot that is never freed or a pass that never ends shows up as a state whose only moves stutter. Every
other move makes progress (a line sent or returned, an op moved on), so
there is no cycle without progress that stuttering detection would miss.

Gather model
------------

The gather model has four parts, one per start state, which share the op
records, the core and the kill but never meet in one state. As in the message
model, every message is its own step, a kill is marked in one step and applied
in a later one, and ops accepted in between are killed too. The core commits
the oldest completed op and may kill one uncommitted op per round. Kill drops
every unit's items by tag, and a read ID of a killed tag gets its discard bit.

**Ordered issue.** Ops are ordered gathers, unordered gathers and ordered
scatters of two lines each. The AGU runs one pass at a time and puts its lines
into an in-order line stream, and rtrk and st take load and store lines from
its head. rtrk keeps one register for the ordered read that still waits for its
beat. It is set when an ``ld_ord`` line raises ARVALID and cleared by the R
beat of that ID, and the next ``ld_ord`` line waits at the head of the stream
while it is set. st does the same for ``sl_ord`` writes and their B. There is
one AR register, so ARs leave in stream order. A read can time out, and its
late beat still arrives and frees the ID. List loads wait in ord until every
older store has left. The model checks at every ordered AR that the op's
previous line has had its R beat and that no earlier ordered read (of any op,
killed ones included) is still waiting for its beat, and the same for ordered
AWs and B. It also checks that wb never counts a line twice or for a killed
op, that every line of a committed load and of a store was performed once,
and that nothing deadlocks.

**Checked load frames.** Ops are contiguous loads and stores with two lines
on virtual pages (0, 0), (0, 1) or (1, 1), both lines active or only line 1.
Line k is line k of its page, so a load and a store meet when they use one
frame and one k. Each virtual page maps to frame 0, frame 1 or a fault, and
translation goes through a two-entry page cache that does not keep faults. A
store checks its pages in one step, records the frame of every active
line and traps at its lowest active line on a faulting page; after commit it
writes those lines to the recorded frames and then leaves ord. A load that
finds an older store in ord checks its pages in one step. It is held while an
older store has not ended its check or an older store's recorded lines meet
its own checked lines below the check's trap, and its pass reads with the
checked frames and traps where the check trapped. A load with no older store
translates in its pass. Between any two steps the page table can change (one
entry per round), a page-cache entry can be evicted, and a fence can empty the
page cache when no op is held. The model checks at every read that no older
store in ord still has to write that frame and line, and at completion that a
checked load has the trap element of its check.

**Destination restore.** Ops are gathers and unit-stride loads of one line,
with or without an agnostic fill. The line faults in translation or is read,
and its beat is good or an error. The AGU sends the restore information to wb
when a gather's pass starts. wb keeps per tag the lines expected, the pass
end, the error and the restore state. When a gather with an error has ended
with nothing outstanding, wb raises a restore request, and it completes the
gather after the last restore fill has been written. The AGU takes a request
only between passes and never starts a pass while one waits. It reads the
``NREG`` old registers through port A one at a time (a read goes out only when
its landing register is free, because port A cannot stall) and offers each
fill to wb on the fill channel that agnostic fills also use. wb accepts a fill
into a write stage and writes it in a later step. Kill drops, by tag, wb's
state, the restore job, the port-A read, the offered fill and the write stage.
The model checks that wb never counts or writes for another op that holds the
same tag, that no VRF write comes from a killed or completed op, that a gather
completes only after ``NREG`` restore writes, that only gathers are restored,
that every op that is not killed completes exactly once, and that nothing
deadlocks.

**Wide list loads.** Up to three ops of one line each in a three-entry op
table. There are two tags, so the tag of a committed store that has not left
ord is reused. A store completes at its check, trapping at its line or not,
writes after commit and then leaves ord. A list load reads when no store that
the age matrix marks as older is in ord, and leaves ord when it reads. At
allocation ord writes the new entry's row from the valid entries and clears
its column in every other row. The model checks that a list load never reads
while an older store still has to write, that the age matrix agrees with the
dispatch order, and that nothing deadlocks.

.. list-table:: Gather model sizes
   :header-rows: 1

   * - Item
     - Ordered issue
     - Checked frames
     - Restore
     - Wide loads
   * - Ops live, dispatched per round
     - 2, 3
     - 2, 2
     - 2, 3
     - 3, 4
   * - Lines per op
     - 2
     - 2
     - 1
     - 1
   * - Tags
     - 2
     - 2
     - 2
     - 2
   * - Read IDs, tracker entries
     - 3, 2
     - none
     - 3, none
     - none
   * - Other
     - line stream of 2 items
     - 2 pages, 2 frames, 1 page-table change per round
     - 2 restore fills per gather
     - 3 op-table entries
   * - Kills per round
     - 1
     - 1
     - 1
     - 1

Write model
-----------

The write model follows committed stores from commit to their last B, with
the write tracker, the write response watchdog, the imprecise errors, the
error log and the fence. Stores are dispatched, committed in order, or killed
by tag as in the other models (one kill per run, applied in a later step).
Capture and check are not modelled, so a store has completed once it is
dispatched. After commit the stores perform one pass at a time in commit
order. A pass takes its line writes in element order. Each line is either
suppressed (a double-bit error in its data slot or operand image, or a fault
on its perform-pass translation) or sent as AW and W together into a free
tracker entry. A line waits while a tracker entry holds a strobed byte in
common with it on the same line, and a waiting line stalls its pass and every
pass behind it.

AXI does not order writes with different IDs, so the memory applies a write
at any step between its AW and its B. An OKAY response comes only after the
write has been applied. SLVERR or DECERR may come with or without it. The
watchdog can time out any write that has no B yet, which stands for every
setting of ``WR_WDOG``. In the second start state a timed-out write may also
lose its B for good. Software takes the interrupt in one step that empties the
log, clears the overflow flag and clears ``IRQ_STATUS``.

A tracker record has two flags that the design keeps together: ``valid`` for
the write on the bus from AW to B, and ``hold`` for the tracker's own
allocation, which blocks the entry's ID and holds later lines. Keeping them
apart lets a copy of the model free the entry while its write is still on the
bus.

.. list-table:: Write model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Stores per run, op table
     - 2, 2
   * - Line writes per store
     - 2, each with no byte, one byte or both bytes strobed
   * - Physical lines, bytes per line
     - 1, 2
   * - Write-tracker entries, tags
     - 2, 2
   * - Error log entries
     - 1
   * - Kills and fences per run
     - 1 and 1, each at any point

The model checks these properties:

* Memory takes the writes to every byte in commit order and element order.
  Each applied write must be younger than the value it replaces.
* At the end of a run, every byte whose last sent write had no error or
  timeout holds that write's value. A suppressed line is never sent, so its
  bytes keep the value before it.
* Lines are sent in commit and element order, only by committed stores that
  were not killed. A kill never reaches a committed store.
* No AW uses an ID whose previous write has not had its B.
* Every write is logged at most once. ``IRQ_STATUS`` [0] is set while the log
  holds an entry, and [1] while the overflow flag is set.
* A store's count of writes in flight always equals its tracker entries that
  have not timed out, and a fence is accepted only when no write is counted.
* No deadlock. A run ends when every store has left, the fence has been
  accepted and every tracker entry is free or has lost its B. The only other
  state that may have no move is one where a pass waits on an entry whose B
  will never come.

The model does not start over, so it is built with rumur's ``stuck``
deadlock detection and ends in a final state. Every step makes progress, so
there is no cycle that this detection would miss.

Results
-------

The models were run with rumur 2025.02.02 on two threads, through
``make model``. The gather model's line is the sum of its four parts.

.. list-table:: Model runs
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - messages
     - 3,901,252
     - 18,550,842
     - 81 s
     - no error found
   * - pipeline
     - 770,428
     - 9,210,900
     - 150 s
     - no error found
   * - gather
     - 4,031,856
     - 20,157,075
     - 159 s
     - no error found
   * - writes
     - 707,848
     - 3,836,134
     - 19 s
     - no error found

The write model's line comes from a later ``make model`` run on a machine
with a load average of about 13. In that run the other three found no error
either, with the same state counts, but took 156 s, 257 s and 272 s. The
pipeline and gather models are therefore close to the 300 s limit on a busy
machine.

The change that lets a completion meet the kill of its op in the kill cycle
(message and gather models) and returns a TLB credit only in the cycle after
its reply (pipeline model) was checked on a machine with a load average of 28
to 65. The message model ran through ``make model``. The pipeline model hit
the 300 s limit there, so it and the gather model were run from the binaries
that ``make model`` built, without the limit.

.. list-table:: Model runs after the kill-cycle completion change
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - messages
     - 3,901,252
     - 19,158,586
     - 142 s
     - no error found
   * - pipeline
     - 884,300
     - 10,276,558
     - 958 s (348 s of CPU)
     - no error found
   * - gather
     - 4,031,007
     - 20,442,869
     - 1,195 s (364 s of CPU)
     - no error found

On an idle machine the pipeline model would need about 175 s, from its CPU
time on two threads, but that has not been measured. The write model does not
represent completions or TLB credits and was not run again.

The pipeline model with the kill of the op dispatched in the kill cycle
(Pipeline model) was built and run as ``make model`` does, beside other jobs,
and so was the model before that change on the same machine. The other three
models do not have that kill and were not run again.

.. list-table:: Pipeline model runs before and after the same-cycle kill
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - pipeline, before
     - 884,300
     - 10,276,558
     - 149 s (load average 7 to 10)
     - no error found
   * - pipeline, after
     - 959,720
     - 10,673,145
     - 158 s (load average 14 to 15)
     - no error found

A copy of the model with the old kill lookup, which finds only tags held
before the cycle, failed after 2 states. In the first cycle that dispatches an
op and kills its tag, no kill is registered, so the removed op stays in the
queue with no kill pending. With that invariant taken out, the copy failed on
the removed op sending a line three cycles later.

Each part of the gather model was also run alone, by building a copy with
only its start state.

.. list-table:: Gather model parts run alone
   :header-rows: 1

   * - Part
     - States
     - Time
   * - ordered issue
     - 926,686
     - 24 s
   * - checked load frames
     - 2,806,698
     - 111 s
   * - destination restore
     - 245,284
     - 7 s
   * - wide list loads
     - 53,188
     - 2 s

The ``no kill`` step was added to the message and pipeline models together
with the gather model, which roughly doubled their state counts. Before it,
on eight threads, the message model explored 1,950,610 states in 45 s and the
pipeline model 385,214 states in 83 s. Neither run, before or after, found an
error.

Two faults were planted in copies of the message model to confirm that its
properties fire: wb writing without looking at the discard bit, and a kill
that does not set the discard bit of an ID still waiting for ARREADY. Both
were reported as a killed tag reaching wb, within 3 s. Faults planted in
copies of the gather model are listed with the counterexamples below.

Larger sizes did not finish within the limit. Without a limit on dispatches
the message model passed 36 million states in 300 s (before symmetry
reduction was used), and with three ops per round and both elements always
active it passed 15 million states in 300 s. The gather model's checked-frames
part with two page-table changes per round, and before kills were limited to
one per round, explored 3,281,404 states in 146 s. That left too little room
for the other parts, so it allows one change per round. The pipeline model
with rumur's liveness properties (the op table drains, each held op starts)
did not finish its liveness proof in 290 s, which is why stuttering detection
with a restart replaces them.

The write model also did not finish at larger sizes. With two physical lines,
two stores per run and ordered indexed stores, it passed 5.6 million states in
300 s, and with three stores 10 million, both without an error. It was then
cut to one line of two bytes, which still gives lines with common and with
disjoint strobes, and the ordered stores were taken out. Seven faults were
planted in copies of the write model (cases W1 to W7 below). Each was
reported within 10 s on one thread, after 1,863 to 235,800 states.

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
* A completion of a removed op is not blocked in the kill cycle either, so the
  completion output needs no path from the kill port. The core discards a
  completion whose tag it kills, or whose op is younger than the one it kills,
  in that cycle. No completion of a removed op comes after the kill cycle. The
  message and gather models allow a completion between the kill and its
  application. After it the op is gone, and the gather model also asserts
  that no completion of a removed op is sent outside that window.
* Kill sets the discard bit by tag. This also marks a timed-out ID of an
  already committed load whose tag was reused. That is harmless because its
  late beat is dropped by the timeout flag.
* The read watchdog runs from the AR handshake. A beat and a timeout in the
  same cycle count as the beat.
* Replies for requests of killed ops are dropped by their position in xlat's
  in-order request queue, never matched by tag.
* The message model treats a contiguous load whose pre-translation faults as
  wide. The RTL takes the narrower rule that the faulting page adds no range
  to the load. This is safe only because a checked load never translates its
  pages again (see the gather decisions below). The earlier argument, that the
  page faults again in the load's own pass because the TLB answers the same
  until a fence, is wrong: the page table can change and the page-cache entry
  can be evicted between the check and the pass without any fence (case G4
  below).
* A perform pass of the next committed store may start while the previous
  store still waits for B, because writes to common bytes wait in st anyway.
* The op named during a pass starts in the cycle after the pass's last line,
  and the next op is named again when the named op is killed.

The gather model added these.

* rtrk keeps one register for the ordered read that still waits for its
  beat, and st one for the ordered write that waits for its B. The register is
  cleared only by that ID's R beat or that entry's B. A read timeout, a kill
  and the discard bit leave it set, so the first ordered line after a killed
  ordered op waits for the killed op's last beat (cases G1 and G2).
* By the same rule a write timeout does not release the ordered write
  register, and the tracker entry stays allocated until its late B. Neither
  model checks the ordered case: the gather model has no write timeouts, and
  the write model, which covers them, has no ordered stores.
* A held ordered line stops the line stream behind it in xlat, loads and
  stores alike. That cannot deadlock, because the hold waits only for a
  response from the slave.
* A checked load never translates its checked pages again, including a page
  whose check faulted. Because ord does not know a load's mask, the trap
  element of a faulted page is found in the pass: the pass sends no line for
  that page and binds the fault to its lowest active element. The model binds
  it at the check, which gives the same element.
* A checked load whose active elements all lie on a faulted page still ends
  its pass, with an end item only, and traps (case G3).
* The frames property is by physical address. When a load and a store use
  one virtual page and the page table changes between their checks, they can
  get different frames, and the load then reads its own frame without
  waiting. RISC-V allows this without an SFENCE.VMA, and the core fences after
  page-table changes.
* wb keeps consuming beats and accepting fills of every tag while a restore
  request waits. If it refused agnostic fills, a pass whose fill waits could
  never end, and the AGU takes a request only between passes (case G5).
* wb clears a tag's restore information when the tag completes and when it is
  killed (case G6). It completes a gather after its last restore fill has been
  written, not when that fill is accepted (case G7).
* In the kill cycle the AGU drops the restore job, the port-A read and the
  offered fill of a killed tag (case G8).
* When ord allocates an entry it clears the entry's column in every other row
  of the age matrix (case G10).

The write model added these. The Interface specification states them under
Errors (Write watchdog, Write errors and the error log) and Ordering, except
how a suppressed line passes the write tracker, which is internal (Unit
interfaces, Errors, SECDED and watchdogs).

* A write timeout is logged once with cause 3 and raises the interrupt. It
  takes the write off its store's count of writes in flight, so the store can
  leave ord once its pass has ended. The tracker entry stays allocated, with
  its line and strobes, until the late B. So its AWID is not reused, and later
  writes with a byte in common on that line still wait (cases W1 and W3).
* The late B frees the entry and does nothing else. Whatever its BRESP, it
  logs nothing and changes no count (W4).
* A B that never comes keeps its entry for good. A later write with a byte in
  common on that line then never goes out, and its pass and every pass behind
  it stall. Other writes go on with one entry fewer. Only reset recovers, and
  the cause 3 entry is the report. Freeing the entry instead lets the late
  write land over a younger one that was never logged (W1), which we take to
  be worse than a hang that was logged. The same holds for the ordered write
  register, so the gather decision that a held ordered line cannot deadlock
  needs every B to come.
* A line suppressed for causes 4, 5 or 6 sends nothing, takes no tracker
  entry, does not wait for the overlap hold and is not counted in flight. It
  is logged once and the pass goes on with the next line (W6).
* A B with SLVERR or DECERR takes the write off the count as OKAY does and is
  logged once. Its bytes then hold whatever the slave left, old or new.
* An error that finds the log full is dropped and sets the overflow flag. It
  is not logged later.
* A write is outstanding for the fence while it is counted in a store's
  writes in flight. A timed-out write whose B has not come is not, or a lost B
  would hold every later fence (W5). Because a store leaves ord only with its
  count at zero, the fence needs no check beyond an empty op table on the
  write side.
* With the first rule, a younger load that an older store's range holds is
  released when the store leaves, which after a timeout is before the late B.
  The load may then read the bytes from before the write. That write is
  already logged as failed, so we accept it. This model has no loads and does
  not check it.
* Two rules come from the read side and are not shown here, because the model
  works at message level: a B and a timeout in the same cycle count as the B,
  and the watchdog runs from the AW handshake.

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

The gather model met two counterexamples while it was written (G3 and G9).
In both the model was wrong and the design rule covered the case. To confirm
that its properties fire, one fault was then planted per rule the RTL could
get wrong, each in a copy of the model with only the part concerned, and each
was reported within 8 s. The traces of the planted faults are cases the RTL
can get wrong, so they are directed tests too. G4 is the old rule for a load
whose check faults, and its trace shows that rule was unsafe (see Decisions).
A further planted fault, a load pass that translates every checked page
again, was reported with a page-table change between the load's and the
store's checks. Its test is G4's.

.. list-table:: Cases from the gather model
   :header-rows: 1
   :widths: 5 20 30 30 15

   * - ID
     - Found by
     - Sequence and timing
     - Expected outcome
     - Test
   * - G1
     - planted: rtrk clears the ordered read register on a read timeout
     - Minimum read watchdog limit. An ordered gather (``vloxei64``) with
       elements on two lines A and B. AXI holds the read of A past the limit
       and returns it later.
     - The AR of B is raised only after the late R beat of A. The gather
       traps with an access fault at A's lowest element.
     - ``pm_g1_ordered_timeout_next_ar``
   * - G2
     - planted: a kill clears the ordered read register
     - Ordered gather X (tag 3) issues its read of line A, and AXI holds the
       beat. X is killed. Ordered gather Y reuses tag 3 and has its first
       line on B.
     - Y raises no AR until A's beat has arrived. A's beat is discarded, its
       ID is freed after it, and Y completes with memory data.
     - ``pm_g2_ordered_kill_reuse``, ``ordered_gather_kill_reuse``
   * - G3
     - model, while written
     - A store to page 0 is in ord, so a younger masked ``vle64`` is checked.
       The load's only active element lies on page 1, which is unmapped.
     - The load's pass sends only its end item, no AR, and the load traps
       with a load page fault at that element.
     - ``pm_g3_checked_fault_only_active``
   * - G4
     - planted: the old rule, which translates a faulted check page again in
       the pass
     - Page 0 unmapped. A store to line 1 of page 1 (frame F) is committed
       and its B held. A younger ``vle64`` of line 1 of page 0 is checked,
       and page 0 faults. Page 0 is then mapped to F before the load's pass,
       with no fence (the page cache holds no entry for a fault).
     - The load traps with a load page fault at its first active element on
       page 0 and sends no AR to F. Under the old rule it read F before the
       store's write and completed as done.
     - ``load_fault_at_check_then_mapped``
   * - G5
     - planted: wb refuses agnostic fills while a restore request waits
       (deadlock)
     - A gather faults in translation. Before wb raises its restore
       request, the AGU starts the pass of a tail-agnostic unit-stride load
       whose fill is then offered to wb.
     - The fill is accepted, the load's pass ends, the AGU takes the restore,
       and both ops complete.
     - ``pm_g5_restore_with_fill``, ``gather_fault_with_fill``
   * - G6
     - planted: wb keeps the restore information of a tag after completion
     - A gather with tag 5 completes without trap and is committed. A
       unit-stride load reuses tag 5 and faults.
     - The load traps with no port-A read of the gather's VDOLD and no
       restore write.
     - ``pm_g6_restore_info_cleared``, ``restore_tag_reuse``
   * - G7
     - planted: wb completes when the last restore fill is accepted
     - A gather with EMUL 2 traps, so two restore fills are sent.
     - The completion comes after the VRF write of the second restore fill.
     - ``pm_g7_cpl_after_restore_write``
   * - G8
     - planted: the AGU keeps a killed tag's restore job
     - A trapping gather (tag 2) is killed after the AGU has taken its
       restore request. A new gather reuses tag 2.
     - No VRF write to the killed gather's destination after the kill
       cycle. The new gather's lines and completion are its own.
     - ``pm_g8_killed_restore_reuse``, ``restore_kill_reuse``
   * - G9
     - model, while written
     - A list load's only beat arrives in the cycle its kill arrives, and
       the tag is reused by a new list load.
     - No completion for the killed load. The new load completes with its
       own data.
     - ``pm_g9_list_beat_in_kill_window``
   * - G10
     - planted: allocation writes the new entry's age row but leaves its
       column in the other rows (deadlock)
     - Store S1 (trapped at element 0) in entry 1, a younger list load L in
       entry 0. S1 is committed and leaves. A store S2, younger than L, is
       allocated entry 1.
     - L is not held by S2. L completes, then S2 is committed and performs.
     - ``pm_g10_younger_store_no_hold``, ``list_load_between_stores``
   * - G11
     - planted: the list-load hold looks only at uncommitted stores
     - A ``vse64`` to line A is committed and its B held. A younger
       ``vluxei64`` reads line A.
     - The gather raises no AR until the store's B has returned and the
       store has left ord, and it returns the store's data.
     - ``pm_g11_list_waits_committed_store``, ``gather_after_held_store``

The write model met no counterexample while it was written. Every case
below comes from a fault planted in a copy of it, one for each rule of the
write side that the RTL could get wrong or that we had to choose. The model's
traces have both writes in one store, as a scatter with a repeated index
would, and the tests use two unit-stride stores instead until scatters are
built. Every test sets ``IRQ_ENABLE`` to 3 and checks the log through APB.

.. list-table:: Cases from the write model
   :header-rows: 1
   :widths: 5 20 30 30 15

   * - ID
     - Found by
     - Sequence and timing
     - Expected outcome
     - Test
   * - W1
     - planted: the tracker entry stops holding at the timeout but keeps its
       ID
     - ``WR_WDOG`` is 100. ``vse64`` S1 writes line A. The memory holds its
       B 400 cycles and applies its data just before that B. ``vse32`` S2
       writes bytes 0 to 31 of A and is committed after S1.
     - One log entry, cause 3 with A's address, and ``irq`` about 100 cycles
       after S1's AW. S2's AW comes after S1's late B. A ends with S2's bytes
       0 to 31 and S1's bytes 32 to 63. S2 and the late B log nothing.
       Under the fault, S1's late data lands over S2's.
     - ``pm_w1_timeout_holds_overlap``
   * - W2
     - planted: the tracker entry and its ID are freed at the timeout
     - As W1.
     - No AWID is used again before the B of its previous write. Under the
       fault, S2 takes S1's ID while S1's write has no B.
     - ``pm_w1_timeout_holds_overlap``
   * - W3
     - planted: a store counts a timed-out write until its late B
       (deadlock)
     - ``WR_WDOG`` is 100. ``vse32`` S1 writes bytes 0 to 31 of line A. The
       memory applies its data at the AW and never returns its B. The core
       then asks for a fence, and after it dispatches a ``vle64`` L of A, a
       ``vse32`` S2 to bytes 32 to 63 of A and a ``vse64`` S3 to bytes 0 to 7
       of A, and commits each. The test ends 2,000 cycles later.
     - Cause 3 is logged once with ``irq``. The fence is accepted after the
       timeout. L completes with S1's bytes. S2's AW goes out without
       waiting and its B logs nothing. S3 completes, but its AW never goes
       out. No other log entry.
     - ``pm_w3_timeout_b_never``
   * - W4
     - planted: a late B with SLVERR is logged as well
     - ``WR_WDOG`` is 100. ``vse64`` S1 writes line A, and its B comes 400
       cycles later with SLVERR. ``vse64`` S2 then writes A.
     - Exactly one log entry, cause 3, and no overflow. S2's AW comes after
       S1's late B, and S2's OKAY logs nothing.
     - ``pm_w4_late_error_b``
   * - W5
     - planted: the fence waits until every tracker entry is free
       (deadlock)
     - As W3.
     - The fence is accepted after the timeout although S1's B never comes.
     - ``pm_w3_timeout_b_never``
   * - W6
     - planted: a suppressed line is counted as a write in flight (deadlock)
     - ``vse64`` at LMUL 2 writes lines A and B. After it completes and
       before it is committed, the testbench flips two bits of the store
       slot that holds B's data. The core commits it, then asks for a fence
       and dispatches a ``vle64`` of B.
     - AW for A only. One log entry, cause 4 with B's address, and ``irq``.
       The fence is accepted, and the load returns B's old data.
     - ``pm_w6_suppressed_line_leaves``
   * - W7
     - planted: a kill matches the tag alone
     - Store S1 (tag 1) is committed and performing. Store S2 reuses tag 1
       and is killed.
     - S1's writes all go out, and S2 sends none.
     - ``store_tag_reuse`` (design review S1)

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

The gather model leaves out the following. In the ordered-issue part:
translation faults, masks, read errors other than the timeout, write
timeouts, strobe overlap in the write tracker, and more than one kill per
round. In the checked-frames part: TLB latency and miss-retry (a check or a
translation is one step, both pages of a check in the same step), more than
one page-table change per round, wide stores and list loads, split elements,
and the AXI side (a store's write is one step from AW to B). In the restore
part: more than one line per op, byte masks of the restore fills (only their
number is counted), store capture on port A, more than one port-A read in
flight, and the completion arbiter beyond its kill suppression. In the
wide-loads part: more than one line per op and the timing of a store's check
and capture. Its stores complete in the step of their check. Every part
allows one kill per round, and the line stream, the ID free list and wb are
reduced to what each part needs.

The write model leaves out loads and their holds, so the early release of a
load after a timeout is not checked. It also leaves out capture and check (a
store completes when dispatched), store traps (a trapped store is one whose
lines above the trap have no byte), ordered indexed stores and the ordered
write register, more than one physical line, more than two stores per run
and two lines per store, the split of AW and W and AXI backpressure, the
watchdog timer (a timeout is a step that may come at any time before the B,
which covers every limit), same-cycle races, the address and cause in the log
beyond the three kinds of error, single-bit errors and the corrected-error
counters, and software that clears ``IRQ_STATUS`` while the log still holds
entries. An operand-image error is one suppressed line in the model, although
a corrupt mask or index image can touch every line of the store.

The message, gather and write models have no clock. Their kill names an op
dispatched in an earlier step, and an op dispatched between the kill and its
application is removed with it but cannot be the one named. A kill that names
the op accepted in its own cycle is checked only in the pipeline model.

The fence acceptance rule (no op held, no write or TLB request outstanding) is
checked only for writes, by the write model. The checked-frames part only lets
a fence happen when no op is held.
