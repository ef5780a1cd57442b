Gersau-FAU interface specification
==================================

Gersau-FAU executes atomic and synchronization requests for one home-node
slice. It takes requests from the fabric, obtains ownership of the lines they
touch from the home node, executes them and answers each accepted request with
exactly one response. This document defines everything seen at the ports and
registers. Types and encodings are those of ``rtl/fau_pkg.sv``.

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n``, which can fall and rise
at any time. The unit takes it through its reset synchronizer, so that its
outputs change only just after a rising edge of ``clk`` when it enters reset
(see Reset).

=========================  =====  ================================================
Port                       Dir    Meaning
=========================  =====  ================================================
``clk``                    in     clock, 400 MHz
``rst_n``                  in     active-low reset, low for at least two rising
                                  edges of ``clk``
``fab_fau_req_valid``      in     request flit valid
``fab_fau_req_flit``       in     request flit (``fau_req_flit_t``)
``fau_fab_req_credit``     out    one pulse returns one request credit
``fau_fab_rsp_valid``      out    response valid
``fau_fab_rsp``            out    response (``fau_rsp_t``)
``fab_fau_rsp_credit``     in     one pulse grants one response credit
``fau_home_req_valid``     out    ReadOwn valid
``fau_home_req``           out    ReadOwn: line address and tracker id
``home_fau_req_ready``     in     home accepts a ReadOwn
``fau_home_ack_valid``     out    CompAck valid
``fau_home_ack_line``      out    CompAck line address
``home_fau_ack_ready``     in     home accepts a CompAck
``home_fau_fill_valid``    in     fill beat valid
``home_fau_fill``          in     fill beat: tracker id, beat number, 256 bits
``fau_home_fill_ready``    out    unit accepts a fill beat
``fau_home_wb_valid``      out    write-back beat valid
``fau_home_wb``            out    write-back beat: line, beat, dirty, 256 bits
``home_fau_wb_ready``      in     home accepts a write-back beat
``home_fau_snp_valid``     in     snoop valid
``home_fau_snp``           in     snoop: line address and snoop id
``fau_home_snp_ready``     out    unit accepts a snoop
``fau_home_snprsp_valid``  out    snoop response beat valid
``fau_home_snprsp``        out    snoop response: id, hit, beat, 256 bits
``home_fau_snprsp_ready``  in     home accepts a snoop response beat
``apb_fau_*``              in     APB4 requester signals (12-bit address)
``fau_apb_*``              out    APB4 completer signals
``fau_soc_irq``            out    interrupt, level, high while enabled and pending
``fau_ready``              out    unit is out of reset and accepts transfers.
                                  Falls just after the second rising edge of
                                  ``clk`` after ``rst_n`` falls and rises just
                                  after the 18th after its release
=========================  =====  ================================================

Valid/ready channels transfer in a cycle where both are high. A source keeps a
transfer valid and unchanged until it is taken. Addresses are 48-bit byte
addresses. A line is 64 bytes, and its line address is ``addr[47:6]``.

Request channel
---------------

A request is one flit. It is accepted in every cycle where
``fab_fau_req_valid`` is high and the fabric spends one credit on it.

===========  =====  ==========================================================
Field        Bits   Meaning
===========  =====  ==========================================================
``opcode``   4      operation, see below
``size``     2      0 = W (4 bytes), 1 = D (8 bytes), 2 = Q (16 bytes)
``nr``       1      non-returning: the response carries no data
``rid``      8      requester id, returned in the response
``tag``      8      requester tag, returned in the response
``addr``     48     byte address of the operand
``aux``      32     barrier id and count, or WAITNE time-out
``payload``  256    operand A in ``[127:0]``, operand B in ``[255:128]``
===========  =====  ==========================================================

Credits. After ``fau_ready`` rises the unit returns 128 credits, one pulse per
cycle. The fabric starts with zero credits, adds one per pulse and spends one
per flit. The unit returns one credit for each request buffer entry it frees,
at most one pulse per cycle, and remembers credits it could not yet return. A
flit sent without a credit is a protocol violation. The unit drops it and logs
``LOG_CREDIT``.

Operations
----------

==========  ====  =======  ===============================================
Opcode      Code  Sizes    Effect on the memory word ``m``
==========  ====  =======  ===============================================
SWAP        0     W, D     ``m = A``
ADD         1     W, D     ``m = m + A`` (modulo the size)
AND         2     W, D     ``m = m & A``
OR          3     W, D     ``m = m | A``
XOR         4     W, D     ``m = m ^ A``
MIN         5     W, D     ``m = min(m, A)``, signed
MAX         6     W, D     ``m = max(m, A)``, signed
MINU        7     W, D     ``m = min(m, A)``, unsigned
MAXU        8     W, D     ``m = max(m, A)``, unsigned
CAS         9     D, Q     ``if m == A then m = B``
WAITNE      10    W, D     read ``m``; answer when ``m != A``
BARRIER     11    any      arrival at barrier ``aux[5:0]``
==========  ====  =======  ===============================================

