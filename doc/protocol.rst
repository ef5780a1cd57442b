Protocol models
===============

The home protocol and the pipeline that reads and writes its state are checked
by two Murphi models in ``dv/protocol``. They are run by the ``rumur`` model
checker through ``make model``, outside CI. ``fau_home.m`` contains the
messages between the unit and the home node, with a second caching agent
behind the home. ``fau_pipe.m`` contains the scheduler, the owned-line store
and the ALU pipeline cycle by cycle, with an abstract home. Both are kept at
the smallest size at which requests collide. Every op is an add of one, so
the value of a line counts the ops that have taken effect on it.

Running the models
------------------

``make model`` installs the Debian package ``rumur`` if it is missing,
translates each model with ``rumur --deadlock-detection off``, compiles the C
output with ``cc -O2 -mcx16 -lpthread`` and runs the verifier. The target
fails when a step fails, an invariant or liveness property is violated, an
``error`` statement is reached or a cover point is not hit. Stuck-state
detection is off because every run ends in a quiet state by design. Progress
is checked by liveness properties instead, each meaning that from every
reachable state a state where the property holds can be reached.

=============  ==========  ============  ==============  =========
Model          State bits  States        Rules fired     Wall time
=============  ==========  ============  ==============  =========
``fau_home``   335         412,115       1,726,596       11 s
``fau_pipe``   338         677,724       1,265,581       73 s
=============  ==========  ============  ==============  =========

Times are for eight verifier threads and vary with the load of the machine,
up to 18 s and 106 s in these runs. The liveness pass takes most of the time of
``fau_pipe``.

Two larger runs of the pipeline model were made once and are not part of
``make model``. With three snoops it passes with 730,366 states in 153 s on
four threads. With five requests it explored about four million states
without a safety violation in under three minutes, but its liveness pass ran
past five minutes and was stopped, so the shipped model keeps four requests.

Home model
----------

The unit has one way and one tracker, so two lines compete for the way. The
second agent takes each line from the home twice and adds one each time. The
fabric offers the unit two requests per line, and the unit is reset at most
once.

Each channel of the home protocol is an ordered queue of four messages, and
channels are independent, so a message can overtake one on another channel.
The channels are ReadOwn, fill (two beats), CompAck, write-back (two beats,
posted), snoop and snoop response (one beat for a miss, two for a hit). The
unit takes one snoop at a time. The home takes every CompAck, write-back beat
and snoop response as soon as it arrives, and it keeps a ReadOwn that it must
hold in a per-line record instead of stalling its channel.

The unit side follows the rules for the unit in the specification. A line
goes through ReadOwn, two fill beats, the landing buffer and the install,
executes its head op and then sends CompAck. A held line leaves by a snoop
hit, by a release when it is idle (which stands for a PASSTHRU release and for
an OWNED line given up) or as the victim of another line. A victim is
EVICTING from the slot that chooses it until its first write-back beat is
sent, and a fill waits in the landing buffer until the victim has been read
out. A snoop for an EVICTING line waits for that beat and is then answered
miss.

A unit reset drops the unit's state and every message it has offered, and
lowers ready. The home then drops its outstanding ReadOwns, fills and snoops
and takes back every line it had granted, whose updates are lost. Ready rises
only after that.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - ownership
     - The unit holds data only for lines that the home counts as granted to
       it, and executes only on them.
   * - data
     - Every fill, write-back, snoop hit and agent copy carries the count of
       adds done on the line.
   * - no copy after a snoop answer
     - No write-back or snoop data is in flight for a line that the home has
       taken back.
   * - unexpected messages
     - A fill without a ReadOwn, a second ReadOwn, a CompAck, write-back or
       snoop response that the home does not expect, and a snoop that meets a
       line being filled or comes before its CompAck are errors.
   * - responses
     - Each request is answered once.
   * - progress
     - Every request is answered, every agent request served, every snoop
       answered, and all channels go quiet.

Pipeline model
--------------

