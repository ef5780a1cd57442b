Design review
=============

The microarchitecture was reviewed before design by working concrete cases
through it. Each finding below has the case that fails without its fix, the
fix now in the design and the test or run that covers it. Findings DR-1 to
DR-12 come from the review of the plan, SR-1 to SR-6 from a second review,
HOME-1 and PIPE-1 to PIPE-4 from the protocol models (see Protocol
models), REV-1 to REV-10 from a review of the RTL and its measured
results, and FV-1 to FV-3 from the SymbiYosys proofs (``dv/formal``). Top-level
tests are those of ``dv/tests/cases/top.list``, and
``make model`` runs both protocol models.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - critical
     - Line M misses and takes way w from idle dirty line V as victim. Until
       M's fill lands, V's tag still hits, so new ops to V go READY at w and,
       once M is installed, execute on M's data as if it were V. Merges can
       reach V in the same window.
     - The victim way is EVICTING from the tag slot that picks it. A hit on an
       EVICTING way counts as a miss and refuses merges and parks.
       The victim is read out and written back when M's ReadOwn is sent.
     - rand_amoadd_many_lines, partial_eviction, clean_merge_evict,
       dv/unit/store, make model
   * - DR-2
     - critical
     - A snoop hits resident line L that has no line table entry. An AMOADD to
       L arrives during the snoop, activates L and executes after the snoop's
       read, so its update is lost. An ADD.NR in the same window leaves a
       partial behind the snoop answer.
     - The snoop takes L's entry, or the reserved entry, in SNOOPED. Later
       requests queue behind it or wait at the input, and SNOOPED refuses
       merges.
     - snoop_random, clean_merge_snoop, dv/unit/sched, make model
   * - DR-3
     - critical
     - A hot row is written every cycle at the top rank, so a snoop read, fill
       write or victim read to that bank is refused for ever. The snoop is
       never answered and fills stall behind the refused one.
     - An access refused for two cycles holds its bank at issue for one cycle.
       Snoop reads rank next after the ALU write.
     - perf_snoop_latency (seed 142, with background traffic), hot_row_bank,
       dv/unit/store. make model checks the hold but cannot show starvation.
   * - DR-4
     - critical
     - A WAITNE parks on X and a producer's ADD.D.NR to X merges into a
       partial, which no ALU write follows, so the waiter sleeps for ever. A
       releasing AMOADD right behind the WAITNE also slips past the watched
       bit if the bit is set late.
     - A watched line takes no merge, and a WAITNE folds any partial before
       it reads. The ALU sets the watched bit in the WAITNE's own W stage.
     - waitne_write, merge_watched, dv/unit/sync. Not in the models.
   * - DR-5
     - critical
     - AMOADD A issues, ADD.NR N merges while A is in the ALU, and AMOADD B
       asks for a fold. The fold reads before A writes and writes after it,
       so A's update is lost and B returns a value that no order explains.
     - A merge needs no op of the line queued or in an ALU stage. Fold
       accesses have their own rank in bank arbitration.
     - merge_in_alu, rand_all_ops, partial_eviction, clean_merge_fold,
       make model
   * - DR-6
     - critical
     - A PASSTHRU line is in RELEASE and its write-back is held by the home.
       The region has no request in flight, so an APPLY to OWNED completes,
       and an ADD.NR merges into the leaving line and is lost.
     - A region is busy while it has a request or any line table entry,
       RELEASE included. RELEASE, EVICTING and SNOOPED refuse merges.
     - apply_during_release, region_change_in_flight
   * - DR-7
     - critical
     - A barrier's last arrival starts releasing 63 parked arrivals and a
       barrier reset lands during the walk. Old and new generations cannot be
       told apart, so some arrivals get OK and others ABORTED, or one gets
       both.
     - The last arrival marks every parked arrival release-pending in its own
       cycle, and each entry keeps its generation. A reset aborts only entries
       that are not release-pending.
     - barrier_reset_release, barrier, dv/unit/sync
   * - DR-8
     - critical
     - The unit alone is reset while the fabric holds credits and the home has
       a snoop and fills outstanding. Afterwards the fabric has more credits
       than entries, response credits never return, the snoop is never
       answered and a stale fill hits a reused tracker.
     - The ready output is low during reset and 16 cycles after. The partners
       reset their side of each link while it is low, and the home takes back
       the unit's lines.
     - reset_mid_traffic, make model (fau_home)
   * - DR-9
     - major
     - The 24-cycle snoop figure left out the input register, the line table
       match, a fold in progress and R-stage stalls of the drained ops under
       load, and came to about 24.5 cycles on average.
     - Snoop reads rank next after the ALU write and a snoop cancels an
       unwritten fold of its line, giving about 17 cycles.
     - perf_snoop_latency
   * - DR-10
     - critical
     - At 0.45 ops per cycle on random misses, fill beats that must write the
       banks on arrival are refused 11% of the time by ALU writes. The fill
       channel then needs 1.01 beats per cycle, a ceiling of 0.444 ops per
       cycle, and ALU reads ranked last wait 9 to 15 cycles.
     - A two-line landing buffer takes fills, victims are read when the
       ReadOwn is sent, and the bank order is ALU write, snoop read, ALU read,
       fill write, victim read, fold.
     - perf_random_lines
   * - DR-11
     - major
     - With the tracker held until CompAck, which follows the head op, a
       tracker lives for the fill latency plus about 15 cycles, so 96 cycles
       of latency need 50 trackers at 0.45 ops per cycle.
     - The tracker is freed at the second fill beat. The line table entry
       keeps the pending CompAck, and a newly filled line issues first.
     - perf_random_lines (seed 132, fill latency 96)
   * - DR-12
     - major
     - The time-out sweep, parks and answers all needed the one-port wait RAM
       every cycle. Under a ticket lock either time-outs overrun t + 512 or
       waiters with t = 0 hang.
     - Deadlines have their own RAM for the sweep. The payload RAM serves
       parks and answers.
     - timeout_under_recheck, waitne_timeout, wait_table_full, dv/unit/sync
   * - SR-1
     - critical
     - A line is evicted or released while its last op is still in the ALU,
       so the op writes a way that has already left or been refilled.
     - The line stays pinned, and its way is never a victim, until the op has
       left W.
     - evict_last_op, wait_way_all_pinned, make model (fau_pipe fails
       with the fix removed), rand_amoadd_many_lines, passthru
   * - SR-2
     - critical
     - A snoop arrives during a PASSTHRU release and finds the line resident,
       so the release and the snoop both return it.
     - The release marks the way EVICTING in the cycle it starts, and the
       snoop is answered miss after the first write-back beat.
     - snoop_in_release, make model (fau_pipe fails with the fix removed)
   * - SR-3
     - critical
     - A snoop to an EVICTING line waits for a write-back that only starts
       when an unrelated ReadOwn is filled, and that fill can wait on the
       snoop.
     - The victim read and write-back start when the way becomes EVICTING.
     - snoop_evicting_blocked, make model (cover points in both models),
       snoop_random
   * - SR-4
     - critical
     - CompAck shares the ReadOwn channel and sits behind a ReadOwn that the
       home holds until a write-back, which depends on a snoop that the home
       sends only after that CompAck.
     - CompAck has its own channel, and the home accepts it without waiting
       for any other channel.
     - compack_blocked_readown, make model (fau_home), backpressure
   * - SR-5
     - major
     - Requests queue on the reserved snoop entry, which then stays through a
       whole re-fill, so the next snoop to a line without an entry finds no
       entry.
     - Requests that hit the reserved entry wait at the scheduler input until
       the snoop ends.
     - reserved_entry_fill, make model (fau_pipe fails with the fix
       removed), dv/unit/sched
   * - SR-6
     - critical
     - A waiter times out while the write that changed its word wakes it and
       its answer waits for a response lane. The sweep and the wake both
       answer it, or the later answer reaches the entry's next occupant.
     - The first of a write, a loss or the sweep marks the entry answered,
       and an answered entry takes no other answer. The entry is freed when
       its one answer leaves, and a wake takes its word from its wake buffer,
       so no answer reaches a later occupant.
     - timeout_under_recheck, waitne_timeout, dv/unit/sync (a time-out
       against a wake held by a full response queue)
   * - HOME-1
     - critical
     - A snoop for line A crosses A's write-back, and the home grants A to the
       unit's re-request before the snoop is answered. The stale snoop then
       meets the new fill before its CompAck.
     - The home grants no line to the unit while its snoop of that line is
       unanswered.
     - snoop_crossing_writeback (the testbench home asserts the rule), make
       model (fau_home)
   * - PIPE-1
     - critical
     - A snoop lookup hits idle line A, and a merge lookup for A one slot
       later also merges. The add is both merged and queued.
     - The snoop takes the line's entry, or the reserved entry, in its CAM
       stage before it looks up, so a later add to the line queues or waits
       at the scheduler input.
     - snoop_then_request, make model (fau_pipe)
   * - PIPE-2
     - critical
     - An idle entry retires while the snoop lookup of its line is in flight
       and clears the snoop's pin, so the way can become a victim during the
       snoop read.
     - A snoop hit pins its way, and an entry neither retires nor starts a
       release while the snoop sequencer holds a snoop for its line.
     - snoop_then_request, make model (fau_pipe)
   * - PIPE-3
     - critical
     - An activation lookup for A follows the snoop lookup for A. The snoop
       takes the entry and invalidates A, and the late hit result sets the
       entry READY on the invalid way.
     - A snoop waits until the entry of its line has no lookup in flight
       before it sends its own lookup.
     - snoop_then_request, make model (fau_pipe)
   * - PIPE-4
     - critical
     - A snoop takes the entry of an add whose merge lookup is in flight. The
       entry comes back READY with its head still waiting for a merge and
       never issues.
     - As for PIPE-3, the snoop waits for the merge result.
     - snoop_then_request, make model (fau_pipe)
   * - REV-1
     - critical
     - A failing CAS leaves line L owned and clean, and an ADD.NR to L merges
       into a partial. L is later evicted, or a second op folds the partial
       first, and the write-back carries the add but is marked clean, so the
       home keeps its own copy and the add is lost.
     - The merge and the fold set the dirty bit of the way.
     - clean_merge_evict, clean_merge_fold, clean_merge_snoop
   * - REV-2
     - critical
     - Responses are blocked (no response credits, or a long barrier release)
       while lines leave the store one per cycle. Every line that left sent a
       loss event into the 16-entry event queue, which overflowed and
       overwrote a queued event, so a waiter was never answered.
     - Only a line whose watched bit is set sends a loss. Losses bypass the
       event queue and the loss port is ready whenever the unit is out of
       reset. A loss answers its waiters RECHECK at once, or once the
       youngest write of its line queued before it has left the queue. The
       store holds a read-out's completion until its loss is taken.
     - dv/unit/sync (blocked responses with a stream of losses, and
       ``loss_behind_write``), dv/unit/store, waitne_evict, waitne_snoop,
       snoop_no_credit_waiters
   * - REV-3
     - major
     - A WAITNE answered RETRY because the wait table is full leaves its line
       watched for good, so every write to it raises an event and it never
       takes a merge again.
     - RETRY runs the same unwatch check as a freed waiter.
     - dv/unit/sync. The lasting watched bit cannot be seen at the ports, so
       wait_table_full reaches the path without checking it.
   * - REV-4
     - minor
     - A barrier arrival whose count disagrees with the open generation is
       answered ERR_BARRIER but not logged.
     - The synchronization unit has its own error log port, and the log takes
       three entries per cycle.
     - dv/unit/sync (every ERR_BARRIER is logged before its response)
   * - REV-5
     - minor
     - ``fau_ready`` rose 19 cycles after ``rst_n`` was released, three more
       than the documented 16.
     - It now rises exactly 18 cycles after the release, two in the reset
       synchronizer and 16 more, and the specification says so.
     - Every test checks the 18 cycles at each reset it applies, and
       reset_mid_traffic and rand_init check the first credit in the cycle
       ``fau_ready`` rises.
   * - REV-6
     - minor
     - A barrier count of 257 to 511 was accepted, and such a barrier could
       never complete.
     - Ingress answers ERR_BARRIER for a count of 0 or above 256.
     - every_error_status
   * - REV-7
     - major
     - The scheduler's retire and release decision and the store's pin and
       evicting update formed one path of about 2.8 ns across the two units
       before placement.
     - The scheduler registers its retire and release decisions.
     - make synth
   * - REV-8
     - major
     - With random misses, fills waited in the landing buffer for their
       victims' read-out and the random-miss rate was 0.187 operations per
       cycle against 0.45. A two-line write-back buffer cannot keep up with
       victims that rank last in bank arbitration.
     - Fill beats are written into the banks as they arrive, two victim reads
       overlap, and the write-back buffer holds four lines (three gave 0.443).
     - perf_random_lines
   * - REV-9
     - major
     - A hot counter in one of a snooped line's banks wrote that bank every
       cycle. ALU writes outrank snoop reads, so the line's last op waited at
       R and the read-out waited behind the writes, and the snoop was answered
       after up to 29 cycles against 24.
     - While a snoop is open the scheduler issues no op to the four banks of
       the snooped set, so the writes in flight drain before the read-out. The
       worst answer over 100 seeds fell to 17 cycles.
     - hot_row_bank (seed 296, and 291 and 295 at reduced size)
   * - REV-10
     - major
     - At the reduced size the store unit testbench, whose scheduler issues to
       the snooped banks until the snoop read starts, saw snoop reads of 13
       and 15 cycles against the store's 12-cycle share. Ops issued before the
       read wrote its banks for five cycles in a row, a fold of the snooped
       line could start in the snoop's own cycle and hold the read for five
       more, and a watched line then waited for the loss port.
     - The store holds the snooped set's banks at issue itself, from the
       second cycle after the snoop lookup until the answer is offered, and
       starts no fold of a line in the cycle its snoop arrives.
     - dv/unit/store (seeds 21 and 37 of ``store.list``)
   * - FV-1
     - major
     - Two lines of one set parity have ops on one word pair, issued every
       other cycle, each reading its row in R and writing it in W. The holds
       then fall on alternate cycles, ALU reads of the bank land in the cycles
       between holds and ALU writes in the hold cycles, so a fill write (or
       victim read or fold access) to that bank is refused for ever. Found by
       the bank hold proof at depth 14.
     - After a cycle in which a fill, victim, release or fold access was
       refused and none of them was granted, they rank above the ALU read.
       The proof bounds their wait at 7 cycles against ALU traffic, and the
       ALU read's at 4.
     - fau_store_bank_hold proof, a_bank_wait_bound in every unit and
       top-level test, and the row-pair phase of dv/unit/store, which fails
       on every seed without the fix.
   * - FV-2
     - major
     - Line A is ready with ops queued while new fills land every other
       cycle on lines that hold two ops each. Each new fill goes first and
       then continues as a burst, so the round robin never gets a turn and
       A waits for as long as the fills keep coming.
     - A new fill goes first at most every other issue and opens no burst,
       and a burst is closed at reset. At most 16 ops issue between two
       round-robin picks, and at most six round-robin picks (62 in the
       shipped build) go to other lines while A stays eligible.
     - dv/unit/sched (fill stream scenario, issue bound assertions of the
       scheduler checker), fau_sched_progress proof
   * - FV-3
     - critical
     - A snoop claims the entry of PASSTHRU line A during its release and
       its lookup misses. If the release completes, or a request for A is
       appended to the gone entry, in the cycle the miss is answered, the
       entry's state change is dropped. The entry stays in RELEASE for ever,
       or stays gone with a request queued that is issued only when another
       request for A arrives.
     - The end of a snoop that missed leaves an ordinary entry's state to
       the other events of that cycle.
     - fau_sched_order and fau_sched_state proofs (both cases),
       dv/unit/sched (snoop during release scenario and the queued-request
       assertions of the scheduler checker, appended request only, because
       the testbench's store ends a release three cycles before a snoop
       lookup can miss)