Operands use the low bytes of A and B: ``A[31:0]`` for W, ``A[63:0]`` for D and
``A[127:0]`` for Q. CAS.D compares with ``payload[63:0]`` and stores
``payload[191:128]``. CAS.Q compares all 128 bits and stores
``payload[255:128]`` only when all 128 bits match. Memory is little-endian:
the operand occupies bytes ``addr`` to ``addr + size - 1`` of its line.

The response of an operation carries the old value of the operand bytes,
zero-extended to 128 bits, with status OK. A non-returning operation (``nr``
set, allowed on opcodes 0 to 8) answers OK with zero data once it has taken
effect or has been merged. Non-returning adds in an OWNED region can be merged
into a per-line partial sum. A merged add takes effect in arrival order all the
same: every later operation on the line sees it.

Checks
------

Requests are checked in this order. The first failing check decides the
status. A failed request has no effect other than its error response and an
error log entry.

1. ``ERR_OPCODE``: opcode 12 to 15, size 3, a size not listed above, or ``nr``
   set on CAS, WAITNE or BARRIER.
2. ``ERR_ALIGN``: ``addr`` not a multiple of the size (not checked for BARRIER).
3. ``ERR_REGION``: ``addr`` in no enabled region (not checked for BARRIER).
4. ``ERR_BARRIER``: a barrier count of 0 or above 256, or a count that
   disagrees with the open generation of the barrier.

Responses
---------

===========  ====  ==============================================================
Status       Code  Meaning
===========  ====  ==============================================================
OK           0     executed, WAITNE saw a different value, or barrier completed
RECHECK      1     a parked WAITNE's line left the unit; check again
TIMEOUT      2     a parked WAITNE reached its time-out
RETRY        3     the wait table was full; the request had no effect
ABORTED      4     the barrier was reset while the arrival was parked
ERR_ALIGN    8     misaligned address
ERR_REGION   9     address in no enabled region
ERR_OPCODE   10    reserved opcode or size, or ``nr`` not allowed
ERR_BARRIER  11    bad or disagreeing barrier count
===========  ====  ==============================================================

Codes 12 (``LOG_CREDIT``) and 13 (``LOG_FILL``) appear only in the error log.
A response carries ``rid``, ``tag``, ``status`` and 128 bits of data. Data is
zero for every status except OK, where it is the old value, the WAITNE value
or, for a barrier, the completed generation in ``data[15:0]``.

The fabric grants response credits by pulses on ``fab_fau_rsp_credit``. The
unit sends a response only while it holds a credit and spends one per response.
The fabric must not grant more than 255 credits beyond those spent. Responses
leave in any order.

Ordering
--------

Operations on one line, WAITNE reads included, take effect in the order in
which their flits were accepted on the request channel. Operations on
different lines are independent and their order is free. The order of
responses is free. Within that rule:

* A WAITNE whose word differs from its value at its place in line order is
  answered OK with that word. If the word equals the value the request parks.
  A parked waiter is answered OK once a later write makes the word differ,
  with the word as that write or a later one left it, which differs from A.
  It is answered RECHECK once the unit has decided to give the line up (snoop,
  eviction or PASSTHRU release), which can be before the home has the line,
  or TIMEOUT when its time-out expires. When a write and a time-out race,
  either answer is allowed, but never both. A parked waiter that sees another
  write that leaves the word equal stays parked.
* The time-out ``aux[23:0]`` counts cycles from parking. A waiter with
  time-out ``t > 0`` is answered between ``t`` and ``t + 512`` cycles after it
  parks, unless another answer comes first. ``t = 0`` waits without limit.
* A WAITNE that would park in a full wait table (256 waiters and barrier
  arrivals) is answered RETRY at once. An entry freed in the last two cycles
  may not yet count as free.

Barriers
--------

A barrier arrival names barrier ``aux[5:0]`` of 64 and a count ``aux[16:8]``
(1 to 256). The first arrival of a generation sets the count. Arrivals with a
disagreeing count, a count of 0 or a count above 256 get ``ERR_BARRIER`` and
are not counted. Every arrival but the last parks. The last arrival completes the generation: it and
every parked arrival of that generation are answered OK with the generation
number in ``data[15:0]``, and the next arrival belongs to the next generation.
Generations count from 0 after reset or a barrier reset and wrap at 16 bits.
An arrival that would park in a full wait table is answered RETRY and not
counted.