One rule fires per clock cycle and computes the next state of every register
from the current one. The environment and the arbiters that the design leaves
free choose, each cycle, the request at the scheduler input (none, or a line
and whether it is a mergeable non-returning add), a snoop from the home, the
start of a fill and the line that issues among those that may.

The model has one set of two ways and three lines. Line 2 is in a PASSTHRU
region and the others are OWNED. There are two line table entries, the
reserved snoop entry, one tracker, a two-line landing buffer and one
write-back buffer. Four requests and two snoops arrive in a run. Each line is
one row, and all rows share one data bank.

It contains:

* the line table with the states LOOKUP, WAIT_WAY, FILL, READY, SNOOPED and
  RELEASE, the per-line queue with its head order number, CompAck pending and
  the fold state
* the store ways with valid, tag, pinned, EVICTING and the partial count, and
  a one-bit LRU
* the ordered tag pipeline, three cycles deep, with ``LK_ACTIVATE``,
  ``LK_MERGE`` and ``LK_SNOOP``, acting on the store in the slot in which a
  lookup enters and answering the scheduler three cycles later
* stages I, R, D, X and W, the read skip when an older op of the row is
  ahead, the bypass from W into D and from X and W into X, and the one-cycle
  loop from X's own result
* bank arbitration in the order ALU write, snoop read, ALU read, fill write,
  victim or release read, fold, with the two-cycle refusal count and the bank
  hold at issue
* issue priority for a newly filled line, CompAck after its head op issues,
  and retirement only when the queue is empty, CompAck has been taken and no
  op of the line is in I to W
* the merge rule, the two-slot fold before a non-mergeable op issues, and the
  fold on the outbound path of victims, releases and snoops
* the snoop sequencer, which takes the line's entry or the reserved entry in
  its CAM stage, waits while that entry has its own lookup in flight, then
  sends ``LK_SNOOP``, whose hit pins the way, and drains, reads and
  re-requests a line with queued ops
* requests that hit the reserved entry waiting at the scheduler input, and
  entries that neither retire nor start a release while the sequencer holds a
  snoop for their line

Every op carries its order number within its line. At X its operand must
equal that number, which checks data and per-line order together. A merge
must take effect at its own order number. The home checks each write-back and
snoop hit against the count of adds done on the line. Invariants check that a
valid way and any landing data belong to a line that the home counts as held,
that a partial lives only in a valid way, that a line has one way and one
entry, and that every active entry keeps its way pinned.

Left out of the models
----------------------

* Waits, barriers and the synchronization unit. The watched bit, parks,
  wakes and loss events are not modelled, so the WAITNE rules of the merge
  and of victim choice are not checked here.
* Reset in the pipeline model. Reset is checked only at message level.
* Egress and response credits. Issue never waits for a response slot.
* Partial slot pressure. Every way has its own partial, so the fold of the
  oldest partial for a new one is not modelled.
* Rows and banks. A line is one row and every row is in one bank, which makes
  bank conflicts more frequent than in the design but removes the two-beat
  structure of fills and line reads.
* The home of the pipeline model takes every write-back beat and CompAck in
  the cycle after it is sent, so a snoop response never overtakes a
  write-back there. The home model covers that crossing.
* The hold that the scheduler puts on lookups of other lines in the snooped
  set. The model passes without it. A run with the hold, made once, also
  passed every check, except that its WAIT_WAY cover point is not reached at
  this size.
* Starvation. Progress is checked as reachability of a quiet state, so the
  models cannot show an unfair arbiter, such as a hot row that keeps a bank
  busy for ever.

Decisions
---------

Each of these is a choice that the models had to make where the
specification or the plan did not decide. Each is part of the design.

#. The home accepts a ReadOwn into its own state and holds it there, so a held
   ReadOwn never blocks other ReadOwns.
#. The home counts a line as returned when the second beat of its write-back
   or snoop hit has arrived.
#. A fill beat for a line in FILL is accepted into the landing buffer at once.
   Only the install waits for the victim to be read out.
#. A line table entry has at most one lookup in the tag pipeline. A WAIT_WAY
   entry retries only when its previous lookup has returned.
