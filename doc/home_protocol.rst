Home node protocol models
=========================

The protocol between the caching agents and the home node is checked by a
Murphi model of its messages, ``dv/protocol/fau_home_node.m``. It contains the
agents, the per-agent channels of the fabric, the home's line table
transactions with their recorded entries, the write-back and eviction pools, a
snoop filter small enough to evict, and agent reset. Values are counts: an
owner that changes a line adds one, so a stale value shows up as a smaller
number. The model is run by the ``rumur`` model checker outside CI, like the
models of Gersau-FAU (see Protocol models).

A second model, ``dv/protocol/fau_home_pipe.m``, contains the snoop filter's
lookup and update pipeline cycle by cycle, with its update queue, claim table,
waiting list, pseudo-LRU and sweep, and the parts of the line table that issue
lookups and updates and act on results. It is described under Pipeline model.

Running the models
------------------

Each model is translated, compiled and run with these commands, where
``BUILD`` is the build folder and ``MODEL`` is ``fau_home_node`` or
``fau_home_pipe``::

   rumur --deadlock-detection off --output $BUILD/model/MODEL.c dv/protocol/MODEL.m
   cc -O2 -mcx16 -o $BUILD/model/MODEL $BUILD/model/MODEL.c -lpthread
   $BUILD/model/MODEL

A run passes when the verifier ends with ``No error found``. It fails when an
invariant or liveness property is violated, an ``error`` statement is reached
or a cover point is not hit. As for the Gersau-FAU models, stuck-state
detection is off because every run ends in a quiet state, and progress is
checked by liveness properties instead.

==================  ==========  =======  ===========  =========
Model               State bits  States   Rules fired  Wall time
==================  ==========  =======  ===========  =========
``fau_home_node``   1040        443,682  1,499,198    32 s
``fau_home_pipe``   574         734,042  1,133,450    79 s
==================  ==========  =======  ===========  =========

The figures are from one run of ``make model``, which runs the commands above,
with the verifier translated for two threads (``rumur --threads 2``) on an
eight-core machine shared with other runs (a load average of about 9).
The wall times are the verifier's own and leave out translation and
compilation. The whole target, with the two Gersau-FAU models, took 275 s.

Larger runs of the message model were made once and are not part of the
shipped run. Before the home's places and the second reset were added, four
requests in all and no agent reset held every property with 567,831 states
in 47 s, and four requests with one agent reset explored about 3.8 million
states without a safety violation before the liveness pass was stopped at
five minutes. With the places, two resets and three requests in all, about
2.0 million states were explored in 12 minutes on two threads without a
violation, and the run was stopped, so the shipped model has two requests in
all.

Message model
-------------

There are three agents, two lines and one snoop filter set of one way, so the
second line to be requested evicts the first. Agent 0 behaves as Gersau-FAU:
it sends only ReadOwn, treats every snoop as INVALIDATE and never keeps a
copy. Agents 1 and 2 are cores that also send ReadShared, upgrade a SHARED
copy with ReadOwn, drop SHARED copies silently and may keep a SHARED copy on
a SHARE hit. The agents send two requests in all.
Two agents can be reset, each at most once and at any point of a run, so the
second reset can fall while the first agent is still out of reset or its
sweep is still pending.

Each agent has six ordered channels of two messages: request, fill, CompAck,
write-back, snoop and snoop response. Channels are independent, so a
write-back can overtake a CompAck or a snoop response of the same agent. A
fill and a write-back are one message each, and the beat rules are left to
the testbench.

An agent takes a fill, sends its CompAck in the same step and, when it was
granted OWNED, may change the line once. It may write an OWNED line back at
any time after that, and may request the line again while the write-back is
still in flight. It never requests a line while its CompAck for the line is
in flight.

The home keeps, per line:

* the queue of accepted requests in acceptance order, with an acceptance
  number for the order check
* at most one transaction: a request, a write-back from the write-back pool
  or an eviction from the eviction pool (one entry each)
* the transaction's recorded entry, the snoops it waits for, whether the
  recorded owner's data has arrived (by hit or write-back), whether the owner
  kept a copy, the data for the fill, and a write-back of the requester that
  overtook its CompAck

Between the agent ports and the line table the home holds what it has taken
in places of one message each, shared by all agents. Every message passes the
places of its kind in order, one step each, so messages of one kind keep
their order and messages of different kinds can pass each other inside the
home.

