Gersau-FAU home node interface specification
=============================================

The home node is the point of coherence for the lines of one last-level cache
slice. Caching agents ask it for lines, it records in its snoop filter which
agents hold each line, snoops the holders when another agent asks, and reads
and writes memory. It keeps no data of its own beyond the lines in flight.
Gersau-FAU is one such agent and plugs in by wiring. This document defines
everything seen at the ports and registers of ``fau_home_top``. Types and
encodings are those of ``rtl/fau_home_pkg.sv``.

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n``, which can fall and rise
at any time. The home takes it through its reset synchronizer, so that its
outputs change only just after a rising edge of ``clk`` when it enters reset
(see Reset).

===========================  =====  ==================================================
Port                         Dir    Meaning
===========================  =====  ==================================================
``clk``                      in     clock, 400 MHz
``rst_n``                    in     active-low reset, low for at least two rising
                                    edges of ``clk``
``agent_home_req_valid``     in     request valid
``agent_home_req``           in     request (``home_req_t``)
``home_agent_req_ready``     out    home accepts a request
``home_agent_fill_valid``    out    fill beat valid
``home_agent_fill``          out    fill beat (``home_fill_t``)
``agent_home_fill_ready``    in     one bit per agent: that agent's fill queue takes a beat
``agent_home_ack_valid``     in     CompAck valid
``agent_home_ack``           in     CompAck (``home_ack_t``)
``home_agent_ack_ready``     out    home accepts a CompAck
``agent_home_wb_valid``      in     write-back beat valid
``agent_home_wb``            in     write-back beat (``home_wb_t``)
``home_agent_wb_ready``      out    home accepts a write-back beat
``home_agent_snp_valid``     out    snoop valid
``home_agent_snp``           out    snoop (``home_snp_t``)
``agent_home_snp_ready``     in     one bit per agent: that agent's snoop queue takes a snoop
``agent_home_snprsp_valid``  in     snoop response beat valid
``agent_home_snprsp``        in     snoop response beat (``home_snprsp_t``)
``home_agent_snprsp_ready``  out    home accepts a snoop response beat
``agent_home_ready``         in     one bit per agent: agent out of reset
``home_mem_rd_valid``        out    memory read valid
``home_mem_rd``              out    memory read: id and line (``home_mem_rd_t``)
``mem_home_rd_ready``        in     memory accepts a read
``mem_home_rdata_valid``     in     read data beat valid
``mem_home_rdata``           in     read data beat: id, beat, 256 bits
``home_mem_rdata_ready``     out    home accepts a read data beat
``home_mem_wr_valid``        out    memory write beat valid
``home_mem_wr``              out    memory write beat: id, line, beat, 256 bits
``mem_home_wr_ready``        in     memory accepts a write beat
``mem_home_wrsp_valid``      in     write response valid
``mem_home_wrsp``            in     write response: id
``home_mem_wrsp_ready``      out    home accepts a write response
``apb_home_*``               in     APB4 requester signals (12-bit address)
``home_apb_*``               out    APB4 completer signals
``home_soc_irq``             out    interrupt, level, high while enabled and pending
``home_ready``               out    home is out of reset and accepts transfers.
                                    Falls just after the second rising edge of
                                    ``clk`` after ``rst_n`` falls and rises just
                                    after the 136th after its release
===========================  =====  ==================================================

A line is 64 bytes and is named by its 42-bit line address. Beat 0 carries
bytes 0 to 31 of the line and beat 1 bytes 32 to 63. There are 64 agents,
numbered 0 to 63 by the ``agent`` field of every message.

Valid/ready channels into the home transfer in a cycle where both are high,
and the source keeps a transfer valid and unchanged until it is taken. The
fill and snoop channels are different. The fabric behind them keeps one queue
per agent and signals a ready per agent. A fill beat or snoop transfers in a
cycle where the valid is high and the ready bit of its ``agent`` is high. The
home may change or withdraw a fill beat that has not been taken, so one agent
with a full fill queue never holds the fill channel for the others. While
its agent is out of reset (``agent_home_ready`` high), a snoop that has not
been taken stays on the channel unchanged until it is taken, or until it has
been shown for four cycles in a row and another snoop waits behind it. An agent with a full snoop
queue therefore holds back the snoops of the other agents for at most four
cycles at a time. The fabric delivers each agent's fill beats and snoops in
the order it took them. The two beats of one fill go in consecutive transfers
of the fill channel, with no other fill beat between them.

