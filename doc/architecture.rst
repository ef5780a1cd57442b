Gersau-FAU microarchitecture
============================

Gersau-FAU executes atomics and synchronization requests beside one slice of
the last-level cache. Requests arrive on the credited fabric request channel,
wait in a 128-entry request buffer, are ordered per 64-byte line by the
line-order scheduler and execute in the ALU pipeline on lines that the unit
owns. The ownership agent obtains lines from the home node and the owned-line
store keeps them. Barriers and parked waiters live in the synchronization unit
and hold no request buffer entry.

The whole block runs on one clock (``clk``) with one active-low reset
(``rst_n``), which ``fau_reset_sync`` in ``fau_ready_ctrl`` synchronizes on
both edges. Every unit receives the synchronized reset.

Sizes
-----

Every size is a parameter of ``fau_pkg``. The shipped block uses the defaults.
RAMs sit behind ``fau_ram_1p`` and ``fau_ram_1r1w``, which map to the ASAP7
fakeram and fakeregfile macros in synthesis (29 macros in all).

======================  ===========  ==================================================
Item                    Default      Implementation
======================  ===========  ==================================================
request buffer          128          ``fau_ram_1r1w`` 128 x 359 (6 register files)
arrival queue           128          ``fau_ram_1r1w`` 128 x 174 (3 register files)
line table              64           flops, next pointers 128 x 7 in flops
owned-line store        64 x 8 ways  data 8 x ``fau_ram_1p`` 256 x 128, tags 8 x
                                     ``fau_ram_1r1w`` 64 x 64, state and LRU in flops
partials                8 x 8 lanes  flops
fill landing buffer     2 lines      flops
write-back buffer       4 lines      flops
ownership trackers      48           flops
ReadOwn and CompAck     64 each      2 x ``fau_ram_1r1w`` 64 x 64
queues
barrier contexts        64           flops
wait table              256          keys and flags in flops, payload ``fau_ram_1p``
                                     256 x 128, deadlines ``fau_ram_1p`` 256 x 32
region table            16           flops, shadow and active copy
error log               8            flops
======================  ===========  ==================================================

The reduced build (``FAU_REDUCED``) has 16 request buffer entries and request
credits, 8 line table entries, 8 sets of 8 ways, 2 partial slots, 4 trackers,
4 barrier contexts and 8 waiters. That build decodes only ``aux[1:0]`` of a
barrier id, so an arrival at a barrier above 3 goes to that barrier modulo 4
(barrier 5 is barrier 1). ``BAR_RESET`` likewise uses only bits [1:0].

The arrival queue exists because arrivals cannot be stalled, as they come with
credits, while dispatch can be (a full line table, an
error response without a response credit, an apply), so every accepted request
must wait somewhere in arrival order. A register file costs far less than 128
headers in flops. The write-back buffer holds four lines because
victim reads rank last in bank arbitration and a line holds its slot for six
cycles or more. With three lines the random-miss test reached 0.443 operations
per cycle and with four 0.480 (``perf_random_lines``). Two lines were not
measured.

Units
-----

==================  ==================================================================
Module              Job
==================  ==================================================================
``fau_ingress``     credit accept, request buffer, decode and checks, error responses,
                    credit return
``fau_sched``       line table with CAM, per-line lists, line states, issue, merge
                    decision, snoop stop and drain, region in-flight tracking
``fau_store``       ordered tag pipeline, state, pseudo-LRU, victim choice, data banks
                    and their arbitration, landing buffer, outbound line path, partials
``fau_alu``         stages I, R, D, X, W, row bypass, forwarding loop, every operation
``fau_agent``       trackers, ReadOwn, CompAck, fills, write-back channel, snoop channel
``fau_sync``        barrier contexts, wait table, wake buffers, time-out sweep
``fau_egress``      response arbitration and response credits
``fau_regs``        APB register file, region table, apply, error log, interrupt
``fau_ready_ctrl``  reset synchronizer and the ready output
==================  ==================================================================

Pipelines
---------

Ingress
~~~~~~~

A flit is registered in stage A, written into the request buffer at a free
entry (a 128-bit free map with a find-first tree) and its header, entry and
low operand are appended to the arrival queue. The arrival queue is popped in
order through a three-deep prefetch into three registered stages: decode and
alignment, the region compare against the 16 active regions, and routing with a
skid register. Routing sends good requests to the scheduler, barriers to the
synchronization unit and failed requests to egress and the error log. Up to
three entries are freed per cycle (issue, merge, ingress itself), and credits
owed are returned one per cycle.