=============  ====================================  ==========================================
Place          Unit                                  Reset of the message's agent
=============  ====================================  ==========================================
request        ingress, request skid queue           withdrawn
request        line table, request stage             withdrawn
CompAck        ingress, CompAck queue                kept, the CompAck counts as taken
CompAck        line table, CompAck stage             kept
write-back     ingress, write-back beat queue        kept and judged like any other
write-back     data path, header queue               kept and judged like any other
write-back     line table, header stage              kept and judged like any other
fill           data path, fill queue                 withdrawn
=============  ====================================  ==========================================

A write-back in these places holds a whole write-back, because beats are left
out. While one of the agent's write-backs is in them, the sweep of the agent
does not start, lookups still name the agent, and a transaction that recorded
the agent as owner waits for its data. A snoop to an agent whose ready is low
is not sent and counts as a miss. The line table holds a header in its stage
while the line's transaction writes its entry (the drain, after its CompAck),
except a reset requester's own header, which the drain takes and writes to
memory if dirty.

A transaction looks the line up and sends its snoops in the step in which it
starts, and memory is read and written in one step. Every response and
write-back is judged against the recorded entry. The new entry is written
when the CompAck arrives, and a write-back held for the CompAck is applied
then. A transaction that needs a way takes the free way, or starts an
eviction of the line in the way when that line has no transaction. The
eviction hands the way to the transaction that started it.

Agent reset follows the section Agent reset of the interface specification.
The ready bit falls, the fabric empties the agent's queues in both
directions, and the home takes back what the agent held in the same step.
What the home had already taken from the agent stays in its places, except
requests and fills. A filled transaction of a reset requester ends without a
CompAck once no write-back of the requester for the line is left in the
places. A write-back that it took as overtaking the CompAck is then dropped,
unless the CompAck was taken before the reset, in which case the CompAck
still arrives and the write-back is written to memory if dirty. A
sweep step follows, and ready rises only after it. Lookups in between treat
the agent as holding nothing, and its requests wait until ready rises.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - single writer
     - An agent that holds a line OWNED is its only holder.
   * - data
     - Every fill carries the line's last written value, and every SHARED or
       OWNED copy holds it.
   * - memory
     - Memory holds the last written value of every line that no agent owns
       and no transaction or message carries.
   * - snoop filter
     - With no transaction on a line, the filter names its owner, including
       an owner whose write-back is in flight, and every agent that holds it
       SHARED.
   * - order
     - A fill goes to the oldest accepted request of its line still waiting.
   * - unexpected messages
     - A fill without a request or with the wrong grant, a second request of
       an agent for one line, a CompAck that no transaction waits for, a
       write-back that no rule takes or from a non-owner, a snoop response
       from an agent that was not snooped, a hit from a non-owner, and a
       snoop that arrives before the CompAck of the line was taken are
       errors.
   * - progress
     - Every request is served, every reset agent comes back, and all
       channels and places go quiet.

Nothing that the home took from an agent whose ready stays high is dropped
in the model, so the data and memory properties check that none of it is
lost. A reset agent's updates still in the agent or the fabric are lost by
the rules of the specification, and the reference value of the line falls
back to memory then. A write-back or CompAck already taken by the home is
not lost in this way, so dropping one shows up as a stale memory value.

Cover points show that each crossing is reached: a write-back that reaches
the home before the owner's snoop miss, an owner that asks again before its
write-back arrives, an eviction waiting for a write-back, a SHARE hit whose
owner keeps or drops its copy, a write-back that overtakes its CompAck, a
reset requester whose transaction collects another agent's data, a lookup
during a sweep, a reset agent's write-back waiting in the home, a second
agent reset while the first is in progress, a CompAck taken before its
agent's reset, a reset requester's write-back kept for such a CompAck, a
reset requester's drain waiting for its own write-back, and a reset agent's
request withdrawn from the home's places.

Left out of the message model
-----------------------------

* The snoop filter pipeline, its banks, claims and replays, the waiting list
  and pseudo-LRU. A lookup and its decision are one step. The pipeline model
  covers them.
* Beats. Beat order and the ``WB_BEAT``, ``SNP_BEAT`` errors are left to the
  testbench.