Home node
---------

The home node's plan was reviewed in the same way before design. HR-1 to HR-5
come from that review, HOME-NODE-1 and HOME-NODE-2 from the message model
``fau_home_node`` and HOME-PIPE-1 from the pipeline model ``fau_home_pipe``
(see ``doc/home_protocol.rst``), HREV-1 to HREV-3 from reading the RTL
against the specification, and HREV-4 from the measured cycle split of
``plug_perf_random_lines`` (see ``doc/home_architecture.rst``). Tests are
those of ``dv/tests/cases/home.list`` unless named otherwise.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - HR-1
     - critical
     - The FAU owns L dirty and has decided to write it back. Core R's
       ReadOwn finds L owned by the FAU and writes R as owner at once. The
       FAU answers the snoop with a miss, and its write-back then meets an
       entry that names R, is dropped as coming from a non-owner, and R
       waits for ever.
     - A transaction keeps the entry it looked up, judges every response and
       write-back against it, and writes the new entry only when everything
       it waits for is in, before the line's next transaction starts.
     - grant_owned_own_miss, grant_owned_shared_miss,
       evict_owned_crossing_wb, make model (fau_home_node)
   * - HR-2
     - critical
     - The FAU's write-back of a PASSTHRU line reaches the home before the
       CompAck of the same grant and is taken as the write-back the
       transaction never expected. The CompAck retires the entry, the data is
       never written and the filter still names the FAU.
     - A write-back joins a transaction only if the recorded entry names the
       writer as owner. One from the transaction's own requester is kept and
       applied after the CompAck.
     - wb_overtakes_compack, reset_wb_before_compack, make model
       (fau_home_node)
   * - HR-3
     - critical
     - Lookups of two new lines read a set with one invalid way in
       consecutive cycles and both take it. One line's entry is overwritten,
       and a later ReadOwn of it is granted while another agent owns it.
     - Every chosen way is claimed at the compare stage, a lookup whose set
       was written after its read is replayed, and the oldest waiter of a set
       gets the next way that frees.
     - sf_same_set_consecutive, sf_same_set_full, sf_set_all_busy,
       dv/unit/home_sf (alloc_pair, replay, waiters), make model
       (fau_home_pipe)
   * - HR-4
     - critical
     - Core O is writing L back. The FAU's ReadOwn takes O's write-back with
       ownership passing, then the FAU is reset before its fill, and O's data
       is dropped with the FAU's transaction although O was never reset.
     - A reset requester's transaction still collects every response and
       write-back, writes other agents' data to memory and records the
       remaining holders before it completes.
     - reset_requester_owner_wb, reset_requester_fill_pending,
       make model (fau_home_node)
   * - HR-5
     - critical
     - Through the FAU nearly every miss brings a dirty write-back, and 16
       tracked writes cannot carry 0.45 writes a cycle. A line whose write
       still sat in the write buffer was invisible to the read-after-write
       check, so a new request read stale memory.
     - Writes are tracked from the decision to write until their response
       (32 entries), a transaction does not end before its writes are
       tracked, and a read waits for every tracked write of its line.
     - wb_then_reread, write_buffer_full, perf_random_grants, and the
       read-after-write assertion of ``fau_home_top_chk`` in every test
   * - HOME-NODE-1
     - critical
     - A owns L and changes it. B's ReadOwn takes A's data by a snoop hit
       with no memory write. B then writes L back clean, as its data equals
       what it was given, and memory keeps the value from before A's change.
     - Data that an owner returns is written to memory whenever it differs
       from memory, also when ownership passes on, and a snoop hit counts as
       dirty.
     - clean_wb_after_forward, grant_owned_own_hit, make model
       (fau_home_node)
   * - HOME-NODE-2
     - major
     - The FAU writes L back and asks again. Its transaction takes the
       write-back and fills the FAU, which changes L and writes it back again
       before its CompAck arrives. The second write-back is taken as the one
       the transaction waited for, the FAU stays recorded as owner and the
       next snoop waits for ever.
     - A write-back belongs to the transaction's recorded owner only until
       that owner's data has arrived. After that, a write-back of the
       requester is one that overtook its CompAck.
     - owner_rerequest_before_wb, make model (fau_home_node)
   * - HOME-PIPE-1
     - critical
     - Agent X's write-back is taken, then X is reset. The write-back pool
       lookup claims the way, finds X gone and gives the claim back without a
       write, while the sweep skipped the claimed way. X stays recorded as
       owner, and the next ReadOwn of the line waits for a write-back that
       never comes. A victim given back behaves the same.
     - The sweep clears swept agents from claimed ways too. A way written by
       an update after the sweep read it is left to the update.
     - dv/unit/home_sf (sweep), reset_after_wb, make model (fau_home_pipe)
   * - HREV-1
     - major
     - A request queued behind another of its line belongs to an agent that
       is then reset. The agent is back and its sweep has ended when the
       request reaches the head, so the home fills a tracker the agent no
       longer has.
     - Ingress marks every queued request of an agent whose ready falls, and
       a marked request completes without a fill.
     - reset_queued_request, reset_agent_mid_traffic
   * - HREV-2
     - major
     - Agents O and R are reset at overlapping times. R's ReadOwn has had its
       CompAck, and R's write-back of L, taken whole, is on its way to the
       line table when R resets. A write-back header of O for L waits in the
       line table's header stage (in the test, a write-back of a line that O
       never held), so R's transaction stops waiting for R's header and
       removes R, and R's data never reaches memory.
     - The transaction goes on waiting for the requester's header. A header
       of another agent for the line is not held during the wait and is
       dropped as soon as the release and error ports allow, as it would
       find no owner after the update.
     - reset_overlap_other_wb, reset_wb_after_ack, reset_wb_queued, and the
       message model ``fau_home_node`` with the header queue and stage
   * - HREV-3
     - major
     - R's write-back overtakes its CompAck and is kept. The CompAck is taken
       behind another that waits for its error report, and R resets while it
       waits in ingress's CompAck queue. The queue drops it, and the kept
       write-back is released unwritten although the home took the CompAck.
     - A CompAck taken before its agent's ready fell counts as arrived
       wherever it waits. Ingress passes it on to the line table marked as
       gone, and a reset requester's transaction does not end its collection
       while its CompAck is still on the way.
     - reset_ack_queued, reset_ack_leaving_queue, reset_ack_at_accept, and
       HOME-NODE-3 of the message model ``fau_home_node``
   * - HREV-4
     - major
     - The FAU runs random lines through the home, nearly all misses. Every
       line needs a request lookup and a write-back pool lookup, and updates
       took the bank of the waiting lookup first, so the lookup port was busy
       in 98% of the cycles. Entries waited 13.7 cycles for it, write-backs
       backed up to the FAU, and 44 general entries gave 0.418 operations a
       cycle against 0.45.
     - An update that would write the bank of the lookup waiting in L0 is
       refused once and wins in the next cycle. The line table has 48
       general, 12 write-back and 4 eviction entries.
     - plug_perf_random_lines (``dv/tests/cases/home_fau.list``),
       perf_random_grants, dv/unit/home_sf
   * - HREV-5
     - major
     - The FAU runs random lines through the home. Every miss needs two
       updates, and an update that would write the bank of the lookup in L0
       took a cycle of the update port, so the port wrote 0.84 updates a cycle
       and seeds 2, 3, 13 and 14 of plug_perf_random_lines gave 0.447 to
       0.4496 operations a cycle. A queue of updates brings two failing cases
       of its own. Entry E's update, which releases E's claim, waits behind
       writes of a busy bank while E retires and looks up a line of another
       set, and the late release clears E's new claim, so another entry can
       take the same way. An update taken before a sweep names the swept
       agent and is written after the sweep read its row, and the sweep
       leaves the way to it, so the agent stays recorded.
     - Updates wait in a four-slot queue. The oldest update that does not
       write the one bank of the waiting lookups is written, each update gives
       way once, and the updates of one bank keep their order. The claim is
       released as the update is taken, a waiting update replays the lookups
       of its set, and swept agents are cleared from waiting updates.
     - plug_perf_random_lines seeds 1 to 16, dv/unit/home_sf, the queue
       assertions of ``fau_home_sf_chk`` in every home test, and the three
       snoop filter proofs. No directed test makes the late release or the
       sweep with a waiting update of the swept agent (Known issues).