Messages
--------

========  =============  ==================================================
Channel   Field          Meaning
========  =============  ==================================================
request   ``agent``      requesting agent
request   ``trk``        the agent's tracker id, returned with the fill
request   ``op``         0 ReadShared, 1 ReadOwn, 2 and 3 reserved
request   ``line``       line address
fill      ``agent``      receiving agent
fill      ``trk``        tracker id of the request
fill      ``beat``       0 or 1
fill      ``grant``      0 SHARED, 1 OWNED
fill      ``data``       256 bits of the line
CompAck   ``agent``      acknowledging agent
CompAck   ``line``       line of the fill being acknowledged
wb        ``agent``      writing agent
wb        ``line``       line address
wb        ``beat``       0 or 1
wb        ``dirty``      the data differs from what the agent was given,
                         which is also what memory holds
wb        ``data``       256 bits of the line
snoop     ``agent``      snooped agent
snoop     ``id``         snoop id, returned in the response
snoop     ``kind``       0 INVALIDATE, 1 SHARE
snoop     ``line``       line address
snprsp    ``agent``      answering agent
snprsp    ``id``         id of the snoop answered
snprsp    ``hit``        the agent owned the line and returns its data
snprsp    ``kept``       after a SHARE hit, the agent keeps a SHARED copy
snprsp    ``beat``       0 or 1
snprsp    ``data``       256 bits of the line on a hit
========  =============  ==================================================

Agent protocol
--------------

An agent holds each line in one of three states: INVALID, SHARED or OWNED.
ReadShared asks for a SHARED copy and ReadOwn for an OWNED one. A SHARED copy
is clean and the agent may drop it at any time without telling the home. An
OWNED line may be changed by its agent. It leaves the agent only by a
write-back, clean or dirty, or by a snoop hit.

Rules for agents:

1. An agent sends a request for a line only while it holds the line in no
   state that the request would grant, and never while an earlier CompAck of
   the line is still unaccepted. It may request a line again before the home
   has accepted the write-back of the line's previous grant.
2. Every fill is two beats, beat 0 then beat 1. The agent answers each fill
   with one CompAck for the line once both beats are in.
3. A write-back is two beats, beat 0 then beat 1, sent in consecutive
   transfers of the write-back channel with no other beat between them. Only
   an owner writes back.
4. Every snoop is answered exactly once. A miss is one beat with ``hit`` low
   and ``beat`` 0. A hit is two beats with the line, beat 0 then beat 1, in
   consecutive transfers of the snoop response channel.
5. An agent that holds the line SHARED, or not at all, answers a miss. For
   INVALIDATE it drops a SHARED copy, for SHARE it may keep it.
6. An owner answers INVALIDATE with a hit and keeps nothing. It answers SHARE
   with a hit and sets ``kept`` if it keeps a SHARED copy. An agent may treat
   every snoop as INVALIDATE.
7. An owner that has decided to write the line back answers a miss. The
   write-back is then on its way and carries the line.
8. Agents take fills and snoops without waiting for their own request
   channel.
9. While an agent's ``agent_home_ready`` bit is low it sends nothing, and
   everything it held is taken back (see Reset).

Gersau-FAU meets these rules as it stands. It sends only ReadOwn, treats every
snoop as INVALIDATE and never sets ``kept``, and ignores ``grant`` and
``kind``. Its home protocol, as described in the Gersau-FAU interface
specification, is a special case of this one and holds unchanged.

Home behaviour
--------------

Order and serialization
~~~~~~~~~~~~~~~~~~~~~~~