* Memory latency, the write buffer and tracked writes. Memory is read and
  written in one step, so read-after-write order is not checked here.
* A fill sent before the transaction holds its way. The model sends the fill
  only after the way is held.
* Home reset, a second reset of the same agent, and more than two resets.
* More than one message in a place, and the snoop response queue of the
  snoop engine. A snoop response in the fabric is dropped at its agent's
  reset.
* Larger pools, more than two requests in a run, and the request channel
  stalled by a full table.
* Another agent's write-back header held in the line table's header stage
  while a reset requester's drain waits for the requester's own write-back
  behind it. ``HEADER_STAGE_ENDS_DRAIN`` selects the line table's present
  rule, under which such a header ends the wait, and was not set in any run.
  The shipped model never reaches this order. With agents that keep the
  agent protocol, another agent's write-back of the line has joined the
  transaction before the fill, so the order seems to need a write-back that
  no rule takes, which was not proved. A run with one line, three requests and two resets explored about
  1.6 million states in seven minutes on two threads without a violation
  and was stopped before its cover points were reported.

Pipeline model
--------------

One rule fires per clock cycle and computes the next state of every register
from the current one, as ``fau_home_sf`` and the lookup side of
``fau_home_table`` do. Each cycle the environment chooses at most one event
(a request given by line, agent and opcode, a write-back from the owner that
the filter records, or the reset of agent 0) and the transaction whose
responses are all in. The arbiters are round-robin, as in the design.

The model has one bank with one set of two ways, three lines and two agents.
The filter starts with line 1 OWNED by agent 0 and line 2 SHARED by both
agents, so a request for line 0 needs a victim. There are two general line
table entries, one write-back pool entry and one eviction pool entry. Two
requests and one write-back arrive in a run, a request can wait behind the
active one of its line, and agent 0 is reset at most once.

It contains:

* the line table's lookup, update and victim picks, each a registered
  arbiter that loads when its register is empty or taken, the direct lane
  that loads a new entry's lookup into the lookup pick in the cycle of its
  allocation when no lookup waits, and the victim check against the active
  lines one cycle after the pick
* per entry, a transaction through lookup, result, wait for a way, victim
  pick and check, give-back and new lookup, collection, final update and end,
  with the claim kept for the next request of the queue and given back by a
  request that is skipped
* the eviction transaction, which writes its way INVALID on behalf of the
  chooser and so hands the way over
* the write-back pool transaction, whose hit clears the entry when the writer
  is the owner and gives the claim back otherwise
* stages L0 to L3 with the bank given in this order: an update write, the
  parked lookup, the lookup in L0, the sweep, and a new lookup that finds L0
  empty and is read in the cycle it arrives. Then tag compare, claim check,
  way choice, claim write, the pseudo-LRU bit with its forward from L2 to L1,
  and the hazard check over the cycles of L1 and L2
* the update queue of four slots, oldest first. An update waits in it for at
  least one cycle, and one update is written per cycle, the oldest that may
  go. A write gives way while a lookup waits in the parked lookup register or
  L0, and only once, because a slot that gives way in a cycle without another
  write is marked and goes at its next turn. The update ready is high while
  the last slot is free, so the line table's update pick keeps its command
  otherwise. The claim named by an update is released in the cycle the update
  is taken, and a waiting update counts as a write for the hazard check
* the parked lookup register, loaded by the waiting list's pick when it is
  empty or its lookup issues, and held while an update write takes the bank.
  The pick is made from the list's flops alone, which at one bank allows the
  same cycles as a pick that waits for the bank
* the claim table, one claim per entry, in which a claim wins over a release
  of the same entry in the same cycle
* the waiting list with its valid, wait, head, woken, busy and link bits, the
  wake-up of the head waiter when an update that releases a claim is written,
  and the hand-over to the next waiter
* the sweep with its read, holding register, the drop of every way that an
  update writes after the read, the read again of a row that could not be
  held, and the done report that lets the agent back
* the removal of agent 0 during its sweep from an update as it is taken, in
  every cycle it waits and as it is written, where an entry left without a
  holder is written INVALID
* lookup results and final entries with swept agents removed

