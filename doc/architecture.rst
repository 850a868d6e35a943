Microarchitecture
=================

The engine is split into seven units on one clock (``clk_i``) and one
asynchronous active-low reset (``rst_ni``). Each piece of per-tag state has
exactly one owner. Other units read the owner's flip-flop vectors or send it
events, so no state has two writers.

.. code-block:: text

                 AXI4-Lite
                     |
                 +--------+  config, tails, heads        +--------+
                 | mo_regs|----------------------------->| mo_sqf |
                 +--------+<-----------------------------+--------+
                     ^  status, error events                 | checked descriptors
                     |                                   +--------+   context reads
                 +--------+   retire picks  +-------+    | mo_tag |<-----------+
     irq_o <-----| mo_cpl |<----------------| mo_tm |    +--------+            |
                 +--------+                 +-------+        | allocation      |
                     | entry writes     flags ^  ^ events    v broadcast       |
                 +---------------------------------------------------+   +-------+
   AXI4 <------->|                     mo_dma                        |-->| mo_tx |--> link tx
                 +---------------------------------------------------+   +-------+
                     ^ Data In, answers      | Data Out bytes               ^ Data Out
                 +--------+   grants     +--------+-------------------------+
   link rx ----->| mo_rx  |------------->| mo_rtt |
                 +--------+              +--------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Owns
   * - Registers and doorbells
     - ``mo_regs``
     - register file, SQ tails, CQ heads, error log and counters
   * - Completion writer
     - ``mo_cpl``
     - completion record (status, response, residual) per tag, per-CQ pending
       lists, CQ tails and phases, coalescing, interrupts
   * - Submission fetcher
     - ``mo_sqf``
     - WRR arbiter, fetch heads, stored heads, descriptor reads, prefetch
       buffer, descriptor checks
   * - Tag allocator
     - ``mo_tag``
     - free tag FIFO, tag limit, context SRAM
   * - Transmit builder
     - ``mo_tx``
     - command queue, Command, Query, NOP OUT and Data Out packet units,
       packet arbiter
   * - Receive parser
     - ``mo_rx``
     - header decode, receive table, outstanding grant counts, routing
   * - Scatter-gather DMA
     - ``mo_dma``
     - AXI manager and its ID tables, cursor table, list reads, Data In write
       path, Data Out read path, response buffer and completion entry writes,
       per-tag busy counts
   * - RTT write engine
     - ``mo_rtt``
     - grant table, Data Out buffer, segment splitting
   * - Task management and recovery
     - ``mo_tm``
     - per-tag lifecycle flags, scope bits and walk fields, task management
       slots, table walk, command timer, escalation ladder, retire picker

Channels between units
----------------------

Every channel with a ready follows the AXI rule: the payload is held stable
and valid stays asserted until ready is seen. A channel without a ready is an
event, and its receiver must take it in the cycle it is offered. All payload
types are in ``mo_pkg``.

.. list-table::
   :header-rows: 1

   * - Channel
     - From, to
     - Handshake
     - Rule
   * - ``desc_rd_req``
     - sqf, dma
     - valid, ready
     - One descriptor (four AXI beats) at a 64-byte aligned address, into a
       prefetch slot the fetcher has reserved.
   * - ``desc_rd_rsp``
     - dma, sqf
     - event
     - Exactly four beats per request, each tagged with slot and beat index.
       Beats of different requests may interleave. ``err`` on any beat fails
       the descriptor.
   * - ``sqe``
     - sqf, tag
     - valid, ready
     - A checked descriptor with its SQ number and check result.
   * - ``alloc``
     - tag, rx, dma, tm
     - valid, ready
     - The top level ANDs the three readies and gives each receiver the fired
       handshake as its valid, so a receiver's ready must not depend on its
       valid. A nonzero ``error`` means the descriptor failed its checks and
       the tag never reaches the link.
   * - ``ctx_rd``, ``ctx_rsp``
     - tx, tag
     - valid, ready, then event
     - Context SRAM read by tag. Responses come back in request order, at
       most two outstanding.
   * - ``cmd_go``
     - dma, tx
     - valid, ready
     - The tag's Command, Query Request or NOP OUT may be sent. For a tag
       with data, the first list entries are cached. Never sent for a tag
       whose allocation carried an error.
   * - ``cmd_sent``, ``cmd_done``
     - tx, tm
     - event
     - ``cmd_sent`` in the first cycle the first beat of the tag's packet is
       offered on the link, whether or not it is accepted.
       ``cmd_done`` when the builder no longer holds an entry for the tag,
       after the last beat (taken by the link or drained, see Transmit
       output) or when the command is dropped because the tag is aborting or
       answered (``dropped`` set, no ``cmd_sent``). For a Query
       write the last beat is the last data beat, and a Query write whose
       data read failed before it was sent gives ``cmd_done`` without
       ``dropped``.
   * - ``grant``
     - rx, rtt
     - valid, ready
     - A checked RTT, in arrival order. The receive parser raises the tag's
       outstanding grant count when it issues the grant.
   * - ``qry_grant``
     - tx, rtt
     - valid, ready
     - The local grant of a parked Query write: offset 0, count the expected
       length, which the descriptor check keeps within one segment.
   * - ``grant_done``
     - rtt, rx
     - event
     - Exactly once per grant of the receive parser, when its last Data Out
       beat has been taken by the transmit builder or the grant has been
       discarded. A local grant gives none.
   * - ``dout_rd``, ``dout_data``
     - rtt, dma
     - valid, ready, then event
     - A read of ``length`` bytes at a transfer offset of one tag. Requests of
       one tag are contiguous and in increasing offset order. Data returns in
       request order as packed 16-byte beats (the last one shorter), so the
       engine must have reserved buffer space for the whole request. Beats
       with ``err`` carry zeros.
   * - ``dout_seg``, ``dout_beat``
     - rtt, tx
     - valid, ready
     - A Data Out segment, offered once its first data is buffered, then
       exactly ceil(length / 8) beats of it, ``last`` on the final one. A
       record with ``query`` set holds the data of the parked Query write. With
       ``discard`` also set it has no beats and closes a Query write that
       will not be sent, and ``read_failed`` tells a read error from an ended
       tag.
   * - ``din_hdr``, ``din_beat``
     - rx, dma
     - valid, ready
     - A Data In payload (``DinData``) or a whole answer UPIU for the response
       buffer (``DinRespBuf``, header included), then exactly
       ceil(length / 8) beats. The ``din_hdr`` handshake raises the tag's busy
       count, which the DMA lowers once every write of that packet is
       acknowledged. Data In offsets of one tag are contiguous.
   * - ``answer``
     - rx or tx, tm and cpl
     - event
     - After the last beat of a Response, Reject, NOP IN or Query Response for
       a live, unanswered tag of the matching kind. Any response buffer
       hand-over of that packet happened earlier. At most one answer every four
       cycles. The completion writer stores the record in a way that a retire
       pick of the same tag in a later cycle reads it. The transmit builder
       answers a Query write that was never sent with status 0 and response
       0x83 in a cycle without a receive parser answer.
   * - ``tag_err``
     - rx, dma, rtt to tm
     - event
     - An error on one tag. Recovery keeps the first code.
   * - ``retire``
     - tm, cpl
     - valid, ready
     - A tag ready to complete, with its SQ number, command identifier, answer
       source and error code.
   * - ``cpl_wr``, ``cpl_ack``
     - cpl, dma
     - valid, ready, then event
     - A 16-byte completion entry write. Acknowledgements return in request
       order.
   * - ``free``
     - cpl, tag and tm
     - event
     - The tag's entry write has been acknowledged and the tag goes back to
       the free FIFO.
   * - ``err``
     - every unit, regs
     - event
     - An error log event.