Scheduler
~~~~~~~~~

The input stage takes a snoop before a request. The CAM stage compares the
line with the 64 entries and registers the match vector. Allocations made
while a request waits are forwarded into that vector, so a match is never
stale. The action stage appends to an entry's list, allocates an entry and
sends its lookup, or holds the input (no free entry, or a hit on the reserved
entry). The issue stage picks one eligible line per cycle: a line whose fill
has just been installed first, else the current line for up to 16 ops in a
row, else the next line round-robin. A line is eligible when it is READY and
its head op's bank is not in the snooped set, and an op issues when an egress
slot is free. A bank hold from the store does not take a line out of the
choice. It cancels the pick in the cycle it is raised, because the hold
arrives late and the choice feeds the next-head update.

ALU
~~~

=====  ==================================================================
Stage  Work
=====  ==================================================================
I      scheduler issue register, request buffer read
R      flit captured, bank read unless an older op of the row is in D, X or W
D      row data from the bank, or from W or the last row written
X      operation on 32, 64 or 128 bits, merged into the row
W      row write, response or synchronization event
=====  ==================================================================

Back-to-back ops on one row take their operand from X's own result register.
This loop holds the forward mux, a 64-bit Kogge-Stone adder cut at bit 32 for
word operations, the compare for MIN, MAX and CAS, the result select and the
row merge. MIN and MAX use the same adder as ADD with the operand inverted in
stage D, so no inversion sits in the loop. A refused bank read holds R and I.

Store
~~~~~

The tag pipeline is three cycles long: tag RAM read, compare and victim
choice, result. Installs and invalidations that happen while a lookup is in
flight are bypassed into it. Every bank access is ranked per cycle as ALU
write, ALU read, snoop read, fill write, victim or release read, fold access.
Whether a non-returning add can merge is worked out by the partial sums for
every way of the looked-up set at once, and the tags select the answer with
their hit way, so the merge decision does not wait for the hit. Fill beats
are written into their two banks once the way's victim has been read out, and
a line installs in arrival order in the cycle after its last row write. The
landing buffer registers the tags' answer on the victim read-out, so the row
writes of a new line start two cycles after its first beat is taken. Victim,
release and snoop reads go through the fold adder into the write-back buffer
or a separate snoop buffer. Two victim reads can be in progress at once.

Ownership agent
~~~~~~~~~~~~~~~

ReadOwn and CompAck requests wait in two 64-entry queues in register files.
A ReadOwn is sent when a tracker is free. Fill beats enter a two-entry input
slice, are checked against their tracker at its head and pass to the landing
buffer from there. The tracker is freed when the second beat leaves the slice.
Write-back beats and snoop responses leave through two-entry slices of their
own. The readies towards the home and the store come from the slices' counts,
so no ready or valid passes through the agent in the same cycle. The snoop
sequencer takes one snoop at a time and forwards the scheduler's verdict or
the store's two data beats.

Synchronization unit
~~~~~~~~~~~~~~~~~~~~

ALU events enter a 16-deep queue that takes one per cycle. It raises the
scheduler throttle at ten entries, because up to six more events can still
arrive (one op in each of stages I to W and one issued in the cycle the
throttle is seen).

A wait entry keeps the place of its word in flops: the row of the line, the
32-bit lane in the row and whether the word is 4 or 8 bytes. A write event
carries the new row and the lanes that the write changed, which the ALU finds
by comparing the old and the new row in stage W. A waiter parks only while
its word equals its value, and it sees every later write of its line in
order. The first write that changes a lane of its word is therefore the one
that makes the word differ, and that write answers it. The write's row is
kept in one of four wake buffers, every waiter that the write answers records
the buffer, and each response takes its word from there. A buffer is free
again once none of its waiters is left in the table. A write that would
answer a waiter while all four buffers are in use waits at the head of the
queue. For each entry the decision takes the key compare and a check of four
lane bits, and no stored value is compared.

Barrier arrivals are registered, decided against their context in the next
cycle and applied to the wait table in the cycle after. The applying stage
has the payload RAM port and a response lane reserved, and the port then
serves answers and parks in this order. A barrier reset is delayed by one
cycle so that it keeps its order against the arrivals. The entry and answer
pickers search from registered state only and never offer their last pick
again in the next cycle. The time-out sweep reads one deadline per cycle. A
park writes its deadline at most once every three cycles, so that a full
sweep takes at most 384 cycles and a time-out is answered within its
512-cycle window. An entry that a write, a loss or the sweep has answered
takes no other answer.