Every way holds a state, a line and two holder bits, so a write that a lookup
or the sweep missed shows up as a different row.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - way ownership
     - No two entries hold a claim on one way. A final update writes a way
       that is INVALID, holds its own line or holds the victim it displaced.
       An eviction clears only its victim line, and a write-back only its own
       line.
   * - claim
     - A lookup never chooses a way claimed by another entry. A transaction
       that holds a way, from its result to the end of its final update,
       holds the claim on it.
   * - one way per line
     - A line is valid in at most one way.
   * - stale read
     - A lookup that produces a result read a row equal to the array at its
       compare with every waiting update applied, so it never acts on data
       older than a write that the line table has seen taken.
   * - update order
     - Writes leave the update queue in the order they were taken, and no
       update is taken while the last slot is full.
   * - sweep order
     - Every way the sweep writes still holds the entry that the sweep read.
   * - swept owner
     - After the sweep, no lookup result and no unclaimed way names the reset
       agent as owner unless it was granted ownership since.
   * - result
     - A result arrives only for an entry that waits for one.
   * - progress
     - Every waiting allocation gets a way, and every transaction ends with
       the pipeline empty.

Cover points show a hit on a claimed way replayed, a chooser that gives its
victim way back once and twice in one transaction, a waiter woken by a
release, a lookup replayed for a write after its read, an eviction handing its
way over, the sweep holding a row with a claimed way, an update landing on
the row the sweep holds, a write-back clearing its way, a victim whose
holders were all swept taken without an eviction, an update giving way to
the lookup in L0, a marked update that releases a claim, the lookup in L0
still waiting while a marked update is written, the parked lookup waiting for
an update write, two updates waiting, an update waiting after its claim was
released and a lookup compared in that time, a waiting update that names
agent 0 while agent 0 is swept, and a new lookup that waits in L0 because the
sweep read the bank.

Three cases were examined because the design suggested them.

* Sweep against update. An update that writes a way of the row the sweep has
  read, also one that releases its claim in the same update, clears that way
  from the sweep's pending change, so the sweep never writes an old entry
  over it. The sweep order property holds.
* Give-back against the victim line's lookup. While a chooser holds a victim
  way, the victim line's own lookup hits that claimed way and is replayed.
  The chooser gives the way back, and its new lookup can reach L2 before the
  replay and choose the same way again. At the model size a chooser gives a
  way back at most twice in one transaction, and every transaction ends.
* Waiting update against the parked lookup. The parked lookup takes the bank
  ahead of the lookup in L0, also in the cycle in which a waiting update
  gives way to both. The update is then marked and written next, so the
  lookup in L0 is read after that write and not before it. A lookup that
  enters L0 as an update is marked waits for that update too (HOME-PIPE-2).
  Every property holds in that order. At the model size a lookup in L0 or in
  the parked lookup register is passed by at most one update, and a lookup
  waits in L0 for at most two cycles before it is read.

The two cases that the queue had to handle in the design (HREV-5 of the
design review) cannot arise at the model size. A waiting update replays
every lookup of its set, and the model has one set, so an entry's next lookup
never claims a way while the entry's own release waits. With one bank, a
write that waits and is not written is held by a lookup that takes the bank,
so the sweep never reads the row while a write waits. The cover point of a
waiting update that names agent 0 is reached by an update taken before the
reset that still waits after it, and the sweep reads the row only after that
update is written.

These variants were run once on the present model, on two threads, and are
not part of ``make model``. Without the waiting updates in the hazard check
of L1, the model fails on the stale read assertion. Without the removal of
agent 0 from taken, waiting and written updates, and with the claim released
when its update is written instead of when it is taken, the model still
passes, which agrees with the two cases above being out of its reach. Probe
cover points showed that no third update waits, so the update ready never
falls, that no entry claims a way while its own release waits, and that the
sweep never holds a row with a change to a way that a waiting update naming
agent 0 writes.

