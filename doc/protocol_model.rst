Protocol models
===============

The tag protocol and the recovery pipeline that reads and writes it were
model-checked in Murphi before the task management and recovery RTL was
written. There are two models of the engine in ``dv/model``. The message
model (``tag_protocol.m``) has the engine and one device exchange UPIUs. The
pipeline model (``recovery_pipeline.m``) steps the receive table, the
recovery flags, the walk, the retire picker and the transmit hold cycle by
cycle. The link block has a model of its own (``link_protocol.m``, see Link
protocol model below). All of them are checked with rumur by ``make model``
in ``dv/model``, which runs outside CI.

Each model carries a constant for every rule it had to settle (``FIX_...``).
The files hold the rules the engine must follow. ``make counterexamples``
clears one constant at a time, expects the verifier to fail, and keeps the
trace that the rule's directed test reproduces in the testbench.

Message model
-------------

The engine side holds, per tag, the lifecycle flags of recovery (live, sent,
answered, expired, lost traffic, one scope bit per slot), the kind and LUN,
the outstanding grant count and next grant offset of the receive table, the
transmit builder's command entry and the DMA's list read. A shared grant
table is served in arrival order, one Data Out segment at a time. Task
management has a software slot (slot 0) and the escalation slot (slot 7).
At this level a walk is one atomic step, and the command hold lasts from the
walk to the request leaving. The escalation ladder runs Abort Task, LU Reset,
Target Reset and then the device-lost verdict. Command and request timeouts
are events that may fire at any time while they are armed, because a slow
device can't be told from a silent one.

The device keeps a task per tag. A read sends one Data In and a Response. A
write grants its segments by RTT, one at a time or all at once, and answers
once every segment has arrived. Any SCSI task may also be answered early with
CHECK CONDITION. A task management request takes effect when the device takes
it. Its answer follows later as success, failure or Reject, or never comes.
In one run the device may also send one answer of the wrong kind.

Device traffic runs through a FIFO of two messages. Engine traffic reaches
the device at once. Delaying it would add no behaviour, because the device
acts on nothing it has not received and the engine sees nothing the device
does until it crosses the FIFO.

A message that the receiving state does not expect is an error. The checks
are:

- A tag is never allocated while the device has a task for it or traffic for
  it is in flight, or while the transmit builder or a list read still holds
  it.
- Data Out lies inside an open grant and each segment arrives once. No Data
  Out is sent after the engine has seen the command's answer.
- A descriptor read returns the descriptor software wrote for that slot.
- An escalation step is taken only for a tag that is still live and
  unanswered.
- A task management answer is applied only to the request it answers.
- Every run ends with every tag retired and every slot idle. On the
  descriptor run every reachable state can still reach that end (liveness).

.. list-table:: Message model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Tags
     - 2
   * - LUNs
     - 2 (symmetric)
   * - Grant table entries
     - 2, with up to 2 grants per tag
   * - Slots
     - slot 0 (software) and slot 7 (escalation)
   * - Write length
     - 1 segment, 2 on the descriptor run
   * - SQ depth
     - 2 entries, pointers with a wrap bit
   * - Commands per run
     - 3, so one tag is reused
   * - Software requests per run
     - 1

The model runs in three configurations, because all of it at once did not
finish in five minutes (over 60 million states).

.. list-table:: Message model runs
   :header-rows: 1

   * - Run
     - Contents
   * - ``tag_software``
     - SCSI writes and Query commands, software Abort Task, Query Task and LU
       Reset, no command timeouts. Escalation still runs for a tag that lost
       traffic. A run may end with unanswered tags left to escalation, never
       with an answered one.
   * - ``tag_escalation``
     - the same commands with command timeouts and the full ladder, no
       software requests
   * - ``tag_descriptors``
     - the SQ front end (software writes, out-of-order descriptor reads,
       reported head), reads, two-segment writes, Query and the wrong-kind
       answer, no task management, liveness checked

Pipeline model
--------------

One rule is one clock cycle. Its inputs are the receive stream (a new packet
by type and tag, the next beat, or nothing), transmit ready, and at most one
event: an allocation, an expiry report from the sweeper, a software doorbell
or the completion write response. Everything else follows the registers of
the microarchitecture.