A barrier reset (register ``BAR_RESET``) answers every parked arrival of that
barrier that belongs to an open generation with ABORTED and returns the
barrier to generation 0 with no count set. Arrivals of a generation that has
already completed are answered OK even when the reset comes before their
response. An arrival and a reset that meet in the same cycle are ordered reset
first.

Regions
-------

The region table has 16 entries, each with a base and an inclusive limit in
4 KiB pages, an enable and a mode. A request's address matches an enabled
region when ``base <= addr[47:12] <= limit``. Where enabled regions overlap
the lowest index wins.

OWNED
   Lines are kept in the unit until they are evicted or snooped.
PASSTHRU
   The unit obtains the line, executes every operation queued on it, then
   writes it back to the home and gives it up.

Software writes the shadow copy of a region and then ``APPLY`` with a mask.
Requests accepted from the write on wait in the unit (they are not refused)
until every region in the mask has no operation in flight and no line held for
an operation. Requests accepted before the write are checked against the table
that was active and count as operations in flight. Then the shadow copies of
the masked regions become active and the waiting requests proceed, checked
against the new table. An ``APPLY`` written while another is pending adds its
mask to the pending one, and the pending regions become active together. A
request accepted in the cycle in which the write completes counts as accepted
from the write on. Parked waiters and merged partial sums do
not hold an apply. A line that stays in the unit across a mode change follows
the new mode from its next use.

Home protocol
-------------

The unit holds lines with exclusive ownership granted by the home.

Channels:

* ReadOwn (``fau_home_req``): the unit asks for a line with a tracker id
  (0 to 47). At most one ReadOwn per tracker is outstanding.
* Fill (``home_fau_fill``): the home answers a ReadOwn with two beats carrying
  its tracker id, beat 0 (line bytes 0 to 31) then beat 1 (bytes 32 to 63).
  Beats of different fills do not interleave. A fill beat whose tracker has no
  ReadOwn outstanding, or that arrives out of beat order, is dropped and logged
  as ``LOG_FILL``. That log entry carries the tracker id in tag bits [5:0], the
  beat in tag bit 6, and in ``LOG_ADDR_LO`` and ``LOG_ADDR_HI`` the line
  address of the tracker's ReadOwn if one was outstanding, else zero, as a byte
  address (the line address times 64). Its opcode, size and rid fields are
  zero.
* CompAck (``fau_home_ack``): once per grant, after the line has been installed
  and its first operation has started, the unit sends CompAck with the line
  address.
* Write-back (``fau_home_wb``): two beats, beat 0 then beat 1, not interleaved
  with another write-back. ``dirty`` tells whether the data changed. Every line
  that leaves the unit other than by a snoop hit is written back, clean or
  dirty. The write-back returns ownership.
* Snoop (``home_fau_snp``): the home asks for a line. The unit takes one snoop
  at a time and answers each exactly once on ``fau_home_snprsp``, either a miss
  (one beat, ``hit = 0``, beat 0) or a hit (two beats with the line data,
  ``hit = 1``). A hit returns ownership.

Rules for the home:

1. It accepts CompAcks, write-backs and snoop responses without waiting for
   any other channel.
2. After granting a line it sends no snoop for that line until it has
   received the line's CompAck.
3. It holds a ReadOwn for a line while the unit still holds that line by the
   home's account, that is until the write-back or the snoop hit has arrived.
4. A snoop miss for a line that the unit holds by the home's account means the
   line's write-back is on its way. The home completes the snoop with the
   write-back's data.
5. It grants no line to the unit while a snoop of that line to the unit is
   unanswered. A snoop that crossed a write-back is therefore always answered
   before the line can be granted again.

Rules for the unit:

1. It sends a ReadOwn for a line only while it does not hold the line and no
   earlier CompAck of the line is still unaccepted. It may send it before the
   write-back of the line's previous grant has been accepted, and the home
   then holds it.
2. It executes operations only on lines it holds.
3. A snoop for a line it does not hold is answered miss at once. A snoop for a
   line whose write-back has been decided is answered miss once the line's data
   has been read for the write-back, which may be before the home has accepted
   its first beat (home rule 4 covers that order). A snoop for a held line is
   answered hit with the current data, partial sums included, and the unit
   keeps no copy or partial of the line. Operations queued on the line stay
   queued and the line is requested again.