The variants that follow were run once on the model with the one-entry update
hold that preceded the queue, and were not repeated. With
``SWEEP_SKIPS_CLAIMED`` set to 1, the sweep
as first built, the model fails as HOME-PIPE-1, on the invariant that no
unclaimed way names a swept agent as owner. With that setting and the swept
owner checks and the liveness properties taken out, every other property, the
sweep order included, holds with 721,246 states. Without the claim check in
way choice the model fails on way ownership, without the hazard check on the
stale read assertion, without the sweep's drop of updated ways on the sweep
order assertion, and without the wake-up of waiters on progress (a waiting
allocation that never gets a way). With at most two give-backs per
transaction written as an assertion, it passes with 647,676 states. With an
assertion that the lookup in L0 never waits for a second update write, it
passes with 647,684 states, and with three requests in a run it explored
about 18.5 million states in 25 minutes without a violation before the run
was stopped. An assertion that the lookup in L0 is read in the cycle in
which its update is held fails as HOME-PIPE-2. A held update that counts for
the hazard check only from the cycle in which it is written also passes, with
647,604 states, so that model did not show a case that needs the count from
the cycle the update is taken.

Left out of the pipeline model
------------------------------

* Sets and banks. Every lookup, update and sweep write is to the one set, so
  the set compares of the hazard check, the claim table and the waiting list
  are always true, and a lookup never waits for an update to another bank.
  Every waiting write gives way to a lookup in the parked lookup register or
  L0, and the order of the updates of one bank becomes the order of all
  writes. An update that only releases a claim never gives way and can be
  written ahead of an older write. The sweep never reads a bank while a write
  for it waits, which the design allows while an older update of another
  bank is written, so the late release and the swept agent in a waiting
  update of HREV-5 are not reached.
* A full queue. The queue has the four slots of the design, but at most two
  updates wait at once, so the update ready never falls and the update pick
  never keeps its command for a full queue.
* Clearing after reset. The filter starts filled.
* The seven-bit tree of eight ways. Two ways have one bit.
* More than two requests in a run, queues of more than one waiting request,
  and two waiters in one set, so the order among waiters is not checked here.
* The body of a transaction. Snoops, memory, fills and the CompAck are one
  state of free length, and a decision shows only in the final entry
  (ReadOwn makes the requester owner, ReadShared adds it to the recorded
  sharers).
* The finish, head read and hand-over steps of the table, which take one
  cycle here. Requests for a line held by a write-back or eviction entry are
  not sent.
* Ingress, the request buffer and the reserve of general entries.
* A second reset and a second sweep. The sweep has one row.
* Stale SHARED holders. Only owners are checked after a sweep, because a
  stale sharer is snooped and answers a miss.

Decisions
---------

Each of these is a choice that a model had to make where the Gersau-FAU
home node interface specification or microarchitecture left the case open or,
for decisions 1, 2, 10 and 11, where its first text failed. Each is part of
the design, except that ingress still drops a CompAck of decision 11 that
waits in its CompAck queue when the agent's ready falls (see the README,
Known issues).

#. An owner's data that reaches the home by a snoop hit or a dirty
   write-back is written to memory, also when ownership passes to the
   requester. Memory is then never older than the data an owner was given,
   and ``dirty`` means that the line differs from memory (HOME-NODE-1).
#. A write-back belongs to the transaction that recorded its agent as owner
   only until that owner's data has arrived. A later write-back of the same
   agent is the requester's write-back overtaking its CompAck
   (HOME-NODE-2).
#. A snoop hit counts as dirty, because the response has no dirty bit.
#. When the recorded owner is reset after its hit or write-back has arrived,
   the transaction keeps that data. Memory is read instead only when neither
   has arrived.
#. A reset owner that kept a SHARED copy after a SHARE hit is not recorded as
   a sharer.
#. A write-back of a reset requester that overtook its CompAck is dropped
   with the requester's other updates, unless the home took the CompAck
   before the reset. Memory then keeps the data the requester was filled
   with.
#. When an agent's ready falls, messages from the agent still in the fabric
   are dropped with those going to it, so nothing sent before the reset can
   reach the home after ready rises.
#. Every agent keeps rule 1 of the agent protocol, so a request never
   overtakes the CompAck of the line's previous grant.
#. The transaction that starts an eviction gets the freed way directly.
#. The sweep removes the swept agents from claimed ways as well as from
   unclaimed ones (HOME-PIPE-1). A claim can be given back without a write,
   by a chooser whose victim line became active, by a write-back whose writer
   is no longer the owner and by a skipped request that kept its queue's
   claim, so a claimed way is not always rewritten by its transaction. The
   sweep still drops every way that an update writes after the sweep's read,
   and the claimant's own final update overwrites the swept entry.