- Receive. A header takes two beats. The receive table (next grant offset) is
  read at beat 0, the check stage runs in the cycle after the last beat and
  the write-back one cycle later, so a back-to-back header of the same tag is
  looked up before the write lands. The check stage reads the live, answered
  and aborting flags, issues the grant and raises the grant count. An RTT's
  last beat waits for a free grant entry.
- Recovery flags. Events from the parser, the transmit builder, the walk,
  task management answers and the completion writer merge into one update
  per cycle.
- Walk. One pointer steps one tag per cycle while any slot walks. A slot
  joins at the current position and leaves after one lap, then queues its
  request. New Command packets are held from the doorbell until the request
  has gone.
- Transmit. Packets take two beats. Task management goes first, then Data Out
  and Command alternate. Grants of an aborting or answered tag are discarded
  at the next segment boundary, and an unsent command of such a tag is
  dropped.
- Retire. Two-stage round-robin picker, one completion writer with a write
  response of any delay, free at the response.
- Device. Tracks which commands it has taken, its grants and its answers, and
  applies Abort Task and LU Reset when it takes the request.

The checks are that a healthy RTT is never dropped, that a tag is linked for
completion once, that no Data Out is sent after the engine saw the answer,
that the device never aborts a command outside the walk's scope, that an
expiry report or lost traffic always leaves the tag expired, aborting or
answered, that a slot never waits for another slot's lap, that no tag is
freed while the transmit side holds it, and that every run ends with every
tag retired and every slot idle (a cycle in which no input changes the state
is a deadlock).

.. list-table:: Pipeline model runs
   :header-rows: 1

   * - Run
     - Contents
   * - ``pipe_receive``
     - two tags, two-segment writes, RTTs and Responses, grant table,
       Data Out, retire picker, no task management
   * - ``pipe_recovery``
     - two tags, one-segment writes, software LU Reset, expiry and the
       escalation Abort Task, the walk, the transmit hold

Results
-------

``make model`` on the development machine (8 hardware threads, all used by
the verifier):

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time (s)
     - Result
   * - ``tag_software``
     - 9,128,883
     - 120
     - pass
   * - ``tag_escalation``
     - 6,834,715
     - 49
     - pass
   * - ``tag_descriptors``
     - 182,619
     - 5
     - pass
   * - ``pipe_receive``
     - 3,056
     - under 1
     - pass
   * - ``pipe_recovery``
     - 1,747,113
     - 37
     - pass

Each run has a limit of 300 seconds. The verifier uses every hardware
thread, so a machine with fewer threads or other load takes longer. With
another verifier running beside it the slowest run took 160 seconds.

What the models leave out
-------------------------

- Slots 1 to 6, Clear Task Set (the same as LU Reset at this level), NOP OUT
  (Query stands for every non-SCSI kind), software Target Reset and the
  device's Reject of a Command (it behaves as an early answer).
- Payload bytes, offsets past the expected length, malformed packets, AXI
  errors and the response buffer. The receive checks table covers them in
  simulation. The ordering of data writes against the completion entry is not
  modelled, because the answer and the busy count are one atomic step here.
- Recovery after the device-lost verdict. The engine stays halted, because
  re-enabling needs a link and device reset that the engine doesn't own.
- Livelock. Outside the descriptor run a run that cycles for ever (a device
  that fails every Abort Task) is not flagged, only a state from which
  nothing can move.
- In the pipeline model, Data In (it shares the forwarding path of the RTT),
  tag reuse (each tag is allocated once, so runs end), the ladder past Abort
  Task, software Abort Task in the recovery run, receive stalls inside a
  packet and transmit stalls outside Command packets. Tag t sits on LUN t.
  The retire hold on a command entry is never exercised there, because the
  entry of an aborting or answered tag is always dropped first, so rule 6 is
  checked by the message model alone.

Rules
-----

The models needed these rules. Rules 1 to 9 answer a second design review,
the rest were found or settled while writing the models.

1. A Reject whose rejected transaction type is a Task Management Request
   names a slot, not a command. It ends that slot with a non-success result
   and never touches the command tag with the same number.
2. Slots 0 to 6 have a request timeout, handled as a non-success result that
   releases the slot's scope. The device-lost verdict ends every busy slot.
3. The task tag of a Task Management Request carries the slot number in bits
   2:0 and a per-slot sequence number in bits 7:3. An answer or Reject whose
   sequence number belongs to a timed-out request is dropped and that request
   is forgotten. A slot takes a new request only with a sequence number that
   has no timed-out request outstanding. If none is free, a software doorbell
   is refused as busy and escalation declares the device lost.