The home runs one transaction at a time per line. Requests for one line are
served in the order the home accepted them, and requests for different lines
are independent. A transaction starts when its request reaches the head of its
line's queue and ends when the home has received its CompAck, every snoop
response and every write-back it waits for, and has recorded the line's new
holders. The next request of the line starts only then. Between a fill and
its CompAck the home sends no snoop for that line.

Grants
~~~~~~

Each transaction looks up the line's holders and acts on what it finds. R is
the requester.

====================  =====================  ============================================  =======================
Request               Holders found          Home actions                                  Holders afterwards
====================  =====================  ============================================  =======================
ReadShared, ReadOwn   none                   read memory, fill with the grant asked for    R alone, SHARED or OWNED
ReadShared            SHARED by set S        read memory, fill SHARED                      S and R, SHARED
ReadOwn               SHARED by set S        INVALIDATE every agent of S except R, read    R, OWNED
                                             memory, fill OWNED once every response and
                                             the data are in
ReadOwn               OWNED by O, O not R    INVALIDATE O. Hit: fill with its data and     R, OWNED
                                             write it to memory. Miss: wait for O's
                                             write-back, fill with it, write it to memory
                                             if dirty
ReadShared            OWNED by O, O not R    SHARE to O. Hit: fill SHARED with its data    R, and O if it kept a
                                             and write it to memory. Miss: wait for O's    copy, SHARED
                                             write-back, fill with it, write it to memory
                                             if dirty
ReadShared, ReadOwn   OWNED by R             wait for R's write-back, write it to memory   as for none
                                             if dirty, fill from its data
====================  =====================  ============================================  =======================

A ReadShared from an agent that is already in the set S is served like any
other. Data that an owner returns is always written to memory when it
differs from memory: a snoop hit is taken as dirty, because its response has
no dirty flag. Memory therefore holds the line as it was granted, and a
write-back's ``dirty`` keeps its meaning after ownership has passed. The fill of a
request for a line that no agent holds starts at most memory latency plus 12
cycles after the request was accepted, on an otherwise idle home.

Write-backs
~~~~~~~~~~~

A write-back is judged against the holders that the line's active transaction
found when it started, never against an entry changed later:

* If that transaction found the writing agent as owner and has not yet
  received that owner's data (a snoop hit or a write-back), the write-back
  belongs to it. The transaction is waiting for it, or will be.
* If the writing agent is the requester of the active transaction and has
  been sent an OWNED fill, the write-back has overtaken the CompAck. This
  includes an owner that asked again, whose earlier write-back the
  transaction has already taken. The home keeps it
  and, once the CompAck is in, applies it as in the next case, before the
  line's next request starts.
* If no transaction is active on the line, the home checks the writing agent
  against its snoop filter. If the agent is the owner, the line becomes held
  by no one and the data is written to memory if dirty. Requests for the line
  that arrive meanwhile wait behind it.
* Otherwise the write-back is logged as ``WB_OWNER`` and its data is dropped.

The write-back channel is taken in a bounded time: it needs only a free line
of the 16-line write buffer, which drains to memory.

Snoop filter evictions
~~~~~~~~~~~~~~~~~~~~~~

The snoop filter has 4,096 entries in 512 sets of 8 ways, indexed by the low
nine bits of the line address. A transaction for a line with no entry takes
an invalid way of the set. If there is none, it takes a victim chosen by
pseudo-LRU among the ways whose line has no active transaction. The victim
line is evicted first: INVALIDATE goes to its holders, an owner's hit data is
written to memory, and an owner's miss means that its write-back is on its way
and is waited for. Requests for the victim line that arrive meanwhile wait
behind the eviction. A set whose ways all belong to active transactions has no
way to give, and a transaction that needs one waits. The oldest waiting
transaction of a set gets the next way of that set that frees. Only the
reuse of the way waits for the eviction: the requester's memory read and fill
go ahead meanwhile. Because SHARED
copies are dropped silently, an eviction can snoop agents that no longer hold
the line. They answer a miss.

Memory
~~~~~~