Clocking and reset
------------------

The block has one clock. ``rst_n`` reaches only the first of the two flops of
``fau_reset_sync``, which have no reset and pass both its fall and its rise.
The second flop's output resets every other flop asynchronously, so the block
enters reset just after the second rising edge of ``clk`` after ``rst_n``
falls, and the reset reaches every output just after that edge. Because the
synchronizer has no reset of its own, the clock must run while ``rst_n`` is
low. ``fau_ready`` rises 16 cycles after the synchronized release. RAM
contents are never reset and nothing reads a RAM word before writing it.

Unit boundaries
---------------

All types are in ``fau_pkg``. A ``_valid`` without a matching ``_ready`` is a
transfer that the receiver always accepts. Where a ``_ready`` exists, a
transfer happens in a cycle with both high, and a source never withdraws or
changes a pending transfer.

Ingress to scheduler
~~~~~~~~~~~~~~~~~~~~

``ingress_sched_disp`` carries one checked request per cycle in arrival order:
its buffer entry, line address, region index and mode, opcode, size,
non-returning flag, byte offset in the line, requester id, tag and the low 64
bits of operand A (the addend of a mergeable add). Barriers and failed requests
never reach the scheduler.

Request buffer read and free
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler's issue register (stage I) drives ``sched_ingress_rd_entry``.
The whole flit of that entry appears on ``ingress_alu_rd_flit`` in the next
cycle, which is the op's first cycle in stage R. The ALU captures it there.
The scheduler frees the entry with ``sched_ingress_free`` in the cycle the op
moves from I to R, and frees a merged request's entry with
``sched_ingress_merge_free``. Ingress frees the entries of barriers and failed
requests itself. Ingress returns at most one credit per cycle and keeps a
count of credits owed.

Scheduler and store: the tag pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler sends at most one lookup per cycle on ``sched_store_lookup``.
Results return on ``store_sched_lookup_res`` in the same order, a fixed number
of cycles later (three). Kinds:

``LK_ACTIVATE``
   A line table entry wants its line. A hit on a valid way that is not
   EVICTING returns ``hit`` and the way, and pins the way. Otherwise the store
   chooses a way in the same slot: an invalid way, else the least recently
   used unwatched way without a partial, else any other way, never a pinned
   way and never a way that an ALU stage holds. The chosen way is pinned for
   the new line. If it held a valid line, that line becomes EVICTING and its
   read-out and write-back start at once. The result carries ``hit = 0`` and
   the way. If every way is pinned or held, the result has ``no_way`` and
   nothing changes.
``LK_MERGE``
   As ``LK_ACTIVATE`` for a non-returning add in an OWNED region whose line
   has no queued op. If the line is resident, not EVICTING, not watched and
   a partial slot can be had, the add is accumulated into the line's partial,
   the way is not pinned, and the result has ``merged``. Otherwise it behaves
   as ``LK_ACTIVATE``.
``LK_SNOOP``
   Reports ``hit`` with the way for a resident line, ``evicting`` for a line
   whose write-back has been decided but whose first write-back beat has not
   yet been accepted by the agent, and neither for a line that is not
   resident. It changes no state, except that a hit pins the way so that
   no victim choice can take the line before the snoop read. The entry that
   takes the snoop clears that pin when it retires, and an entry of the line
   must not retire while the ``LK_SNOOP`` is in flight.

``partial`` in a hit result tells the scheduler that the line has an unfolded
partial. Before the first non-mergeable op of such a line issues, the
scheduler sends ``sched_store_fold`` and waits for ``store_sched_fold_done``.

The scheduler clears a pin with ``sched_store_unpin`` when a line table entry
retires. An entry retires only when its queue is empty, its CompAck has been
accepted and no op of the line is in stage I, R, D or X. An op in W is not
waited for, because W never holds and its row write is done before the store
sees the registered unpin or release. The retire and release decisions are
registered in the scheduler, so a retiring entry spends one cycle in a closing
state in which it takes no request and no snoop claims it.

Fills
~~~~~

The agent passes fill beats to the landing buffer with the line table entry,
location and line tag (``agent_store_fill``). The store installs a line once
both beats are in and its way's victim, if any, has been read out. Installing
writes the four rows, the tag, valid and clean state, then pulses
``store_sched_filled`` with the entry. The scheduler moves the entry to READY
and gives it issue priority.