4. LU Reset and Clear Task Set scope SCSI commands only. Abort Task and Query
   Task that name a Query or NOP OUT complete locally with not-found. Target
   Reset scopes every kind, and an expired Query or NOP OUT is escalated
   straight to Target Reset.
5. An answer whose type does not match the tag's kind is dropped with error
   0x16 and does not answer the tag.
6. A tag retires only when the transmit builder holds no command entry for it
   and no list read of it is outstanding, besides the other retire conditions.
7. The transmit builder drops an unsent command whose tag is aborting or
   already answered.
8. Escalation ends on a local not-found. After a non-success result, a Reject
   or a timeout it steps up only if the escalated tag is still in slot 7's
   scope and unanswered, read before the scope is released. This holds at the
   Target Reset step too, so the device is declared lost only for a tag that
   is still unanswered.
9. The SQ head reported in completion entries counts descriptors that have
   arrived, in queue order, never reads issued.
10. A command counts as sent from the cycle its first beat is offered on the
    transmit stream, because an offered beat can't be withdrawn.
11. After a non-success result a tag that lost traffic is marked expired at
    once. The other scoped tags restart their timer, and the restarted timer
    may report an expiry again.
12. An RTT for a tag that has lost traffic is dropped and the tag stays
    marked, because its grant offsets no longer line up.
13. A tag is aborting while any slot running Abort Task, LU Reset, Clear Task
    Set or Target Reset has it in scope. The mark is derived from the scope
    bits, so a result on one slot never clears another slot's abort.
14. A Query Task result, whatever it is, releases the scope and never answers
    the tag.
15. The receive check stage reads the live, answered and aborting flags, and
    the table value looked up at beat 0 is replaced by every write-back of the
    same tag until the check uses it.
16. The retire picker drops a first-stage candidate equal to the tag moving
    into the second stage or held there.
17. The device is assumed to take granted Data Out and task management
    requests without waiting for room on its own transmit side. The testbench
    device model must do so, or a full grant table can stall both streams.

Counterexamples
---------------

Every counterexample below is reproduced by ``make counterexamples``, which
clears the rule's constant and keeps the trace in the build folder.