Vectors of one bit per tag pass between owners and readers: ``live``,
``answered`` and ``aborting`` from recovery, ``busy`` from the DMA, and
``grant_held`` from the receive parser.

Transmit output
---------------

Every beat of the transmit builder passes through an output register with a
skid entry behind it, and ``link_tx_valid_o`` is a register of its own. The
builder keeps an open flag, set by a beat that the link takes without last
and cleared by one with last.

When the registered run input is low while the open flag is set, the builder
starts a drain. The output register then loads as if the link were ready, and
its beats pass without being offered, so the packet units go on as usual and
every event that a beat carries still fires. The last beat of a command or
Query Request gives ``cmd_done``, and the beats of a Data Out segment are
still taken from the RTT engine, which then releases the grant. The drain ends
with the packet's last beat, and the next beat in the register is the first of
a packet and is offered.

The link ready already reaches the output register load and the last-beat
test of ``cmd_done``. The drain only ORs a register into both, and the tag of
``cmd_done`` is selected by registers alone, because the other sources of
``cmd_done`` wait while a command's last beat sits in the register. The wide
selects of the output register read their own copy of the skid valid bit,
which carries a keep attribute, so the pushes and the packet picks do not wait
behind the buffers of those selects.

Receive parser
--------------

The receive parser takes one UPIU per packet from the link and runs it through
three stages:

- An input slice registers the link ready, so the stream is held only while
  the slice is full.
- The checks capture each header field on the beat that carries it, read the
  tag's receive table row on the first beat and decide the packet on beat 2,
  or on its last beat if it is shorter. A decision pushes one record into the
  command buffer, and an RTT that passes also pushes one grant, in the same
  cycle. The table write-back of an RTT follows its decision, and that of a
  Data In follows its first payload beat.
- The router pairs each decision with its beats, which wait in an 8-entry beat
  buffer while the header is checked. It hands Data In payload and whole answer
  packets to the DMA, and it sends the answer, task management and error events
  at the packet's last beat. A Data In hands its header over once its first
  payload beat is in the beat buffer.

Link run
~~~~~~~~

The parser keeps an open flag on the link side of the input slice. When the
registered run input is low while the flag is set, a cut register is set, the
link ready falls, and the slice takes a cut beat (zero data, last set, marked
as a cut) as soon as it has room. The link stays refused until then, so the
next beat taken starts a packet. The cut register keeps the run input off the
link ready.

Further on, a cut beat counts as a beat that carries nothing:

- In the place of a header beat it leaves the header short.
- In the data segment it ends the body early or runs past it, which releases
  the answer claim as any framing fault does.
- The router routes a cut beat of an answer as a zero beat, which starts the
  padding of the response buffer, and never hands one over as Data In payload.

The DMA writes every beat that it is handed, so the router must know whether a
Data In payload beat is the last one before it hands it over. A payload beat
that is neither marked last nor the last by count waits in the beat buffer
until the beat behind it is in, and it goes out marked last when that beat is
a cut. While beats stream the buffer holds more than one beat, so the wait
costs no throughput. A cut in the place of the first payload beat hands
nothing over, and the checks then drop the write-back that the first payload
beat would have made, so the expected offset stays where it was.

