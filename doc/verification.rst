Verification
============

The block is verified at the top level against a transaction-level reference
model, with behavioral models of the fabric and the home node around it. The
scheduler, the store and the synchronization unit also have testbenches of
their own. Checker modules bound into every unit assert handshakes, FIFO
bounds and unit invariants in every simulation. The ownership protocol and the
pipeline are model-checked separately (see Protocol models).

Reference model
---------------

The reference model is untimed and written from the interface specification.
It follows the dynamic refinement method of "Approaches to Stand-alone
Verification of Multicore Microprocessor Caches" (Petrochenkov, Stotland and
Mushtakov, section 4.1.2). Requests to different lines are independent and
requests to one line are serialized. For each line the model keeps the set of
states that some serialization of the requests seen so far could have
produced. It knows each requester's own order and timing, but not the order in
which the fabric merged the requesters. Every returned old value prunes the
set, and the test fails when the set empties. Fills, write-backs and snoop hits
bound each period in which the unit held the line. At the end every held line
is snooped home, and its final contents must be explained by a surviving
serialization. A candidate set over 8,192 states or a search over 400,000 steps
is reported as an error, never as a pass.

Outside models
--------------

======================  =======================================================
Model                   Behaviour and checks
======================  =======================================================
fabric                  counts request credits and sends only with a credit,
                        merges the requesters' flits in a random order, grants
                        response credits at a configurable rate with long
                        stretches of none, checks the 128-credit limit and the
                        first credit in the cycle ``fau_ready`` rises
requesters              random operations of every opcode and size, directed
                        sequences, ticket locks, producer-consumer queues,
                        barriers and WAITNE loops
home                    memory of 64-byte lines, fills after a configurable
                        latency (60 cycles by default) with jitter, holds a
                        ReadOwn while the unit still holds the line, snoops on
                        its own schedule for a second caching agent that may
                        then write the line, backpressure within the
                        specification's bounds, protocol invariants checked
                        after every change
APB driver              register accesses, checks the two-cycle completion
scoreboard              exactly one response per request, status per the
                        check order, a per-request watchdog of 20,000 cycles
======================  =======================================================

Tests
-----

``make test`` builds the top-level and unit testbenches with assertions on
and runs every line of ``dv/tests/cases/*.list``. Each line names a test and a
seed, and every run starts from a random initial state
(``+verilator+rand+reset+2``). The last output line counts every run.

==========================  ===================================================
Test                        Checks
==========================  ===================================================
directed_amoadd             AMOADD.D and .W on four words, values against the
                            home's memory
rand_amoadd_few_lines       32 requesters hammering four lines
rand_amoadd_many_lines      16 requesters over 4,096 lines, misses and dirty
                            evictions
rand_all_ops                every opcode and size, 20% non-returning
rand_set_conflict           24 lines of one set, victims chosen while ops wait
cas_q_upper_fail            CAS.Q that fails on its upper half only stores
                            nothing
errors                      every error check, log entries, lost count, IRQ and
                            PSLVERR cases
backpressure                response credits and home channels throttled
reset_mid_traffic           reset with requests in flight, credits returned
                            again, no stale response after ready
rand_init                   first flit and first register access right after
                            reset, then random traffic
snoop_random                the home's second agent snooping on its own schedule
snoop_during_rerequest      a snoop meeting the unit's ReadOwn for the same line
passthru                    PASSTHRU lines written back after their queue
                            empties
ticket_lock                 lock counts and mutual exclusion at program level
producer_consumer           every item consumed exactly once
barrier                     generations, a disagreeing count, reset with parked
                            arrivals, count 0
waitne_write                waiter woken by a write
waitne_timeout              time-out window
waitne_snoop                waiter answered RECHECK when its line is snooped
wait_table_full             RETRY when the wait table is full
region_change_in_flight     APPLY with operations of the region in flight
partial_eviction            merged adds folded into evicted and snooped lines
perf_hot_counter            64 requesters on one counter, operations per cycle
perf_random_lines           random misses over 8,192 lines at 60 and 96 cycles
perf_snoop_latency          snoop to a line with 64 queued ops, alone and under
                            background traffic, from the snoop's acceptance to
                            its last answer beat
==========================  ===================================================

The unit testbenches (``dv/unit/sched``, ``dv/unit/store``, ``dv/unit/sync``)
drive their unit from behavioral neighbours with their own models. The
scheduler testbench also fails if one of its named corner events never
happened in a run.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
``rtl/`` and runs the row's test. The rows are deliberate test bugs, drawn by
``dv/mutants/draw.sh`` on random lines of the units, half of them in control
logic. A mutant is killed only by a failing test, an assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out is not a
kill. Each row's test must pass on the unmutated design first. A row whose
line has moved is applied where its old text now stands, and a row whose old
text is gone is reported as such. A row may be waived only when the mutant is
equivalent, with the reason in its test column, and at most two rows may be.

=========  ==================================================================
Result     Rows
=========  ==================================================================
killed     29
waived     1 (M26, an allocation clear of a bit that is already clear)
survived   0
=========  ==================================================================

Not yet run
-----------

Line and branch coverage, the SymbiYosys proofs, the gate-level run from an
unknown state and the layout flow have not been run on this design.