.. list-table::
   :header-rows: 1

   * - Case
     - Trace
     - Rule
     - Directed test
   * - Reject of a TM request
     - LU Reset on slot 0 is rejected. The Reject is read as naming command
       tag 0, which is free, so it is unexpected traffic and slot 0 never
       ends. With tag 0 live it would complete a running command.
     - 1
     - ``tm_reject_names_slot``
   * - Software request never answered
     - The device loses an LU Reset on slot 0. The slot stays busy for ever
       and the run can't finish.
     - 2
     - ``tm_software_timeout``
   * - Late answer after a timeout
     - Escalation Abort Task times out and slot 7 sends LU Reset. The Abort
       Task's FUNCTION COMPLETE then arrives and is applied to the LU Reset.
     - 3
     - ``tm_stale_answer_after_timeout``
   * - Abort Task naming a Query
     - The device has no task to abort and answers FUNCTION COMPLETE. The
       Query completes as aborted and its tag is reused while its Query
       Response is still to come.
     - 4
     - ``tm_abort_targets_query_tag``
   * - Answer of the wrong kind
     - A Response arrives for a Query tag and completes it. The real Query
       Response then arrives for an answered tag.
     - 5
     - ``rx_answer_wrong_kind``
   * - Abort before the list read returns
     - Abort Task on a write whose list read is outstanding. FUNCTION COMPLETE
       answers the tag, it retires and is reallocated while the old list read
       and command entry are still held.
     - 6
     - ``tm_abort_unsent_command``
   * - Abort answered before the command is dropped
     - The same abort, with the list read returning after the answer. The
       scope is gone, the tag is no longer aborting, and its Command is sent
       for an answered tag.
     - 7
     - ``tm_abort_answered_unsent_command``
   * - Escalation after the answer
     - Escalation Abort Task times out and LU Reset is sent. The device
       answers the command with CHECK CONDITION, LU Reset times out, and the
       ladder steps up to Target Reset for an answered tag.
     - 8
     - ``esc_step_after_answer``
   * - SQ head from reads issued
     - Two descriptor reads are issued and a completion reports the head at
       the reads issued. Software rewrites a slot whose read has not returned.
     - 9
     - ``sq_head_out_of_order_fetch``
   * - Data Out after an early answer (message level)
     - The device grants a segment and answers CHECK CONDITION. The engine
       sends the Data Out after it has seen the answer.
     - DR-9
     - ``dout_grant_after_check_condition``
   * - Back-to-back RTTs
     - Two RTTs for one tag on consecutive headers. The second is looked up
       before the first write-back and is dropped as an offset error.
     - 15, DR-3
     - ``rx_back_to_back_rtt``
   * - Retire pick repeated
     - A tag is answered while the completion write is slow. Without the
       retiring flag it is picked again and linked twice.
     - 16, DR-1
     - ``cpl_single_pick_long_write``
   * - Grant queued at an early answer (cycle level)
     - An RTT is queued when CHECK CONDITION arrives, and its Data Out
       leaves after the answer.
     - DR-9
     - ``dout_early_answer_discards_grant``
   * - Failed Abort Task after lost traffic
     - Escalation Abort Task on an unsent command drops the command and the
       device fails the request. The tag resumes, and nothing will ever
       answer it.
     - 11, DR-7
     - ``tm_failed_abort_after_lost_traffic``
   * - Two expiries together
     - Two tags expire on consecutive cycles. Slot 7 takes the first and the
       second report is lost.
     - DR-8
     - ``esc_two_tags_expire_together``
   * - Command on the wire at an LU Reset
     - A Command packet is held by transmit ready low while the walk passes
       its tag. Counted as sent only at its last beat, it is left out of
       scope, and the device aborts it.
     - 10, DR-11
     - ``tm_lu_reset_command_on_wire``
   * - Command offered in the doorbell cycle
     - The arbiter offers a Command in the cycle the LU Reset doorbell
       arrives, with ready low. The walk reaches the tag before the first beat
       is accepted, so counting from the first accepted beat still leaves it
       out of scope.
     - 10
     - ``tm_lu_reset_command_offered``
   * - Walk queued behind another
     - LU Reset arrives during the escalation Abort Task walk and waits for
       its lap.
     - DR-12
     - ``tm_walk_join_mid_pass``

Second review
-------------

.. list-table::
   :header-rows: 1

   * - Case
     - Without the rule
     - Fixed by
   * - Reject of a TM request echoes the slot number
     - fails: completes the command tag of that number and leaves the slot
       busy
     - rule 1
   * - Unanswered software TM request
     - fails: the scope is held for ever
     - rules 2 and 3
   * - LU Reset and Clear Task Set scope, answer kind
     - fails: a Query is completed as aborted while the device still owes its
       answer, and an answer of the wrong kind completes a command
     - rules 4 and 5
   * - Retire with a command entry or list read held
     - fails: the tag is reused while the old command entry or list read is
       still in the engine
     - rules 6 and 7
   * - Escalation after the tag is answered
     - fails: steps up to a reset for an answered tag
     - rule 8
   * - SQ head in completion entries
     - fails when the head counts reads issued
     - rule 9

Link protocol model
-------------------

The link model (``link_protocol.m``) has two ``mo_link`` ends and one channel
per direction. It was written from the link-layer engine's interface
specification before the link RTL. One rule is one step of one end or of one
channel, and nothing is timed.

Each end keeps its link state and bring-up flags, the frame table (oldest
unacknowledged number, frames sent, frames taken and not yet sent), the
credit limit it was given and the charge so far, the running replay and its
count of replays without progress, and on the receive side the expected
number, the outstanding NAC, the pending AFC and NAC, the advertised limit and
the committed frames not yet delivered. A frame is one word in the channel,
and it carries its number, its packet flags and, as a ghost, its packet.
Control words carry the values of the step they are sent in.

- Upper sides. An end that is up takes a packet of one or two frames while the
  frame table has room, and the upper receive side takes committed frames at
  any time, so it may stall for as long as it likes.
- Sender. One step sends one word, picked in the specification's order. Not
  sending stands for the PHY holding ready low.
- Timers. The replay, INIT and NAC timers, the AFC timer and the AFC refresh
  are events that may fire whenever they are running. To keep the state count
  down, the INIT, NAC and refresh timers fire only once the words that the
  end sent before have left the channel.