A memory read carries the id of the line table entry that asked for it (0 to
63), and its two beats may arrive interleaved with those of other reads. A
memory write carries an id from 0 to 31 and two beats, beat 0 then beat 1, in
consecutive transfers. Every write gets one response with its id, in any order,
at the earliest in the cycle after its beat 1 was taken.
The memory must apply two writes of one line in the order in which it took
them, because the home can send a second write of a line before the response
to the first.
The home reads a line from memory only when no write of that line is
outstanding, counted from the home's decision to write until the write
response, so a read always returns the data last written. The home takes read
data and write responses without waiting for an agent channel.

Snoop ids
~~~~~~~~~

A snoop's id is the number of the line table entry of its transaction (0 to
63). An agent may have snoops of several lines outstanding at once, never two
for one line.

Outcomes where messages meet
----------------------------

==========================================  ===================================================
Case                                        Outcome
==========================================  ===================================================
two requests for one line                   served in acceptance order
a snoop crosses the owner's write-back      the owner answers a miss, and the transaction
                                            takes the write-back's data
the owner asks again before its             its request waits behind the transaction that
write-back arrives                          holds the line, or is the transaction and waits
                                            for the write-back (last row of Grants)
a write-back crosses an eviction            the eviction's snoop is answered miss, the
                                            eviction takes the write-back's data
a write-back overtakes its CompAck          kept and applied after the CompAck
a SHARE to an owner that keeps a copy       the owner and the requester are SHARED after
a CompAck that no transaction waits for     logged as ``ACK`` and dropped
two lines needing a way of one set in       each gets its own way, or waits
consecutive cycles
every way of a set belongs to an active     the transaction waits, oldest first
transaction
the write buffer is full                    the write-back channel waits until a line drains
                                            to memory
130 requests taken that cannot start        the request channel waits until one ends; 128
                                            wait in the request buffer and two ahead of it
fills and snoops for many agents            each agent's fills are sent in the order the home
                                            decided them, snoops of different lines in any
                                            order. A full fill queue holds only its own
                                            agent, and a full snoop queue holds the other
                                            agents' snoops for at most four cycles at a time
==========================================  ===================================================

Errors
------

Each protocol error is logged in the error log (see Registers) and the
offending message is dropped. Other lines are not disturbed.

=====  ==============  ============================================================
Code   Name            Cause
=====  ==============  ============================================================
1      ``OPCODE``      request with a reserved opcode
2      ``NOT_READY``   request, CompAck or write-back beat from an agent whose ready is
                       low, one entry for each message or beat
3      ``ACK``         CompAck that no transaction is waiting for
4      ``WB_OWNER``    write-back from an agent that is not the owner
5      ``WB_BEAT``     write-back beat out of order: beat 1 without beat 0, or a
                       beat 0 while a beat 1 is awaited (that beat 0 is dropped, and
                       the first write-back still waits for its beat 1)
6      ``SNP_ID``      snoop response whose id has no snoop outstanding
7      ``SNP_AGENT``   snoop response from an agent that was not snooped, or that
                       had answered already
8      ``SNP_BEAT``    snoop response beat out of order
=====  ==============  ============================================================

A log entry holds the code, the agent, an auxiliary byte (the tracker id for a
request, the snoop id for a snoop response, zero otherwise) and the line
address (zero for a snoop response). A hit response that fails its check is
dropped whole, and only its first beat is logged.

Reset
-----

Home reset
~~~~~~~~~~

A reset of the home discards every request, transaction, buffered line and
snoop filter entry. Every agent and the memory must be reset with it, because
the home no longer knows what they hold. ``rst_n`` passes two flops of the
reset synchronizer, both when it falls and when it rises, and the last of them
resets every other flop of the home. The home therefore enters reset just
after the second rising edge of ``clk`` after ``rst_n`` falls. ``home_ready``
falls there, together with every valid and ready output. Until then the home
works as usual, and the transfers of those cycles, the second edge included,
complete on the partner's side as in any other cycle. What the home took in
them is discarded with everything else it holds. A fall of ``rst_n`` within
the setup and hold window of a rising edge can be taken one edge later, and
the home then enters reset one cycle later.