#. A CompAck counts from the cycle in which the home takes it, also when its
   agent's ready falls before the line table acts on it. A write-back kept
   for that CompAck is then written to memory if dirty (HOME-NODE-3).
#. A write-back of a reset requester that the home took before the reset,
   and that has not reached the line table, still joins the requester's
   transaction. The transaction waits for it and then drops it as in
   decision 6, rather than ending first and leaving it to be judged as the
   write-back of an agent that holds nothing.
#. A snoop to an agent whose ready is low is not sent and counts as a miss.
   A transaction whose recorded owner is reset reads memory only once no
   write-back of that owner is left in the home's places.

Counterexamples and their resolution
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Trace
     - Failing case
     - Resolution
   * - HOME-NODE-1
     - Core 2 owns line A and changes it. Core 1 asks for ownership, core 2
       answers the INVALIDATE with a hit, and core 1 is filled without a
       memory write. Core 1 writes A back unchanged, with ``dirty`` clear.
       The home drops the data, and memory keeps the value from before core
       2's change. Gersau-FAU sets ``dirty`` only for its own changes, so it
       does the same.
     - Decision 1. Core 2's data is written to memory when it passes to
       core 1, so a clean write-back of core 1 loses nothing.
   * - HOME-NODE-2
     - Gersau-FAU writes line A back and asks for it again. Its transaction
       recorded it as owner, takes the write-back and fills it. The unit
       changes A and writes it back before its CompAck arrives. The home
       takes the second write-back as the one it was waiting for, the CompAck
       then records the unit as owner of a line it no longer holds, and its
       change never reaches memory. The next requester's snoop is answered
       miss and waits for a write-back that never comes, which the model
       reports as a liveness violation.
     - Decision 2. The second write-back is kept and applied after the
       CompAck.
   * - HOME-NODE-3
     - Core 1 asks for line B with ReadOwn and is filled. It changes B,
       sends its CompAck and then its write-back, and the home takes both,
       the CompAck into ingress's CompAck queue. Core 1's ready falls while
       the CompAck is still in that queue. With
       ``ACK_QUEUE_DROPS_ON_RESET`` set, ingress drops the CompAck, the
       write-back reaches the line table and is kept for the CompAck, and
       the transaction ends without it and drops the write-back. Memory
       keeps the value from before core 1's change, although both of core
       1's messages were taken before the reset (memory invariant).
     - Decision 11. The shipped model keeps the CompAck, and the README
       lists the line table's present behaviour as a known issue.
   * - HOME-PIPE-1
     - Agent 0 owns line 1. Its write-back of line 1 is taken, and agent 0 is
       reset in the next cycle. The write-back entry's lookup hits way 0 and
       claims it, and the result, with agent 0 removed, names no owner, so
       the claim is given back without a write and ``WB_OWNER`` is logged.
       The sweep reads the set while the claim is held and skips way 0. When
       the sweep ends, way 0 still names agent 0 as owner. The next requester
       of line 1 snoops agent 0, gets a miss and waits for a write-back that
       never comes. A chooser that gives its victim way back because the
       victim line became active leaves the same stale owner, and so does an
       entry that keeps its claim for the next request of its queue when its
       final entry still named the agent.
     - Decision 10. The sweep clears agent 0 from way 0 although it is
       claimed.
   * - HOME-PIPE-2
     - With the one-entry update hold that preceded the queue, a lookup in
       L0 could wait for a parked lookup and then for the held write, longer
       than the wait of one update that the microarchitecture then gave. In
       the queue, agent 0's write-back of line 1 hits way 0 and claims it,
       and agent 0 is reset. Agent 1 asks for line 0 with ReadShared, and
       the write-back's update, which clears way 0, is taken in the cycle in
       which the sweep reads the set, so agent 1's lookup goes into L0. In
       the next cycle the update gives way to that lookup and is marked, and
       agent 1's ReadShared lookup of line 2 enters L0. The marked update is
       written in the following cycle, so the second lookup waits for an
       update that gave way to the first. A probe invariant that no lookup
       waits in L0 beside a marked update fails on this trace.
     - No property of the model fails, and the order of the design is kept.
       The microarchitecture now bounds the updates that pass a waiting
       lookup (at most four), and the case stays within it, so the finding
       no longer applies. At the model size a lookup in L0 is passed by at
       most one update and waits there for at most two cycles.