- Channel. A word at the head arrives, is lost, or (for a frame) arrives as a
  frame in error. Losing a word anywhere in a FIFO looks the same to the
  receiver as losing it at the head. A corrupted control word is dropped like
  a lost one, and a frame with any bad or lost word is a frame in error, so
  a frame is never split in the model.
- Link control. An end that is down restarts at any time (automatic restart).
  A reset of either end may happen at any step, within a budget, and returns
  the end's phase number to 0 as the RTL does.
- Quiet time. Two ghost flags stand for time. The first INIT of an Init phase
  is marked, and the peer's words sent before that INIT has left the channel
  (arrived, been lost or been dropped) are stale while the end is in its
  quiet time. The end of the quiet time is a step of its own, enabled once the
  marked INIT has left and no stale word is left in the channel towards the
  end. This is what an ``INIT_TIMER`` within the specification's bound gives
  the RTL.

The checks are:

- Exactly once and in order. A packet is never delivered twice or after a
  later one, and a packet skipped within a session must have been discarded
  by a link down. A frame that starts a packet inside another one, or
  continues a packet that is not open, is a mixed packet.
- No overflow. A frame is never committed while the receive buffer is full,
  and the credit left at the sender never exceeds the receive buffer.
- No protocol error. Words are never corrupted unseen here, so an end that
  follows the rules never sees an AFC or NAC outside its window or a limit
  that moves back. One is reported as a failure, not taken as a link down.
- Bring-up. From every reachable state both ends can come up again once the
  channel stops losing words (liveness).
- Progress. From every reachable state both ends can reach a point where
  every packet taken has been delivered or discarded and every table, buffer
  and channel is empty (liveness). Together with the verifier's deadlock check
  this is the freedom from deadlock.

.. list-table:: Link model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Frame numbers
     - modulo 8
   * - Frame table and duplicate range
     - 3 frames, 2 on the two-way run
   * - Receive buffer
     - 2 frames, every frame one charge
   * - Credit limit
     - modulo 16
   * - Packets
     - 2 per sending end, 1 on the reset, two-way and bring-up runs
   * - Resets
     - none, 1 on the bring-up run and both ``link_reset`` runs, 2 on
       ``link_resets``
   * - Packet length
     - 1 or 2 frames, 1 on the two-way run
   * - Channel
     - 2 words in flight per direction
   * - ``REPLAY_LIMIT``
     - 1
   * - Init phase numbers
     - modulo 2

.. list-table:: Link model runs
   :header-rows: 1

   * - Run
     - Contents
   * - ``link_traffic``
     - end 0 sends, end 1 only acknowledges, no resets
   * - ``link_reset``
     - the same with one packet and one reset of either end at any step
   * - ``link_resets``
     - the same with two resets
   * - ``link_two_way``
     - both ends send one single-frame packet, window of 2, no resets
   * - ``link_bringup``
     - one packet, one reset, no AFC refresh, and only the bring-up liveness
       is checked
   * - ``link_reset_short_quiet``
     - ``link_reset`` with a quiet time that ends once the first INIT has
       left, as with an ``INIT_TIMER`` below its bound

The bring-up run leaves out the refresh because a refresh that may fire at
any time would bring up any peer that waits for an AFC, and hide the rules
that make bring-up converge on their own.

Link model results
~~~~~~~~~~~~~~~~~~

The link runs of ``make model`` with ``RUMUR='rumur --threads 2'``, so with
the verifier on 2 of the development machine's 8 hardware threads:

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time (s)
     - Result
   * - ``link_traffic``
     - 1,123,259
     - 26
     - pass
   * - ``link_reset``
     - 419,679
     - 9
     - pass
   * - ``link_resets``
     - 957,492
     - 26
     - pass
   * - ``link_two_way``
     - 335,031
     - 8
     - pass
   * - ``link_bringup``
     - 462,495
     - 8
     - pass
   * - ``link_reset_short_quiet``
     - 600,612
     - 14
     - pass

A reset run with two packets per end reached about 7 million states and ran
past the limit while proving liveness, and a two-way run with two-frame
packets ran past it too, so both were cut down to the sizes above.

What the link model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Time. No timer has a value, so the timer bounds, the 48-cycle replay start
  and the throughput targets are left to simulation. Because any timer may
  fire at any step, a single loss can already reach the replay limit, which
  the model allows as a link down. The quiet time is modelled by what it must
  achieve, so the ``INIT_TIMER`` bound itself (the peer's 39 cycles from an
  INIT at its receive port to the last word it had taken before) rests on the
  specification's reasoning and on simulation.