``clk`` must run while ``rst_n`` is low, and ``rst_n`` must stay low for at
least two rising edges of ``clk``, so that the synchronizer takes it. A reset
that no rising edge sees has no effect. The synchronizer has no reset of its
own, so at power-up the outputs are unknown until the home enters reset.

``home_ready`` is low from the entry into reset until 136 cycles after the
release of ``rst_n``, during which the snoop filter is cleared. It rises just
after the 136th rising edge of ``clk`` that follows the release. While it is
low the home accepts nothing on any channel, sends nothing, and holds
``home_apb_pready`` low. When it rises the first request can be accepted in
that cycle.

Agent reset
~~~~~~~~~~~

When an agent's ready bit falls the home takes back everything the agent
held. Updates the agent made to its lines are lost, as Gersau-FAU's
specification states for its own reset. The ready bit is synchronous to
``clk`` like every other input, so an agent whose reset is asserted
asynchronously must take it through a synchronizer before it reaches the bit,
as Gersau-FAU does.

* Its requests that have not started complete without a fill when they reach
  the head of their queue.
* A transaction whose requester is the agent still collects every snoop
  response and write-back it waits for, writes any data that came from
  another agent to memory, records the remaining holders without the agent,
  and completes without a fill or CompAck.
* A snoop outstanding to the agent counts as answered with a miss. If the
  agent was the owner, the transaction reads memory instead.
* A write-back that the agent had half sent is dropped, and a transaction
  waiting for it reads memory.
* Fills and snoops not yet taken for the agent are withdrawn. The home sees
  an agent's ready one cycle late, so a fill beat or snoop can still be taken
  in the cycle the ready bit falls. The fabric discards it with the rest of
  that agent's queue.
* A sweep then removes the agent from every snoop filter entry. Until the
  sweep ends, the agent counts as holding nothing, and a request from the
  agent can be taken but is not started. The home holds at most two taken
  requests in this way, after which the request channel waits. This holds
  every agent for at most the sweep, about 140 cycles.

These cases follow from the rules above:

* If the recorded owner is reset after its hit or write-back has arrived, that
  data is kept and memory is not read.
* Any other write-back whose two beats were both taken before the agent's
  ready fell is kept like any other, and its data reaches memory.
* A write-back of a reset requester that was kept for its CompAck is dropped
  if the CompAck was not taken before the agent's ready fell, and memory keeps
  the data the requester was filled with. A CompAck taken before the fall
  counts as arrived, so such a write-back is then applied.
* A reset owner that kept a SHARED copy after a SHARE is not recorded as a
  sharer.
* Messages of the agent still in the fabric when its ready falls are dropped
  by the fabric. The home treats any message from an agent whose ready is low
  as an error.

A request from an agent whose ready is low is an error (``NOT_READY``). An
agent may send a request in the first cycle after its ready rises. It is
started once the sweep of its reset has ended.

A message taken from the agent before its ready fell can still wait inside
the home when the ready falls. The table gives the outcome for each place
where it can wait. The places are named as in the home node's
microarchitecture, and a message is judged the same wherever it waits. Taken
means that the message, or both beats of a write-back, transferred on its
channel in a cycle where the agent's ready was high. A reset never drops a
message of another agent, and the other agents' requests and write-backs
waiting beside it are served as usual.

=========================  ==========================  ==============================================
Message                    Where it waits              Outcome
=========================  ==========================  ==============================================
request                    request skid queue, line    completes without a fill when it reaches the
                           table request stage         head of its line's queue
CompAck                    CompAck queue, line table   counts as arrived: the transaction ends, and a
                           CompAck stage               write-back of the agent that it kept is
                                                       written to memory if dirty
write-back, beat 0 only    write-back beat queue       dropped, and a transaction that waits for it
                                                       reads memory