Snoop read, release and loss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sched_store_snoop`` asks the store to read a drained line for a snoop. The
store reads the four rows through the fold adder, passes two beats to the agent
on ``store_agent_snp``, invalidates the way, reports a loss on
``store_sync_loss`` and pulses ``store_sched_snoop_done``. The way stays pinned
while the entry lives. The line's partial, if any, is added on the way out. A
fold of the line that has written no row yet is dropped when the snoop
arrives, and no fold of the line starts in that cycle, because the snoop read
would otherwise wait for the whole fold.

``sched_store_release`` starts the write-back of a drained PASSTHRU line. The
way becomes EVICTING in that cycle. The store reads the line through the fold
adder, passes it to the agent on ``store_agent_wb`` marked dirty or clean,
invalidates the way, reports a loss and pulses ``store_sched_release_done``.

Victims take the same outbound path. Every line that leaves the store is
written back, clean or dirty. EVICTING ends when the first beat of the line's
write-back has been accepted by the agent.

ALU and store
~~~~~~~~~~~~~

``alu_store_rd`` asks for one bank row in stage R and ``store_alu_rd_gnt``
answers in the same cycle from registered state. The row arrives on
``store_alu_rd_data`` in the next cycle (stage D). A refused read holds stage
R, and ``alu_sched_stall`` holds stage I. The ALU works out the refusal itself
from its own stage W and from the banks that a store access blocks in this
cycle, which the arbiter decides one cycle ahead and sends from a flop
(``store_alu_rd_block``). The stall therefore never waits for the grant or for
a store request. ``alu_store_wr`` writes one
whole row in stage W and is never refused. It also marks the way dirty.

Bank arbitration ranks, per bank and cycle: ALU write, ALU read, snoop read,
fill write, victim or release read, fold access. An access refused for two
cycles raises its bit in ``store_sched_bank_hold`` for one cycle, and the
scheduler issues no op to that bank in that cycle. In the cycle after a snoop,
fill, victim, release or fold access was refused and none of them was granted,
they also rank above the ALU read. The outbound path also tells the banks one
cycle ahead which banks its snoop read will request. Those banks refuse the ALU
read in that cycle unless it was refused in the cycle before, so a snoop read
loses its first cycle only to an ALU write or to an ALU read already waiting.
A snoop read that waits for the fold of its line is announced in the last
cycle of the fold. Against ALU traffic alone, a snoop, fill, victim, release
or fold access is then refused for at most 7 cycles in a row and an ALU read
for at most 4. While a snoop is open, from
its arrival at the scheduler to ``store_sched_snoop_done``, the scheduler also
issues no op to the four banks of the snooped set. ALU reads and writes
outrank the snoop read, and a hot row in one of those banks would otherwise
delay the drain and the read-out past the snoop budget.

The store raises the same four banks in ``store_sched_bank_hold`` itself, from
the second cycle after an ``LK_SNOOP`` lookup until the cycle after the snoop
answer is first offered, or until the lookup returns without a hit. The ops
issued before the hold then write their rows before the snoop read starts, so
the read's share of the snoop budget (12 cycles from ``sched_store_snoop`` to
the first answer beat offered) does not rest on how early the scheduler stops
issuing. Within the FAU this hold falls inside the scheduler's own, and it
cancels no pick.

``alu_store_watchq_loc`` names the location of the op in stage X and
``store_alu_watched`` returns its watched bit in the same cycle from flops.
``alu_store_watch`` sets the watched bit in stage W for a parking WAITNE.

ALU occupancy
~~~~~~~~~~~~~

``alu_occ`` shows stages R, D, X and W (index 0 to 3). The scheduler adds its
own stage I. The scheduler uses it to drain a line before a snoop read, a
release or retirement, and the store excludes those locations from victim
choice.

Scheduler and ALU
~~~~~~~~~~~~~~~~~

``sched_alu_issue`` is the stage I register. It holds while ``alu_sched_stall``
is high. Every issued op has a reserved slot in egress. The scheduler starts
with ``ALU_RSP_SLOTS`` slots, takes one at issue and gets one back on
``egress_sched_slot_ret`` or ``alu_sched_slot_ret`` (an op that ends without a
response, such as a parked WAITNE). ``alu_sched_done`` reports each completed
request with its region in stage W.

Scheduler and agent
~~~~~~~~~~~~~~~~~~~

``sched_agent_readown`` asks for a line for an entry in FILL. The agent queues
it, allocates a tracker when it sends ReadOwn and frees the tracker when the
second fill beat has been passed to the store. ``sched_agent_compack`` asks
for CompAck after a newly filled line's head op has issued, and
``agent_sched_ack_done`` reports that the home has accepted it.