- Words inside frames. A frame is one word, so stray runs, control words
  inside a frame, wrong lengths, symbol errors, the speculative write and its
  rewind all appear only as a frame in error. CRC escapes are not modelled.
- Sequence wrap within a session. A session carries at most four frames, so
  only the ranges around 0 wrap (an AFC naming the oldest frame less one at
  the start of a session). The rule that the window stays below half the
  number space is not exercised.
- Charges other than one per frame, ``MAX_PAYLOAD``, software enable, disable
  and restart writes, registers, counters and interrupts. Every end restarts
  by itself after going down.
- Several events in one cycle. Each step is atomic, so the meetings listed in
  the specification's section on where requests meet are not covered.
- More than two resets in a run, and phase numbers wider than one bit. With
  the quiet time one bit is enough for the channel depth modelled.

Link rules
~~~~~~~~~~

1. Phase echo. Every entry to Init steps an Init phase number. INIT carries
   the sender's phase and, with the heard flag, the phase of the peer INIT it
   heard. AFC carries the phase of the peer it heard. An end in Init goes up
   only on an INIT or AFC that echoes its own current phase. In Init, an INIT
   with a new phase replaces the one recorded and is answered by an INIT at
   once. In Up, an INIT without the flag or with a phase other than the
   recorded one is a peer restart, and a flagged INIT is answered with an AFC
   only when it echoes our phase. Reset returns the phase number to 0, so
   after a reset of both ends the first phase repeats the last one and stale
   words echo it (rule 9). The heard flag alone can't tell the peer's answer
   to this Init phase from an answer to an earlier one. Counting only a peer
   INIT that arrives after our first INIT still accepts words the peer sent
   before it saw that INIT, because they were already in the channel.
2. With the echo, counting only a peer INIT that arrives after our first INIT
   is not needed while only one end is reset (``link_reset`` passes with no
   wait at all). After a reset of both ends the wait is needed, and it must
   last the quiet time (rule 9). With the quiet time the echo is in turn no
   longer needed by the model, even with two resets (``link_resets`` passes
   without it). It is kept because it still guards a reset of one end when
   ``INIT_TIMER`` is set below its bound, which ``link_reset_short_quiet``
   checks.
3. An AFC that takes an end up is then checked as if received in Up, and its
   limit is the first of the session.
4. A packet partly delivered at a link down is cut even if its last frame is
   committed, and its remaining frames are then dropped by the first-flag
   rule. The flush of committed frames of an unfinished packet and the
   first-flag rule are both needed, each for its own case.
5. An end never takes its first limit from the buffer size in the peer's
   INIT, because the peer may still hold whole packets of the last session.
   The first limit comes from an AFC of the session.
6. The refresh is also what gives credit to both ends when both of them lose
   the peer's AFC on going up with nothing unacknowledged. Without it both
   wait for ever.
7. A protocol error never occurs between two ends that follow the rules. The
   AFC and NAC ranges are the narrowest that keep it so.
8. Three rules set the pace of recovery and are not needed for the checks.
   Switched off one at a time on ``link_traffic``, every check still passes
   without the AFC that answers a duplicate, without the limit of one NAC per
   error episode, and without the NAC resend timer. Recovery then waits for
   the replay timer or the refresh, which only simulation can weigh.
9. Quiet time. An end hears the peer only once its quiet time has ended,
   after its first INIT of the phase has left the channel and every word that
   the peer sent before then has arrived or been lost. After a reset of both
   ends nothing in a word tells one from before the reset, and without the
   quiet time an end hears a stale INIT that echoes its repeated phase.

Link counterexamples
~~~~~~~~~~~~~~~~~~~~

Each case below is reproduced by ``make counterexamples``. The last column
names the counterexample run, and the directed tests of the scripted-peer
bench that replay each case against the RTL are listed after the table.