write-back, both beats     write-back beat queue,      kept and judged like any other write-back,
                           data path header queue,     against what the agent held when its beats
                           line table header stage     were taken, so an owner's data reaches memory.
                                                       This holds for the write-back of a requester
                                                       whose CompAck was taken, and a transaction
                                                       that waits for it goes on waiting while
                                                       write-backs of other agents wait in these
                                                       places
snoop response             snoop engine                a hit whose two beats were both taken is kept,
                                                       and a hit still missing its beat 1 is dropped
                                                       and counts as a miss
fill, snoop                data path fill queue and    withdrawn, and a fill beat or snoop taken in
                           sender, snoop engine        the cycle the ready falls is discarded by the
                                                       fabric
=========================  ==========================  ==============================================

Registers
---------

The APB4 register file has 32-bit registers at word addresses. ``PSTRB`` must
be ``4'hF`` on writes and ``PPROT`` is ignored. Every access completes in two
cycles. An access to an undefined address, a write to a read-only register or
a write with partial strobes completes with ``PSLVERR`` and has no effect, and
such a read returns zero. A read of a write-only register returns zero without
``PSLVERR``. ``STATUS[1]`` is set while the lost count is not zero. Software sees the map through
``sw/fau_home_regs.h``.

=======  ===================  ======  ========  ================================================
Offset   Register             Access  Reset     Fields
=======  ===================  ======  ========  ================================================
0x000    ``ID``               RO      484E0100  identification
0x004    ``STATUS``           RO      \-        [0] log not empty, [1] log overflowed, [2] sweep
                                                busy, [3] snoop filter cleared (set once the
                                                clear after reset has ended, so every access
                                                reads it set)
0x008    ``CTRL``             RW      1         [0] counters enabled
0x00C    ``COUNT_CLEAR``      WO      \-        [0] clear every counter
0x010    ``IRQ_EN``           RW      0         [0] interrupt on error log not empty
0x014    ``IRQ_STATUS``       RO      0         [0] error log not empty
0x018    ``LOG_COUNT``        RO      0         [3:0] entries held, [15:8] entries lost
                                                (saturating)
0x01C    ``LOG_POP``          WO      \-        [0] drop the oldest entry, [1] clear the lost
                                                count
0x020    ``LOG_INFO``         RO      0         oldest entry: [3:0] code, [9:4] agent,
                                                [23:16] auxiliary byte
0x024    ``LOG_LINE_LO``      RO      0         oldest entry: line address [31:0]
0x028    ``LOG_LINE_HI``      RO      0         oldest entry: [9:0] line address [41:32]
0x030    ``AGENT_READY_LO``   RO      \-        ready of agents 0 to 31
0x034    ``AGENT_READY_HI``   RO      \-        ready of agents 32 to 63
0x038    ``SWEEP_PEND_LO``    RO      0         agents 0 to 31 reset and not yet swept
0x03C    ``SWEEP_PEND_HI``    RO      0         agents 32 to 63 reset and not yet swept
0x040    ``REQ_COUNT``        RO      0         requests written to the request buffer
0x044    ``SNOOP_COUNT``      RO      0         snoops sent
0x048    ``EVICT_COUNT``      RO      0         snoop filter evictions started
0x04C    ``MEM_READ_COUNT``   RO      0         memory reads issued
0x050    ``MEM_WRITE_COUNT``  RO      0         memory writes issued
=======  ===================  ======  ========  ================================================

The counters are 32 bits wide, wrap, and count only while ``CTRL[0]`` is set.
Every event is registered before it is counted, so a counter reflects an
event one cycle after it. A read returns the count of the cycle before the
access completes. That count includes the requests written to the request
buffer and the memory commands taken at least two cycles before that cycle,
and the snoops sent and evictions started at least three cycles before that
cycle. A clear and an event in the same cycle leave the counter at zero. The
error log keeps the eight oldest entries in the order in which the errors were
found. When units report errors in the same cycle they are logged in the
order ingress, line table, snoop engine. An entry that finds the log full is
counted in the lost count and dropped, and a pop in the same cycle makes room
for it first. The agent ready registers show ``agent_home_ready`` as the home
registered it, one cycle late.