The agent hands each snoop to the scheduler on ``agent_sched_snoop`` and holds
the snoop channel until the answer is sent. The scheduler answers with
``sched_agent_snoop_res``: ``SNP_MISS`` (answer a miss now) or ``SNP_HIT``
(the data follows on ``store_agent_snp``).

Scheduler snoop handling
~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler takes a snoop ahead of requests into its CAM stage. There the
snoop claims the line's entry, or the reserved entry if the line has none,
before any lookup is sent. If the claimed entry still has a lookup of its own
in flight, the snoop waits for that result first. It then sends an
``LK_SNOOP`` lookup. A miss is answered at once and frees the reserved entry.
An EVICTING result is looked up again until it turns into a miss. A hit pins
the way, the entry goes to SNOOPED, and once no op of the line is in I or in an
ALU stage the scheduler sends ``sched_store_snoop`` and answers ``SNP_HIT``.
No entry retires or starts a release while a snoop holds its line. After
``store_sched_snoop_done`` an entry with queued ops goes to FILL with the same
way, and an entry without ops retires. Requests that hit the reserved entry
wait at the scheduler input until the snoop ends, so that the reserved entry
never waits for a fill. A non-returning add merges only when its line has no
entry, and an entry in WAIT_WAY has at most one lookup in flight.

Synchronization unit
~~~~~~~~~~~~~~~~~~~~

ALU events (park, write to a watched line) arrive on ``alu_sync_evt`` in
stage W order. A write's event carries the new row in ``value`` and its
changed 32-bit lanes in ``changed``. Losses arrive on ``store_sync_loss``.
``sync_sched_throttle`` stops issue while the event queue is nearly full.

The store reports a loss only for a line whose watched bit is set when its
read-out is summed, and it holds the read-out's completion until
``sync_store_loss_ready`` takes the loss. The ready is low only in reset, so
no snoop answer or write-back waits for the wait table or for response
credits. Losses never enter the event queue. In the cycle after a loss is
taken, the parks and writes of its location in the event queue are those sent
before it. When none of them is a write, the waiters of the location are
answered RECHECK in that cycle. Otherwise the youngest of those writes is
marked, because any of them may change a waiter's word before the line left,
and such a waiter is answered OK. When the marked write leaves the queue, it
wakes the waiters whose word it changed and the other waiters of the location
are answered RECHECK. A queued park of the location that was sent before the
loss is entered already answered RECHECK when no such write is behind it.
Parks of a new line in the location were sent after the loss and therefore
reach the wait table only after its marked write has left the queue.

A WAITNE answered RETRY runs the same unwatch check as a freed waiter.
An arrival with a disagreeing count is logged on ``sync_regs_log`` as
well as answered ERR_BARRIER.
``sync_store_unwatch`` clears a watched bit when the last waiter of a line is
gone and no park for the line is in the wait table or the event queue. A park
of the line in stage W of the ALU is not checked, because its
``alu_store_watch`` reaches the tags in the same cycle and a watch set takes
precedence over an unwatch there. The unwatch therefore depends on no ALU
signal of its own cycle.

Registers and regions
~~~~~~~~~~~~~~~~~~~~~

``regs_ingress_region`` is the active region table. ``regs_ingress_hold`` is
high while an apply is pending, from the cycle after the APPLY write. A flit
sent in the cycle in which the write completes is accepted in stage A with the
hold already high, so it counts as accepted from the write on.

Ingress counts the requests between acceptance and the region compare, and
among them those accepted before the hold rose. The arrival queue keeps
arrival order, so those requests reach stage D first. While the hold is high,
stage D passes a request only while that count is not zero. The requests
accepted before the write are thereby compared against the table that was
active, and every request accepted under the hold waits in stage D or behind
it. ``ingress_regs_unchecked`` is high while the count is not zero.

A region is busy while ingress holds a checked request of it
(``ingress_regs_region_busy``) or the scheduler has a request of it in a queue
or in the ALU, or a line table entry of it (``sched_regs_region_busy``). An
apply commits when no region in its mask is busy and
``ingress_regs_unchecked`` is low. It therefore waits for every request
accepted before the write to pass the compare, whatever its region, because a
region is known only there. No commit is made in the cycle of an APPLY write.
An APPLY written while another is pending thus adds its mask to the pending
one, the boundary stays where the hold rose, and all pending regions become
active together.