The unit testbench in ``dv/unit/run`` drives the transmit builder and the
receive parser alone against a link layer that is reset for one to three
cycles, with its run output registered as the top level does it. Its checks
follow Link streams and the 0x15 notes of the interface specification:

- A Data Out, a Command, a Task Management Request and a Query write ended in
  mid-packet are followed by whole packets, their command events still come
  and their segment data is still taken. A packet not yet begun is sent whole.
- A Data In ended after some data beats, or after its header, a Response ended
  in its header or in its sense data, and a reset between packets give the
  hand-overs, errors and answers that the specification gives. One case holds
  the DMA ready low across the cut.

Answer order
~~~~~~~~~~~~

An answer is released only after the DMA has taken the last beat of its
response buffer hand-over, and until then it is held in the router. A later
answer packet, a Task Management Response and a Reject of a Task Management
Request all wait at their last beat while an answer is held. Recovery
therefore sees the answers in link order, and a Response that comes before a
successful Abort Task on the link completes its command with its own status.

A packet behind a task management answer is not decided until three cycles
after that answer leaves the router, by which time recovery has marked the
tags that it settles. A Response that follows a successful abort on the link
is then found to be late traffic.

Buffers
~~~~~~~

The beat, command and grant buffers and the output slice toward the DMA are
the shared FIFO. Its ring writes the free slot in every cycle, whether or not
a push is made, so the late readies of the router, the RTT engine and the DMA
move only the pointers and the output register, and never fan out to the
ring.

Timing
~~~~~~

The length checks compare against both the forwarded row and the read row,
and the forward flag picks the result. The flag loads the whole row, so it is
kept out of the compares.

Retire rule
-----------

Recovery offers a tag to the retire picker when it is live, answered, not
already retiring, its DMA busy bit is clear (no write unacknowledged, and no
list read outstanding or waiting to start), it holds no grant, the transmit
builder holds no command entry for it, and no task management slot has it in
scope. The pick sets the retiring flag, and the free clears it along with
live.

Recovery
--------

Recovery keeps every per-tag flag in flip-flops, so events from several units
that name one tag in one cycle merge without a port conflict. Per tag it holds
live, sent, answered, retiring, command pending, expired and lost traffic, one
scope bit per slot, the error code, the answer source, and the walk fields
(LUN byte, SQ number, command identifier, kind) written at allocation. The
aborting mark is not stored. It is the OR of the scope bits of the slots
running Abort Task, Logical Unit Reset, Clear Task Set or Target Reset, so a
result on one slot never clears another slot's abort.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mo_tm``
     - per-tag flags and merge of events, slot results applied to the
       scope, request and entry output registers, error events, device lost
   * - ``mo_tm_slot``
     - one slot: request, sequence numbers and the set of timed-out ones,
       request timeout, result, entry and status
   * - ``mo_tm_walk``
     - the shared walk pointer, lap counters and the compare of every
       walking slot
   * - ``mo_tm_timer``
     - tick prescaler, 16-bit start stamp and aged bit per tag, and the sweeper
   * - ``mo_tm_esc``
     - expired-tag picker and the ladder on slot 7
   * - ``mo_tm_retire``
     - two-stage round-robin picker, used for retire and for escalation

Slots
~~~~~

Slots 0 to 6 take their doorbells from the register block and slot 7 takes
them from escalation. A doorbell on a busy slot is dropped here and logged by
the register block. A slot moves through these states:

- walk, from the cycle after the doorbell until its lap ends;
- send, while its request waits in the output register for the transmit
  builder;
- wait, until the answer with its sequence number or the request timeout;
- post, until the completion writer takes its entry.

An unknown function, a doorbell while fatal and an Abort Task or Query Task
that found nothing go straight to post. The result is applied to the tags in
the first post cycle: the scope is released, success of an aborting function
answers every scoped open tag with ``AnsAborted``, and failure, Reject or
timeout marks the scoped tags with lost traffic expired and restarts the
timer of the others.

The transmit builder and the RTT engine decide a drop on a copy of the
aborting flag that is one or more cycles old, so their report can arrive
after the scope is released. Every dropped command, discarded grant or RTT
dropped as aborting on an open tag is therefore lost traffic, and one that
finds the tag outside every aborting scope marks it expired at once.

Clearing CTRL.ENABLE frees every sequence number that a timed-out request
holds in an idle slot, at the same point that clears FATAL.

The requests and the entries of all slots pass through one output register
each, loaded from the lowest-numbered waiting slot. ``cmd_hold_o`` is the OR of
the software doorbells, of slot 7 being able to ring, and of every slot in
walk or send. A doorbell that is refused, or a ring that is cancelled because
its tag has ended, holds commands for one spare cycle, which keeps the accept
and own-tag decodes off the transmit builder's command pick.

The next sequence number is the lowest free number above the current one, or
else the lowest free number. Both searches are prefix ORs over the 32 bits of
the free set, with no rotate and no adder, and the choice is registered. The
set of numbers above the current one is a register too, one cycle behind the
current number. The choice is one cycle old at a doorbell and the set two.
This is safe because the current number changes only at an accept, a number
is only taken by the slot's own timeout, and the slot is busy for at least
two cycles after either.
A number freed by a late answer in the cycle before a doorbell is missed by
the search, so it is compared with the search result and taken when it comes
first after the current number.

Walk
~~~~

One pointer steps one tag per cycle while any slot still has tags to read in
its lap. The walk runs in three stages:

1. The pointer selects the tag's live and answered flags and its walk fields
   into registers.
2. Every walking slot compares them against its criteria.
3. The hits are written to the scope bits of a tag that is still live and
   unanswered in that cycle.

The sent flag is read only in stage 3, including a ``cmd_sent`` event of the
same cycle, so a command offered while its tag is in the pipeline is still
scoped. A slot that joins mid-pass starts at the current pointer and counts
NumTags reads, then two more cycles for the pipeline to drain. The lap ends 259
cycles after the doorbell at 256 tags, whatever the number of walking slots.

The Abort Task and Query Task target is kept by the slot at write-back
together with its LUN byte, which the request carries. The slot takes it only
if the tag is still open in the write-back cycle, the same test as the scope
write, so a target answered inside the pipeline ends the request with outcome
2. Escalation adds one
more criterion to slot 7, its own tag, which is scoped whether sent or not.

Command timer
~~~~~~~~~~~~~

A prescaler gives a tick every TICK cycles and a 16-bit tick count. Each tag
stores the count at allocation and at a restart, and is armed until it is
answered or reported. The sweeper reads one stamp per cycle and reports the
tag two cycles later if more than CMD_TIMEOUT ticks have passed. The sweep
position is a one-hot ring, and the read and report stages sit one and two
places behind it, so every tag checks its own restart and stop bits and no
per-tag register waits on a 256-way select. The compare stage subtracts the
stamp from the count and from a limit (the count less CMD_TIMEOUT + 1, made a
cycle ahead), and only the top bits of the two differences are read. The
limit is summed from the count and from the count plus one side by side, and
the tick picks one of the two sums. Whether CMD_TIMEOUT is 0 is registered
in the same cycle as the limit, so a write of CMD_TIMEOUT reaches the compare
one cycle later as a whole. A limit made from 0 passes every stamp older than
one tick, so a zero check of the new value beside it would expire a young tag
in the cycle the timeout is raised from 0. A restart while the old stamp is
still in the sweeper cancels that read. A reallocated tag needs no cancel of
its own, because a tag is stopped while it is not live, and leaving the
allocation out of the cancel keeps the allocation inputs off the report. The
report sets the expired flag and goes to the error log in the same cycle, and
0x44 is recorded on the tag a cycle later if the tag has no error yet. A lap takes NumTags cycles, so at the
smallest TICK the sweep and its pipeline add at most three cycles past
CMD_TIMEOUT + 2 ticks.

The tag's error register is written one cycle after its event for every
source: the descriptor error of an allocation, the tag errors of the receive
parser, the DMA and the RTT engine, and the timer. The events are registered
first with each tag split into two one-hot halves, which keeps the input tag
decodes off the 256 error registers. The common delay keeps the first error
of a tag the same, and the retire fields read the error that each tag will
hold next, so a pick in the cycle of the write still sees it.

The tick count wraps every 65,536 ticks, and a tag can stay armed far longer
while CMD_TIMEOUT is 0. Each tag therefore has an aged bit, which the sweeper
sets when it finds the difference at 32,768 ticks or more, and which the next
allocation or restart clears. An aged tag counts as past any timeout, because
CMD_TIMEOUT is at most 32,767. A lap takes at most 256 ticks, so the bit is
always set long before the difference wraps, and a timeout raised from 0 on a
long-lived command expires it at the next sweep.

Retire picker
~~~~~~~~~~~~~

The picker splits the tags into groups of 16. In the first stage each group
finds a candidate round-robin and registers it with a one-hot copy. In the
second stage an arbiter over the groups' registered candidates picks one, and
the pick is made only if that candidate is still ready in the same cycle. A
candidate that has left the ready set costs one cycle, and its group offers a
fresh one in the next. The group mask moves past a candidate only when it is
picked and is loaded from the registered copy. The DMA busy and grant held
inputs arrive late in the cycle, so they reach only the candidate registers
and the final check. Each group takes its own pick from its grant and its own
ready check, because the grant is one-hot, so the OR of all groups' checks
drives only the arbiter's pointer.

We tried a copy of the busy bits one cycle old at the picker. It is safe,
because busy never rises for a ready tag, but a tag then retires one cycle
after its busy bit falls, and the retire proof found a tag waiting past its
9-cycle bound. The picker reads the busy bits in the cycle they change.

Each group searches its masked and its plain ready bits side by side and
selects between the two results last. The candidate is registered one-hot
with the bits above it, and its index is encoded from the one-hot register
when the pick is read. The cancel of a candidate equal to the pick compares
the ready bits against those two registers, so it needs no search of its own.

Escalation
~~~~~~~~~~

The escalation picker is a second instance of the retire picker over the
expired, live and unanswered tags. It takes a tag only while slot 7 and the
ladder are idle and the engine is not fatal. The ladder starts at Abort Task
for a SCSI command and at Target Reset for a Query or NOP OUT. After each
result it reads the tag's slot 7 scope bit and answered flag in the result
cycle, before the scope is released, and steps up only after a failure,
Reject or timeout with the tag still in scope and unanswered. The ladder
keeps a one-hot copy of its tag for these checks and for the open check
before each doorbell, so no select on the tag number sits in front of the
slot.

While the ladder holds a tag, a sticky mark records that the tag was answered
or freed. The tag number can then belong to another command, so the ladder
ends with no further request and its own-tag criterion is dropped from a walk
in progress.