#. A non-returning add merges only when it misses in the line table. An add
   that finds an entry for its line queues behind it, even when the line is
   READY and idle.
#. The lookup that chooses a victim, takes a pin or merges acts on the store
   in the slot in which it enters the tag pipeline. The scheduler learns the
   result three cycles later.
#. The bank refusal count starts again after each bank hold, so a client that
   keeps being refused raises the hold every other cycle.
#. A snoop miss frees the reserved entry at once and leaves the line's own
   entry as it was.

Counterexamples and their resolution
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Trace
     - Failing case
     - Resolution
   * - HOME-1
     - The unit starts a write-back of line A and re-requests it. The home
       snoops A for the agent, then receives the write-back and grants A to
       the unit again. The old snoop, still queued at the unit, meets the new
       fill. A hit would return a line before its CompAck, and a miss would
       leave the home waiting for a write-back that the unit has no reason to
       send.
     - Rule for the home: it does not grant a line to the unit while a snoop
       of that line to the unit is unanswered. The snoop is then answered miss
       and the home completes it with the write-back data.
   * - PIPE-1
     - A snoop looks up idle resident line A and hits. One slot later an
       ``LK_MERGE`` for an add to A also finds A resident and merges. When the
       snoop result arrives, the entry of the merged add is taken as SNOOPED
       with an unpinned way, and the add is both merged and queued.
     - The snoop takes the line's entry, or the reserved entry, in its CAM
       stage before it looks up, so a later add to A queues or waits at the
       scheduler input instead of looking up.
   * - PIPE-2
     - An idle READY entry of A retires while the snoop lookup for A is in
       flight, and clears the pin that the snoop had taken. The way could then
       be chosen as a victim while the snoop reads it.
     - An ``LK_SNOOP`` hit pins its way, and an entry neither retires nor
       starts a release while the snoop sequencer holds a snoop for its line.
   * - PIPE-3
     - An ``LK_ACTIVATE`` for A enters the tag pipeline after the snoop lookup
       for A. The snoop takes the entry, reads and invalidates A, and then the
       stale hit result sets the entry READY on the invalid way.
     - A snoop whose line has an entry with its own lookup in flight waits for
       that result before it sends ``LK_SNOOP``.
   * - PIPE-4
     - A snoop takes the entry of an add whose merge lookup is in flight. With
       the stale result dropped, the entry goes through FILL to READY with its
       head still marked as waiting for a merge, and the line never issues.
     - As for PIPE-3, the snoop waits for the merge result.

PIPE-1 to PIPE-4 were found with the order of the plan, in which a snoop
looks up first and takes an entry when its hit returns. The model now follows
the design's order. With the pin of an ``LK_SNOOP`` hit, the retirement hold
or the wait for an entry's own lookup taken out, it fails again.

Cases of the second review
--------------------------

Each fix of the second design review is in the models. With the fix taken
out, the pipeline model fails as listed. These variants were run once and are
not part of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Model and result with the fix taken out
   * - line leaves while its last op is in the ALU
     - ``fau_pipe``: a later add merges while the op is still in W, and its
       order check fails.
   * - snoop during a PASSTHRU release
     - ``fau_pipe``: the snoop hits the line as resident while the release
       reads it out.
   * - snoop to an EVICTING line while an unrelated ReadOwn waits
     - ``fau_home`` and ``fau_pipe``: the victim write-back starts at
       EVICTING, and a cover point in each model reaches a snoop waiting for
       it. The abstract homes never make a fill wait for that snoop, so the
       old design was not shown to fail.
   * - CompAck behind a ReadOwn
     - ``fau_home``: CompAck has its own channel and the home takes it at
       once. The old shared channel was not run.
   * - reserved snoop entry taken for a whole fill
     - ``fau_pipe``: the reserved entry goes to FILL with the queued op, the
       next snoop reuses it while its ReadOwn is outstanding, and the fill
       finds no matching entry.
   * - time-out during a wake
     - Not modelled, as the synchronization unit is left out.