.. list-table::
   :header-rows: 1

   * - Case
     - Trace
     - Rule
     - Run
   * - Stale pairing after a restart (the specification as written)
     - With a quiet time that ends once the first INIT has left, end 1 is
       reset during bring-up. End 0 then goes up on end 1's AFC from before
       the reset, and end 1 on end 0's flagged INIT from before it, each a
       word that the other sent before it saw the other's latest INIT. End 0
       sends frame 0, reaches the replay limit and restarts. End 1's INIT
       from before that restart arrives after end 0's first INIT and counts
       as heard, and end 1's AFC for the old frame 0 takes end 0 up. That
       AFC names a frame end 0 never sent (protocol error).
     - 1
     - ``link_restart_stale_pairing``
   * - Phase repeated after a reset
     - End 1 is reset just after going up, and end 0 after sending frame 0.
       Each restarts at phase 1, as before its reset, and ends its quiet time
       as soon as its first INIT has left. End 1 goes up again on end 0's
       flagged INIT from before the reset and commits frame 0. End 0 hears
       end 1's INIT from before end 0's reset, then goes up on end 1's AFC
       for that frame, which echoes phase 1, and it names a frame end 0 never
       sent in this session (protocol error).
     - 9
     - ``link_reset_phase_repeats``
   * - Peer restart not seen
     - End 0 is reset while end 1 is up with nothing to send. End 1 ignores
       the unflagged INITs, sends none itself, and end 0 stays in Init.
     - INIT without the flag in Up takes the link down
     - ``link_peer_restart_unseen``
   * - Bring-up without an answer
     - End 1 goes up on end 0's flagged INIT and sends nothing that end 0
       can go up on. End 0's flagged INITs go unanswered, and without the
       refresh it stays in Init.
     - AFC on going up and for every flagged INIT in Up
     - ``link_bringup_lost_init``
   * - First limit from the INIT
     - End 1 still holds a whole packet of the last session when both ends
       come up. End 0 goes up on end 1's INIT with a limit of 2, while end 1
       advertises 1. End 1's AFC then moves the limit back (protocol error).
       Without that check end 0 would overrun the buffer.
     - 5
     - ``link_first_credit_from_init``
   * - Unfinished packet kept at a link down
     - End 1 commits the first frame of a two-frame packet, and the link goes
       down before the second when end 0 reaches the replay limit. The frame
       stays in the buffer, is delivered in the next session as the start of
       a packet, and that session's first packet is joined to it.
     - 4
     - ``link_down_partial_packet``
   * - Tail delivered after a cut
     - End 1 delivers the first frame of a packet and commits the last one
       when end 0's restart INIT takes it down. The open packet is cut, and
       the last frame, whole in the buffer, is then delivered as a packet of
       its own.
     - 4
     - ``link_down_tail_after_cut``
   * - AFC at the start of a session
     - The AFC an end sends as it goes up names the frame before 0. The peer
       has sent nothing, and a range that starts at the oldest
       unacknowledged frame rejects it as a protocol error.
     - 7
     - ``link_afc_at_session_start``
   * - NAC naming the next frame
     - End 1 commits frame 0, and a replay of it arrives in error. End 1's
       NAC names frame 1, which end 0 has not sent, and a range that ends at
       the newest frame sent rejects it as a protocol error.
     - 7
     - ``link_nac_names_next_frame``
   * - Credit not checked
     - End 0 sends a third frame against a limit of two, and its credit left
       exceeds the receive buffer.
     - new frames only within the credit left
     - ``link_credit_overrun``

.. list-table:: Directed tests of the link counterexamples
   :header-rows: 1

   * - Run
     - Directed tests (``dv/link/tests/testlist_peer``)
   * - ``link_restart_stale_pairing``
     - ``bringup_stale_echo``, ``init_new_phase_replaces``, ``up_new_peer_phase``,
       ``up_afc_wrong_echo``, ``init_phases``
   * - ``link_reset_phase_repeats``
     - none yet
   * - ``link_peer_restart_unseen``
     - ``init_while_up``, ``reset_peer``
   * - ``link_bringup_lost_init``
     - ``bringup_init_lost``, ``bringup_staggered``
   * - ``link_first_credit_from_init``
     - ``credit_held_in_down``, ``down_rx_stalled`` (credit of the next
       session with a packet still held)
   * - ``link_down_partial_packet``
     - ``down_rx_stalled``, ``disable_meets_commit``
   * - ``link_down_tail_after_cut``
     - ``down_rx_stalled``, ``rx_missing_first``
   * - ``link_afc_at_session_start``
     - ``bringup_basic``
   * - ``link_nac_names_next_frame``
     - ``nac_next_new``
   * - ``link_credit_overrun``
     - ``credit_starvation``, ``credit_wrap``