A failed Target Reset with the tag still open declares the device lost, and
so does a step that finds every sequence number of slot 7 held by a timed-out
request. This step posts no entry and ends the ladder. The verdict is applied
in the next cycle: every open tag is answered with ``AnsDeviceLost``, every
slot in walk, send or wait ends with outcome 5 and posts its entry, and 0x43
is logged. A slot in send keeps its request offered until it is taken, so the
handshake holds, and ends then.

Error events
~~~~~~~~~~~~

Recovery sends these events to the register block as source 6:

.. list-table::
   :header-rows: 1

   * - Code
     - Tag field
     - Raised by
   * - 0x42
     - slot number, tag valid 0
     - request timeout of a slot
   * - 0x43
     - 0, tag valid 0
     - device-lost verdict
   * - 0x44
     - the tag, tag valid 1
     - command timeout

A command timeout goes out in its own cycle. Request timeouts and the
device-lost verdict wait in pending bits behind it, because the sweeper
reports at most one tag per cycle.

What was run
~~~~~~~~~~~~

The unit testbench in ``dv/unit/tm`` drives the unit alone at 256 tags with
directed cases: a Logical Unit Reset over a full table, seven slots joining
one walk, Abort Task races, a failed abort after a dropped RTT, request
timeouts with late answers, the full ladder to the fatal state, a failed
Target Reset that ends the ladder because its tag was answered meanwhile,
unknown functions and Rejects, CMD_TIMEOUT raised from 0 over a full table of
young commands, and 80 requests on one slot whose sequence numbers are checked
against the rule across wraps, timeouts and late answers.
The top-level task management tests are listed in the test plan.

The DMA busy and grant held inputs reach the retire picker's candidate
registers in the same cycle, through the ready AND and the 16-way search of a
group. The retire proof's bound of 9 cycles has no spare cycle for a register
on them. Inside the engine they come from registers of the DMA and the
receive parser in a few gates, and the whole-design run has them well inside
the clock. Against the 30% port budget of a unit laid out alone they are the
unit's deepest input paths.

Query write data
----------------

A Query write carries its data in the request, so the transmit builder sends
it as a Data Out segment behind a Query Request header. The data path is the
one that Data Out already uses.

- The command unit moves the Query write from the head of its context FIFO
  into a one-entry park, with the header built and the data segment length
  set to the expected length. Commands and NOP OUTs behind it go on.
- The park raises a local grant (tag, offset 0, the expected length) to the
  RTT engine, which takes it ahead of the receive parser's grants into the
  same 32-entry grant queue. A second Query write waits at the FIFO head
  until the park is free.
- The RTT engine cuts the local grant as one segment whatever DOUT_SEG is now,
  reads it through the DMA and offers it marked ``query`` when its first beat
  arrives. Its last beat raises no ``grant_done``, because the receive
  parser never counted it.
- The packet arbiter treats the record as a command. It reads the tag's drop
  bit one cycle ahead, waits while ``cmd_hold`` is set, and picks only when
  the first header beat goes straight to the link, so ``cmd_sent`` comes in
  the first cycle the beat is offered. The parked header replaces the Data Out
  header and the beats follow.

A Query write that is not sent still comes back through the segment channel,
so the park, ``cmd_done`` and the local answer all follow one order:

.. list-table::
   :header-rows: 1

   * - Case
     - RTT engine
     - Transmit builder
   * - tag aborting or answered before the segment opens
     - ``discard`` record, no read
     - ``cmd_done`` with ``dropped``
   * - tag aborting or answered after the read started
     - reads drained, ``discard`` record
     - ``cmd_done`` with ``dropped``
   * - read error before the segment is offered
     - reads drained, ``discard`` and ``read_failed``
     - ``cmd_done`` and an answer with response 0x83, unless the tag is
       already answered
   * - tag aborting or answered while the offer waits for the builder
     - beats sent as usual
     - beats taken and not sent, ``cmd_done`` with ``dropped``
   * - read error after the offer
     - beats padded with zeros, 0x24 logged
     - packet sent

The read error keeps the DMA's 0x20 as the tag's first error, so the entry
shows error 0x20 and response 0x83. The builder reports a drop or a failure
only while no command's last beat sits in the output register and the head is
not being dropped, so the three sources of ``cmd_done`` never meet.

The proofs of the RTT engine and the transmit builder take the local grant as
one more grant. The segment proof (``seg_fetch``) lets it arrive next to the
receive parser's grants and checks that every watched byte is still cut once
and only inside a grant. The offer proof (``seg_offer``) counts a discard
record as no offer. The transmit proof (``tx_bytes``) follows the bytes of a
Query Request as those of a Data Out packet at offset 0 and proves that a
dropped Query write sends none of them. All three hold by k-induction, and
their covers reach a Query segment, a discard record, a Query Request data
byte on the link and the beats of a dropped Query write.

These cuts keep late control signals off wide paths of the transmit side:

- The packet turns use a registered copy of ``cmd_hold``, and only the picks
  see the live one, so the header and beat muxes do not wait for it. A rising
  hold costs one idle cycle.
- The RTT buffer offers a segment only when its offer register is empty, so
  the transmit pick does not reach the buffer reader. The previous segment is
  still streaming when it is taken, so no cycle is lost while data flows.
- A local grant always passes through the grant queue, so its select stays
  off the cursor adders.
- The grant load sums are formed for the queue head and for a direct grant
  apart, and the head valid flag only picks one of them.