4. The snoop path never depends on request or response credits, or on the
   request channel.

Registers
---------

The APB4 register file has 32-bit registers at word addresses. ``PSTRB`` must
be ``4'hF`` on writes. ``PPROT`` is ignored. Every access completes in two
cycles. An access to an undefined address, a write to a read-only register or
a write with partial strobes completes with ``PSLVERR`` and has no effect;
such a read returns zero. A read of a write-only register returns zero without
``PSLVERR``. Software sees the map through ``sw/fau_regs.h``.

============  ======================  ======  ========  ==========================================
Offset        Register                Access  Reset     Fields
============  ======================  ======  ========  ==========================================
0x000         ``ID``                  RO      46415501  identification
0x004         ``STATUS``              RO      0         [0] apply pending, [1] log not empty,
                                                        [2] lost count not zero
0x008         ``APPLY``               RW      0         write: [15:0] regions to apply;
                                                        read: regions still pending
0x00C         ``BAR_RESET``           WO      \-        [5:0] barrier to reset
0x010         ``IRQ_EN``              RW      0         [0] interrupt on error log not empty
0x014         ``IRQ_STATUS``          RO      0         [0] error log not empty
0x018         ``LOG_COUNT``           RO      0         [3:0] entries held, [15:8] entries lost
                                                        (saturating)
0x01C         ``LOG_POP``             WO      \-        [0] drop the oldest entry,
                                                        [1] clear the lost count
0x020         ``LOG_INFO``            RO      0         oldest entry: [3:0] code, [7:4] opcode,
                                                        [9:8] size, [23:16] rid, [31:24] tag
0x024         ``LOG_ADDR_LO``         RO      0         oldest entry: address [31:0]
0x028         ``LOG_ADDR_HI``         RO      0         oldest entry: [15:0] address [47:32]
0x100 + 32n   ``REGION_BASE_LO(n)``   RW      0         [31:12] base address [31:12]
0x104 + 32n   ``REGION_BASE_HI(n)``   RW      0         [15:0] base address [47:32]
0x108 + 32n   ``REGION_LIMIT_LO(n)``  RW      0         [31:12] limit address [31:12]
0x10C + 32n   ``REGION_LIMIT_HI(n)``  RW      0         [15:0] limit address [47:32]
0x110 + 32n   ``REGION_CTRL(n)``      RW      0         [0] enable, [1] mode (1 = PASSTHRU)
============  ======================  ======  ========  ==========================================

Region registers hold the shadow copy and read back what was written.
Unused bits read as zero. The error log keeps the eight oldest entries in the
order in which the failures were found. Every failed request is logged,
including a barrier arrival answered ERR_BARRIER for a count that disagrees
with the open generation (size 0 and address 0). An entry that finds the log
full is counted in the lost count and dropped. A pop in the same cycle makes
room for it first.

Reset
-----

A reset discards every request, held line, partial sum, waiter and barrier
without a write-back. ``rst_n`` passes two flops of the reset synchronizer,
both when it falls and when it rises, and the last of them resets every other
flop of the unit. The unit therefore enters reset just after the second rising
edge of ``clk`` after ``rst_n`` falls. ``fau_ready`` falls there, together
with every valid, ready and credit output. Until then the unit works as usual,
and the transfers of those cycles, the second edge included, complete on the
partner's side as in any other cycle. What the unit took in them is discarded
with everything else it holds. A fall of ``rst_n`` within the setup and hold
window of a rising edge can be taken one edge later, and the unit then enters
reset one cycle later.

``clk`` must run while ``rst_n`` is low, and ``rst_n`` must stay low for at
least two rising edges of ``clk``, so that the synchronizer takes it. A reset
that no rising edge sees has no effect. The synchronizer has no reset of its
own, so at power-up the outputs are unknown until the unit enters reset.

``fau_ready`` is low from the entry into reset until 18 cycles after the
release of ``rst_n``: two in the reset synchronizer and 16 more. It is driven
by a flop, so it rises just after the 18th rising edge of ``clk`` that follows
the release. While it is low the unit returns no credits, sends nothing, and
holds ``fau_home_fill_ready``, ``fau_home_snp_ready`` and ``fau_apb_pready``
low. The partners reset their side of each link when they see ``fau_ready``
low:

* The fabric sets its request credit count and response credit grants to zero.
* The home drops the unit's outstanding ReadOwns, fills and snoops, and takes
  back every line it had granted to the unit. Updates to those lines are lost.

When ``fau_ready`` rises the unit returns its first request credit in that
cycle, so the first flit can arrive in the next cycle, and the fabric grants
response credits again.