- Both outcomes of the buffer space update carry a keep attribute, because
  synthesis otherwise folds the issue select into the subtraction.
- The tag decode and the stop lookup of the cursor read their own copies of
  the grant tag, so the lost-grant report does not share their load.
- A drop in the RTT buffer sets its end slot while the reader is idle. The
  sum of the read pointer and the slots left to drop holds still during the
  drop, so each drop step only selects the end slot or the commit pointer.

Scatter-gather DMA
------------------

The DMA serves Data In, response buffer writes, Data Out reads, descriptor and
list reads and completion entries over the one AXI4 manager port. Data In and
Data Out each have a cursor that walks the tag's scatter list from a per-tag
cursor table and cuts the transfer into chunks inside one entry and one
256-byte line.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mo_dma``
     - error arbiter, dead flags, per-tag busy counts, wiring
   * - ``mo_dma_list``
     - allocation queue, list group reads, list cache of 8 entries per tag,
       command release
   * - ``mo_dma_cursor``
     - static and cursor tables, chunk cutting, list fault checks, and on the
       Data In side the response buffer and the background walk
   * - ``mo_dma_din``
     - Data In intake, byte realigner, write buffer, burst hand-off
   * - ``mo_dma_dout``
     - Data Out read planning, read buffer, row pick and packer
   * - ``mo_dma_axi_rd``, ``mo_dma_axi_wr``
     - AR, R, AW, W and B channels with their ID tables

Allocation stage
~~~~~~~~~~~~~~~~

The allocation handshake reaches the DMA late in the cycle, and the decode of
its tag fans out to every per-tag flag. We therefore register the allocation
at the DMA's input before any decode. The list prefetch, each cursor, the dead
and reported flags and the busy output each take their own copy of that
register, so no copy drives more than one set of tag decoders. The list read
decision (a nonzero length and entry count, a read or write, and the device
not lost) is formed from the handshake cycle, as recovery sees it, and
registered with the copy.

Every consumer now sees the allocation one cycle after the handshake. We
checked the first events of a tag against that cycle:

- A list read, a Data In, a response buffer write and a Data Out request all
  follow the command's release from the list prefetch, which the allocation
  must reach first.
- A tag can be allocated again in the cycle after its free. Its old command
  retired with busy low, so nothing of it is left to set a flag that the new
  allocation clears a cycle later.
- The list wait bit is set a cycle later than before. In that cycle the
  registered allocation holds the busy bit itself, so busy still rises in the
  cycle after the handshake, and a device lost verdict right after the
  allocation finds it up. The busy copy holds the tag decoded into two
  one-hot halves of 16 bits, with the valid bit in the upper half, so each
  tag's busy bit needs a single AND gate and no copy bit drives all 256 tags.

The allocation queue of the list prefetch offers ready only while it has room
for the registered allocation and one more, so the allocator is never told
ready for an allocation that the queue cannot hold.

Tag errors
~~~~~~~~~~

Every DMA error on a tag sets its dead flag, which stops the tag's data in
both cursors and in the Data Out row pick. AXI errors on data and list reads
and on data writes (0x20, 0x21) also set a second flag, which the Data In
cursor reads for response buffer writes alone. A scatter list fault (0x25)
therefore stops the tag's data, but its response buffer is still written.

Cut Data In
~~~~~~~~~~~

A Data In packet that ends before its declared length still moves the
expected offset by its full length, so the cursor must pass over the bytes
that never came. The cut request stops once no more than the missing bytes
are left, and the rest is stored as a skip count in the tag's cursor entry.
The receive stream is then held for the burst in flight only. The tag's next
request passes over the skip before its own bytes.

A list fault under the skipped bytes (an entry of length 0, or data beyond the
last entry) must be reported even when no later packet comes. We keep a
pending bit per tag that is set while its skip is nonzero, and a pointer scans
the bits one tag per cycle. A hit starts a background walk when the cursor is
idle and no request waits, or after the hit has waited behind three requests.
The walk makes no chunks and no busy events. After its first step, or at once
while it waits for list entries, it gives the cursor back to a waiting request
and leaves the rest in the skip. The pending bit is ORed into the tag's busy
bit, so the fault is logged (0x25) before the tag can retire. The cut itself
was logged earlier by the receive parser (0x15), and that stays the command's
error code.

List wait
~~~~~~~~~

The first list read of a tag can wait a long time. The allocation queue of the
list prefetch holds four tags, and its head waits while all four release slots
are reserved, by released commands that the transmit builder has not taken or
by first group reads still outstanding. Behind slow list reads a tag waits
there for thousands of cycles, and recovery can answer it meanwhile (an Abort
Task that finds it unsent, or device lost). Its busy bit must not rise after
that answer, because the retire proof assumes it never does.

We keep a wait bit per tag, set at allocation when the list must be read and
cleared at the first group read, where the pending count takes over. The bit
is ORed into the busy bit, so busy is already up when such an answer comes and
the tag retires only after its list read has landed. A command allocated while
the device is lost is answered at allocation, so its list is not read and it
goes straight to the release queue, where the transmit builder drops it.

A Data Out segment that has started when its tag is answered still finishes,
and its 512-byte reads go on through the Data Out cursor. When a read crosses
the end of a cached group, the cursor releases the group and a refill read is
counted for the tag after the answer. With short entries this happens on
almost every read. The receive parser's grant held bit is therefore ORed into
the DMA busy bit. The grant stays held until the segment's last beat has left
or its reads have drained, and a cursor releases a group before it cuts the
chunks of the entry that follows, so every refill of the segment is counted
while busy is already up. Recovery waits for the grant anyway, so no retire
decision changes.

The local grant of a Query write is not counted by the receive parser, so the
transmit builder keeps the Query's tag open from the park to its command done
event, in one of two slots (one Query can stream while the next is parked).
The DMA registers the open tags into a per-tag bit that is also ORed into
busy. It rises a cycle after the park, long before the first read, and falls
a cycle after the request's last beat, after which no read of its data
starts. A Query Response that arrives while the data is still read
(``query_write_early_answer``) therefore leaves busy up until the reads end.

Timing
~~~~~~

These stages were added or moved to meet 600 MHz:

- The strobe of a whole Data In row is registered with the row, and a cut
  boundary only clears the bytes past it, so the decode of the row size stays
  off the buffer write data. (Registering the buffer write instead added a
  cycle to Data In and moved Data Out reads late in the busy write latency
  test, so it was not kept.)
- The beat ready of the Data In intake comes from a room flag compared a cycle
  ahead from the next hold count, like the row check. The header queues no
  longer wait on the hold count.
- The list fetcher increments bits 63:32 of the list address in two 16-bit
  parts, formed from flip-flops while the low part is added.
- The Data Out row pick reads the valid and error flags of its row from
  registers. They are looked up a cycle ahead for the three rows the pick can
  move to (the same row, the next row and the next chunk's first row).
- The Data Out row pick reads the dead flag of its tag from a register looked
  up a cycle ahead. A flag set in that cycle is missed, and the second report
  it can cause is dropped by the error arbiter, which passes only the first
  report of a tag.
- The Data Out row pick registers the room of its row and whether the rest
  of the chunk fits in that row, at each load and step. The chunk end and the
  plan queue pop then wait only for the pick handshake.
- The read channel shifts the first beat of each Data Out read down to the
  chunk's first byte before the beat is stored, using a lane kept in the read
  ID table. The packer then only masks a row, with a byte mask registered at
  the pick, and shifts it into the hold register.
- AW leaves the write channel from two output slots, so the AW ready does
  not reach the burst handshake of the Data In path.
- The next row of the pick has its own register beside ``rd_row_q``, so the
  lookup of its flags needs no increment.
- The Data In packet end is formed from registers and the beat, not from the
  beat handshake, which fans out to the whole hold register.
- The Data In hold shifter reads its own copy of the hold count. The copy
  carries a keep attribute because synthesis would otherwise join the two
  registers, and the shift fan-out would be back on the count compares.
- The Data In row check is compared for every count the next cycle can
  hold (no row, next row, new chunk, each with or without a beat). The row
  and beat handshakes only pick one of the results.
- The Data In hold register shifts the held bytes and the beat apart. The
  beat is placed directly where it lands after the row leaves, so it passes
  through one shifter. The boundary compare, the whole-row beat position and
  the shift amounts are registered a cycle ahead, and ``beyond_q`` counts the
  bytes past a boundary so that no count waits for the row size select.
- The Data In buffer row counts and the burst queue room step by selecting
  values formed from registers, with flags for a count of zero.
- The Data In row handshake is a register, loaded from the next state of
  each of its terms (chunk valid, drop, row check, boundary, buffer room and
  burst queue room).
- The list cache reads the address of a registered port pick in every cycle,
  so the cursors' entry requests, which wait on their dead flag lookups, only
  gate the grant. A request from the port that is not picked waits one cycle.
  An idle pick returns to the Data Out cursor.
- The cursor increments bits 63:32 of its address in two 16-bit parts.
- No stage was added on the way from the RTT to the Data Out header.
- The allocation is registered at the input (Allocation stage above).
- The list prefetch takes a finished group read a cycle after the read
  channel reports it, so the R data path no longer reaches the release queue,
  the allocation queue pop or the pending counts. The first command release
  after a list read comes one cycle later.
- The beats of a list read are registered when the read is taken, and the
  entries left are lowered from that register in the next state, so the beat
  compare and the subtraction fall in different cycles.

What was run
~~~~~~~~~~~~

The unit testbench in ``dv/unit/dma`` drives the DMA alone against a memory
model with random latency, ready and R interleaving, and checks every write,
read and tag error against the scatter lists it built.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``dma_random``
     - random reads, writes and non-data commands with list, data and
       descriptor faults, and a reset in mid-traffic
   * - ``dma_cut``
     - a 32 KiB Data In cut short after 8 bytes while another read streams,
       then random traffic with 30% of Data In packets cut
   * - ``dma_cut_list``
     - eight reads whose last packet is cut above a list fault, each of
       which must report 0x25 once before busy falls, then random traffic
       with cuts over list faults
   * - ``dma_walk_yield``
     - a Data In cut where its request waits for a slow group read, so the
       background walk over the missing bytes waits too. The next read's
       packet may stall at most 16 cycles, because the walk must hand the
       cursor back at once
   * - ``dma_high_addr``
     - lists and buffers that cross 4 GiB and 256 TiB lines
   * - ``dma_perf``
     - Data Out latency, receive stall and Data Out rate at 150 cycles of
       memory latency
   * - ``dma_dout_answer``
     - write segments of 4 to 12 KiB over entries of 1 to 64 bytes, read in
       512-byte requests with the grant held, each tag answered after one of
       its first four requests, alone and beside random traffic. It fails if
       the busy bit of an answered tag rises or a list read starts for one
       whose busy has fallen

The allocation is registered at the DMA input, so no tag decode waits on the
allocator's output. The Data In beats (``din_beat_i``) still reach the hold
register and the length queue in the cycle they arrive, which holds inside
the engine but is the unit's deepest input path against the 30% port budget
of a unit laid out alone.

Write latency budget
--------------------

The first Data Out beat of a grant must leave within the memory latency plus 24
cycles of the RTT's last beat. We count the engine's own part in two pieces:
from the RTT's last beat on the link to the AR handshake of the read that holds
the grant's first byte, and from that read's first R beat to the first header
beat of the Data Out UPIU on the link. Each stage below is one register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Cycles
   * - Receive checks and grant
     - receive parser
     - 3
   * - Grant loaded into the cursor (an idle engine skips the grant queue)
     - RTT engine
     - 1
   * - Segment opened and read request registered
     - RTT engine
     - 1
   * - Cursor table read
     - DMA
     - 1
   * - Cursor loaded
     - DMA
     - 1
   * - Scatter entry read, when the cursor sits at an entry end (one more
       when the Data In cursor asked for an entry in the cycle before)
     - DMA
     - 2
   * - Chunk registered
     - DMA
     - 1
   * - AR registered
     - DMA
     - 1
   * - **RTT to AR**
     -
     - **11**
   * - R beat registered
     - DMA
     - 1
   * - Row picked from the landing beat, bypassing the read buffer
     - DMA
     - 1
   * - Packer hold register (one more when the read starts inside a beat)
     - DMA
     - 1 or 2
   * - Packed beat registered
     - DMA
     - 1
   * - Segment offered on its first beat
     - RTT engine
     - 1
   * - Packet pick, first header beat registered on the link
     - transmit builder
     - 1
   * - **R to header**
     -
     - **6 or 7**
   * - **Total, against 24**
     -
     - **17 or 18**

The budget leaves 6 cycles of margin. The entry read is always needed for the
first grant of a tag and whenever the previous grant ended on an entry end, so
it is counted.

We removed stages rather than shortening them:

- A grant that finds the RTT engine idle and its queue empty loads the cursor
  directly, and the first read request leaves in the next cycle.
- A segment is offered to the transmit builder when its first packed beat
  arrives from the DMA. The header takes four link beats, so the rest of the
  data is buffered before it is needed, and a stall inside the packet is legal.
- The read beat that the row pick is waiting for goes straight into the packer
  instead of through the read buffer.
- The segment offset and remainder of a grant are kept one segment ahead, so no
  32-bit add or compare sits between the grant and the read request.

The RTT engine meets 600 MHz with no stage added to this budget:

- The stop flag of the grant in the cursor is a register. It is loaded from
  the next state of the stop vector, for the grant being loaded or the one
  kept, so it always equals the stop bit of the current tag and a stop takes
  effect at the same segment boundary as before.
- A grant load and a segment step write their sums to separate registers,
  with a registered flag to select between them. The open and load decisions
  only enable registers and never steer an adder.
- The buffer slots of the next request are registered with the segment length
  and the segment remainder, so the space check and the space update start
  from flip-flops.

Descriptor, list and completion traffic must not delay a Data Out read:

- Data Out reads win the AR port over descriptor and list reads.
- Ten of the 16 read IDs belong to Data Out reads, so a full set of descriptor
  and list reads never blocks one. The plan queue of the Data Out read path
  holds ten chunks beside the one in the row pick, so all ten IDs can be in
  flight together.
- After the first read of a Data Out request, AR stays idle for three cycles.
  Read data of different IDs may interleave beat by beat, and the gap lets the
  first beats of that read return before a later read is due.

Response traffic must not hold the RTT in the receive parser:

- An RTT behind an answer waits until the DMA has taken the answer's response
  buffer beats. When many answers arrive close together, their response buffer
  bursts and completion entries keep all 16 writes outstanding for a whole
  write latency, and later bursts wait for a write ID.
- The AXI write channel therefore queues 16 bursts ahead of the write ID
  table, beside the 8 held in the Data In path. A burst waiting for an ID no
  longer stops the Data In intake, so the answers ahead of an RTT are taken
  from the receive parser at link rate while their writes wait.
- Data and response buffer bursts take AW ahead of completion entries, which
  only wait in the completion writer. An entry passed over eight times takes
  the next turn, so entries are never starved.
- Without the burst queue, ``perf_write_latency_busy`` seed 3 out of order
  held an RTT in the receive parser for 76 cycles (254 cycles in all) with 16
  writes outstanding.

Read data can still wait behind older reads that the memory returns first, and
a segment waits for a packet that the transmit builder has already started.
Neither wait is part of the budget above.

The top-level tests measure the RTT's last beat to the header's first beat
against the memory latency seen at the AXI port (151 cycles) plus 24, seed 1
out of order and seed 2 in order:

.. list-table::
   :header-rows: 1

   * - Test
     - Out of order
     - In order
     - Target
   * - ``perf_write_latency_q1``
     - 172
     - 169
     - 175
   * - ``perf_write_latency_q32``
     - 171
     - 172
     - 175
   * - ``perf_write_latency_busy``
     - 171
     - 171
     - 175

The shortest RTT takes 168 cycles in every test. We also run
``perf_write_latency_busy`` at seeds 3 to 6 in both orders, where it measures
171 to 174 cycles. Its engine part (RTT to the read's AR, plus the first R
beat to the header) is at most 23 cycles, at seed 3 in order.
