Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan added six more
cases (R2-1 to R2-6). Each row gives the case, its severity, the fix taken
and the test, proof or run that covers it. The tests are described in
``doc/test_plan.rst``.

Every test named in the tables passed in one run in the simulator on the
current RTL, with the seeds of its test list, except ``cq_reenable_stale_write``
(W-4), which fails as a known issue. Every proof named passed in one
``make formal`` run. The figures in parentheses come from that run. The
message model rules are checked by ``make model``, whose eleven runs (five
of the engine, six of the link) passed on the current RTL.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An answered, drained tag stays ready while its entry write is in
       flight, so a round-robin picker takes it twice.
     - serious
     - A retiring flag set by the pick and cleared by the free; the picker
       cancels a first-stage candidate equal to the second-stage pick.
     - proof ``tm_retire`` (one record per allocation); ``pick_once_a`` in
       ``mo_tm``, in every test; ``rw_random``
   * - DR-2
     - A Data In burst that spans a packet end waits for the tag's next
       packet while other tags' data queues behind it.
     - serious
     - Every burst ends and the realigner flushes at each Data In packet
       end.
     - ``rw_random`` (interleaved tags, odd alignment); DMA unit bench
       ``dma_random``
   * - DR-3
     - Two RTTs for one tag four cycles apart: the second lookup reads a
       stale next-grant offset and is dropped.
     - serious
     - Every receive-table update in flight is forwarded to a lookup of the
       same tag.
     - ``rtt_back_to_back``; ``write_64k``
   * - DR-4
     - A Response with sense data reaches recovery before its data writes,
       so the entry lands before the sense data.
     - serious
     - The DMA busy count rises at hand-over, and the answer is sent after
       the packet's last beat.
     - ``check_condition`` (memory checked when the entry is seen)
   * - DR-5
     - A fetcher clears a work bit from a stale tail while a doorbell sets
       it, and the queue is never picked again.
     - serious
     - Work is derived every cycle from the doorbell-owned tail and the
       fetcher-owned fetch head.
     - ``doorbell_race``

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-6
     - A read error in the middle of a Data Out segment leaves a packet
       that declared its length unfinished, and transmit hangs.
     - serious
     - The packet is padded with zeros to its length, the error is recorded
       and the rest of the grant and the tag's later grants are discarded.
       There is no separate escalation. A device that waits for the missing
       data and never answers leaves the tag to the command timer, and slot
       7 then sends Abort Task.
     - ``dout_read_error`` (error 4,000 bytes into the second segment, reads
       and writes on other LUNs, device answers);
       ``tm_dout_read_error_abort`` (the same with no answer, tag expired and
       aborted by slot 7)
   * - DR-7
     - A failed abort answer resumes a tag whose RTT was dropped, and the
       tag is never reported again.
     - serious
     - A non-success answer moves the escalation ladder on, and a tag that
       lost traffic while aborting is marked expired again.
     - ``tm_failed_abort_lost_rtt``, ``tm_rtt_while_aborting``
   * - DR-8
     - A second expiry is lost while the escalation slot is busy.
     - serious
     - Sticky per-tag expired flag and a picker that feeds slot 7.
     - ``tm_expire_together``
   * - DR-9
     - A grant queued for a tag answered early is still served, and the
       device's Reject of that Data Out completes the tag's next command.
     - serious
     - An answered or aborting tag's grants are discarded at the next
       segment boundary, and later RTTs are late traffic.
     - ``write_early_answer``
   * - DR-10
     - Idle rises while a descriptor read is in flight, and software
       reconfigures the queue under it.
     - serious
     - Idle also needs an empty prefetch buffer, no read in flight, no
       pending completion and no busy slot.
     - ``idle_disable``
   * - DR-11
     - A Command stalled on the link when a reset walk starts is read as
       unsent and escapes the reset.
     - moderate
     - A command counts as sent from its first accepted beat
       (``cmd_sent``).
     - ``tm_lu_reset_stalled_command``

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-12
     - Serialised walks miss the 300-cycle Logical Unit Reset bound.
     - serious
     - One shared sweep with slots joining mid-pass; walk fields in
       flip-flops.
     - ``tm_lu_reset_other_lun`` (request's first beat 264 cycles after the
       doorbell with 256 tags in flight), ``tm_walk_join`` (264 cycles with
       seven slots walking)
   * - DR-13
     - One-port buffers with 128-bit rows can't carry 8 bytes per cycle at
       odd alignment.
     - serious
     - The Data Out buffer uses 256-bit rows with an assembly register. The
       Data In buffer uses a one-read, one-write RAM with 128-bit rows,
       which carries 16 bytes each way per cycle.
     - ``perf_read_q1``, ``perf_read_q32`` (receive ready low on 0.04% of
       valid cycles), ``perf_write_fill_q1``, ``perf_write_fill_q32`` (Data
       Out fill 99.93% or more); DMA unit bench ``dma_perf``
   * - DR-14
     - An 8-descriptor read ahead of a new grant's first read overruns the
       RTT to Data Out budget.
     - serious
     - Descriptor and list reads of at most 4 beats, and the first read of a
       new grant jumps the AR queue.
     - ``perf_write_latency_q1``, ``perf_write_latency_q32``,
       ``perf_write_latency_busy`` (at most 174 cycles against 175 with
       descriptor traffic on other queues)
   * - DR-15
     - One list entry of lookahead is below the bandwidth-delay product with
       512-byte entries.
     - moderate
     - Eight entries cached per tag, refilled four at a time. This keeps
       1.3 KiB ahead only for entries of about 333 bytes or more.
     - DMA unit bench ``dma_perf`` (reads of 64 KiB over 512-byte entries,
       receive ready low on 0.02% of valid cycles against a limit of 5%).
       Writes over 512-byte entries are not measured.
   * - DR-16
     - A 16-bit stamp wrap can hide an expired tag.
     - moderate
     - Prescaler of at least 256 cycles, timeout of at most 32,767 ticks,
       sticky expired flag.
     - ``tm_timeout_max`` (TICK 256, CMD_TIMEOUT 32,767, long list,
       simulator only)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A Reject of a task management request echoes the slot number, and
       completes the command tag with the same number.
     - serious
     - The Reject header carries the rejected transaction type (byte 16). A
       Reject of a Task Management Request never answers a command.
     - ``reject_tm_request``, ``tm_reject_slot``
   * - R2-2
     - An unanswered software task management request holds its scoped tags
       for ever.
     - serious
     - Slots 0 to 6 get a timeout handled as a non-success result, and the
       device-lost path ends every busy slot.
     - ``tm_software_slot_timeout``, ``tm_stale_answer_after_timeout``,
       ``tm_escalation_fatal``
   * - R2-3
     - A Logical Unit Reset aborts a Query on the same LUN byte, and the
       late Query Response completes a new command on that tag.
     - serious
     - Resets scope SCSI commands only, and an answer whose type does not
       match the tag's kind is dropped with an error.
     - ``answer_kind_mismatch``, ``tm_lu_reset_query``,
       ``tm_abort_targets_query_tag``
   * - R2-4
     - A tag retires while its command still waits in the transmit builder
       or a list read is outstanding, and the stale entry is sent for the
       next command on that tag.
     - serious
     - Two more retire conditions: no command entry held for the tag, and
       no list read outstanding (part of the DMA busy bit).
     - message model rule 6; ``rw_random``; ``tm_abort_queued_command``
       (queued in the transmit builder and waiting for its list read)
   * - R2-5
     - A Response that races an escalation step still moves the ladder to a
       Logical Unit Reset.
     - serious
     - Escalation ends on a local not-found result, and steps up only if the
       scoped tag is still unanswered.
     - ``tm_escalation_response_race``
   * - R2-6
     - The SQ head counts issued reads, so software reuses a slot whose
       read is still in flight.
     - serious
     - A stored head per queue that advances in order as descriptors
       arrive, reported in completion entries.
     - message model rule 9; every test's SQ head check; ``rw_random``

Task management design
----------------------

The task management and recovery design (the "Task management and recovery"
section of ``doc/interface.rst`` and the recovery unit) had its own paper
review after it was built. The reviewer worked cases through the documents
and checked each one against the RTL. The walk budget (request offered 261
cycles after the doorbell with 256 tags, about 290 with all eight slots) and
the command timer window were recomputed and hold. The tests measure 264
cycles from the doorbell to the request's first beat (DR-12).

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - The escalation ladder keeps a tag number between steps. The
       escalated command is answered and its tag reused while slot 7 waits,
       and the next step scopes and aborts the new command.
     - serious
     - The ladder keeps a sticky bit set when its tag is answered or freed, ends with no request when it is set, and the walk's own-tag match is gated by it.
     - recovery unit bench ``tm_unit_esc_tag_reused``
   * - R3-2
     - A dropped command or discarded grant is reported a cycle or two after
       the aborting mark it was decided on. When the abort fails in that
       window the tag is never marked as having lost traffic and waits for
       data that never comes.
     - serious
     - A dropped command, discarded grant or dropped RTT of any open tag counts as lost traffic, and a tag whose scope has already gone expires at once.
     - recovery unit bench ``tm_unit_drop_after_failed_abort``; ``tm_failed_abort_lost_rtt``
   * - R3-3
     - A Response held until its response buffer hand-over is taken reaches
       recovery after a Task Management Response that followed it on the
       link, so the abort result wins and the command completes with 0x81.
     - serious
     - The receive router holds a Task Management Response, or a Reject of
       a Task Management Request, at its last beat while an earlier answer
       is held, so recovery sees the answers of a tag in link order.
     - ``tm_abort_races_held_response``; ``tm_abort_races_response``
   * - R3-4
     - An Abort Task target answered while the walk pipeline holds it is
       still counted as found, so the request is sent and the entry shows
       the device's answer instead of 0x84.
     - moderate
     - The slot's found strobe uses the same open and not-answered term as the scope write, so an answered target ends with outcome 2 and nothing is sent.
     - recovery unit bench ``tm_unit_abort_answered_in_walk``
   * - R3-5
     - A Data Out segment already on the link delays the request's first
       beat well past 300 cycles (about 1,028 at DOUT_SEG 8192).
     - moderate
     - The specification states the bound at the ports as the later of 300
       cycles and the end of a packet already started.
     - ``tm_lu_reset_other_lun`` (reads); ``tm_lu_reset_write_stream``
       (Data Out streaming)
   * - R3-6
     - Sequence numbers held by timed-out requests are freed only by a late
       answer or a reset, so after 32 such requests slot 7 declares the
       device lost at once.
     - moderate
     - Clearing CTRL.ENABLE frees every held sequence number of an idle slot, at the same point that clears FATAL.
     - recovery unit bench ``tm_unit_held_cleared``
   * - R3-7
     - A 16-bit start stamp can alias when CMD_TIMEOUT is raised from 0
       after a command has been live for 65,536 ticks, which delays its
       expiry by up to CMD_TIMEOUT ticks.
     - minor
     - The timer sweep marks a tag aged once its age passes half the stamp
       range, and an aged tag counts as past any CMD_TIMEOUT.
     - recovery unit bench ``tm_unit_timeout_raised``; ``tm_timeout_raised``
       (long list, simulator only)

Query write data path
---------------------

Sending a Query write's data through the RTT engine (the "Query write data"
section of ``doc/architecture.rst``) changed the transmit side, so the
change had a paper review against the specification before its tests were
run. The cases below are the faults it showed. Each was settled in the
specification and checked by a test written from it.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - A read error on a later part of a segment can come back after the
       segment has been offered to the packet arbiter but before its header
       leaves (behind a task management hold or another packet). The rule
       "not sent if the header has not gone out" then depends on a cycle the
       ports can't show, for Data Out and for a Query write.
     - moderate
     - The specification gives the boundary in bytes: an error on the first
       16 bytes means not sent, and after those either outcome is allowed.
     - ``query_write_cases``; ``dout_read_error``
   * - R4-2
     - With one parked Query write, a second Query write stops every
       command behind it until the first one's data is read, which the
       first wording ("commands behind it do not wait") did not allow.
     - minor
     - The specification bounds the waiting Query writes to one and defines
       the transmit order as the order in which commands become ready.
     - ``query_write_cases``
   * - R4-3
     - A Data In for a Query read passes the direction check and is written
       through the Query's scatter list, although a Query read's data comes
       back in its Query Response.
     - moderate
     - An RTT or Data In for any Query is refused as a UPIU on a non-data
       command (0x10).
     - ``query_write_cases``

Stress and coverage tests
-------------------------

The stress test with 200 tags live and the directed coverage tests found the
faults below in the RTL. Each test was written from the specification, and
each fix was checked by the test that found it.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-1
     - A command waits in the DMA's allocation queue behind four slow first
       list reads, with its busy bit low. An Abort Task finds it unsent and
       answers it with 0x81, and the list read then starts on the answered
       tag, so busy rises after the answer. The tag could retire while the
       list read of its old command is still to come.
     - serious
     - A per-tag list wait bit holds busy from allocation to the first list
       read. A command allocated while the device is lost reads no list.
     - ``tm_stress`` seeds 1 to 8; ``tm_abort_list_queued``;
       ``busy_after_answer_a``
   * - T-2
     - A read whose Data In runs past its scatter list completes with 0x25,
       but its Response is never written to the response buffer, because
       every DMA error set the one flag that also stops response buffer
       writes.
     - moderate
     - A second per-tag flag, set only by AXI errors (0x20 and 0x21), stops
       response buffer writes. The error table gives 0x25 its own row.
     - ``list_entry_errors``
   * - T-3
     - With slow memory, Data Out reads never pass 9 of their 10 IDs, so at
       most 15 reads are outstanding. The Data Out plan queue holds 8 chunks
       beside the one in the row pick.
     - minor
     - The plan queue holds one chunk per Data Out read ID. The deeper queue
       had moved ``perf_write_latency_busy`` past its target (207 cycles
       against 175), but not through the Data Out reads. The RTT waited in
       the receive parser behind answers whose response buffer bursts found
       all 16 write IDs taken, mostly by completion entries. The landed RTL
       failed the same way on other seeds (241 to 246 cycles). Data and
       response buffer bursts now take AW ahead of completion entries, and
       an entry passed over eight times takes the next turn.
     - ``axi_reads_full``, ``perf_write_latency_busy``
   * - T-4
     - Found by reading. A Data Out segment that has started when its tag is
       answered keeps reading. With short scatter entries a read crosses a
       cached group, and its refill raises the DMA busy bit after the answer,
       which the retire proof assumes never happens.
     - moderate
     - The grant held bit is ORed into the DMA busy bit, so busy is up for
       the whole segment. The Query write's local grant is not covered
       (README known issues).
     - DMA unit bench ``dma_dout_answer``; ``busy_after_answer_a`` and
       ``list_after_answer_a`` in ``mo_dma``
   * - T-5
     - A Query write is answered by its Query Response while its data segment
       is still read over short scatter entries. The local grant is not
       counted by the receive parser, so a list refill raises the DMA busy
       bit after the answer, as in T-4.
     - moderate
     - The transmit builder keeps each parked or streaming Query write's tag
       open until its command done event, and the DMA ORs a registered copy
       into busy.
     - ``query_write_early_answer`` (failed before the fix);
       ``busy_after_answer_a`` and ``list_after_answer_a``
   * - T-6
     - The whole design misses 600 MHz in synthesis. The synthesizer meets
       its own layout estimate by a few ps, while the timing reports of the
       written netlist miss by 30 to 90 ps, on paths that move to another unit
       with every change of the RTL (the command timer's hit index to the
       per-tag error codes, then the DMA cursors' 32-bit subtracts, the RTT
       buffer, the receive grant counters).
     - serious
     - Every path under 150 ps in two whole-design runs was restructured in
       the RTL (one-hot timer hits, precomputed cursor and RTT sums, copies
       and one-hot selects of wide fan-out registers, registered unit inputs),
       and the netlist is built for 92% of the period. The clock and every
       report keep the full period.
     - ``make synth-check``, part of ``make ci``
   * - T-7
     - ``mo_dma`` laid out alone misses setup from its allocation input
       through the tag decode to the list wait bits.
     - moderate
     - The allocation is registered at the DMA input, with a copy for each
       consumer, and busy is held by the registered copy in the cycle before
       the wait bit is set.
     - ``make pnr-unit UNIT=dma``; ``alloc_reuse_fast``
   * - T-8
     - A data command allocated from the prefetch buffer while the device is
       lost reads no scatter list and goes straight to release. No test ran
       this path.
     - minor
     - None needed. The new test passes on the release 1.0 RTL.
     - ``device_lost_prefetch``
   * - T-9
     - With descriptor and response traffic on other queues, the first Data
       Out beat of some RTTs leaves 241 to 254 cycles after the RTT (target
       175) at seeds other than those in the test list. The RTT waits in the
       receive parser behind answers whose response buffer bursts find all
       16 write IDs taken.
     - serious
     - Data and response buffer bursts take AW ahead of completion entries,
       and a 16-entry burst queue ahead of the write ID table takes bursts
       before they have an ID, so a run of answers no longer holds the
       parser.
     - ``perf_write_latency_busy`` seeds 1 to 6, both memory orders

Register fields rewritten in use
--------------------------------

A WEIGHT write that landed in the cycle a queue's turn started gave the turn
257 descriptors (W-1). Its cause was a value worked out a cycle ahead of a
decision from a register field and combined at the decision with a fresh
sample of the same field. We read every unit of the engine and of the link
block for the same pattern, and a random test rewrote every field that
software may change under traffic. The rows below are what was found. W-4 to
W-6 have other causes and are left open (README known issues).

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W-1
     - A write that takes a busy queue's WEIGHT from 2 to 1 in the cycle the
       fetcher picks the queue for a new turn. The turn end was registered
       from the old weight and the credit loaded from the new one, so the
       credit wrapped and the turn ran 257 descriptors while another queue
       had work.
     - serious
     - The weight of the next grant is registered with its turn end, and a
       new turn loads its credit and last-credit flag from that copy.
     - ``sq_weight_rewrite`` (failed before the fix); ``turn_length_a`` in
       ``mo_sqf_wrr``
   * - W-2
     - CMD_TIMEOUT raised from 0. The command timer's limit is registered a
       cycle ahead from the old value 0 while its zero check read the new
       value, so the tag in the compare stage in that cycle expired at
       once, was logged with 0x44 and escalated.
     - serious
     - The zero check is registered in the same cycle as the limit.
     - ``tm_timeout_raised_young``, ``live_field_rewrite`` and the recovery
       unit test ``tm_unit_timeout_raised_full`` (all failed before the
       fix); ``over_past_a`` in ``mo_tm_timer``
   * - W-3
     - A CQ_TAIL read in the first cycle after the tail wrapped to 0 returned
       the phase of the pass that had just ended, because the register block
       flipped the phase a cycle after it saw the wrap.
     - moderate
     - The phase is formed in the cycle of the tail it belongs to, and
       forced to 1 while the completion writer's tail is cleared.
     - ``cq_tail_read_wrap`` (failed before the fix); ``cq_tail_cleared_a``
       in ``mo_regs``
   * - W-4
     - Found by reading, then shown at the ports. The epoch of a CQ is one
       bit, so after two disables within one entry write's latency, the
       write from before the first disable is taken as one of the current
       enable. It moves CQ_TAIL, counts for COUNT, and with an error
       response stops the CQ.
     - moderate
     - Open.
     - ``cq_reenable_stale_write`` (fails, in ``dv/tests/known_issues``)
   * - W-5
     - Found by reading, not run. A Query write whose data read fails
       before it is sent is answered locally from an answered flag one
       cycle old. A device answer for that tag in the same few cycles also
       reaches the completion writer, which writes its record for both, so
       the later answer decides the entry. Only a device that answers a
       request it never received can cause it.
     - minor
     - Open.
     - none
   * - W-6
     - Found by reading, not run. The device lost event answers the tags
       and logs 0x43 while CTRL.ENABLE is 0, but STATUS.FATAL and
       INT_CAUSE.FATAL are not set then, because the fatal flag is held
       clear while the engine is disabled.
     - minor
     - Open. The specification does not say which is meant.
     - none

Link-layer engine
-----------------

The link-layer plan was reviewed by one reviewer who had only the
requirements and the plan (L-1 to L-6). The Murphi model of the link protocol
then found two more cases (M-1, M-2), the link benches found five faults of
the first RTL (LT-1 to LT-5), and one reviewer with only the requirements and
the specification read the finished design once (LR-1 to LR-5). The link
tests are described in ``doc/link_verification.rst``, and they run in
``make test`` and ``make ci``. The model runs are in
``doc/protocol_model.rst``.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - An AFC corrupted between frames makes the receiver NAC a frame the
       peer never sent, which the peer takes as a protocol error.
     - serious
     - A bad control word between frames is dropped and counted with no
       NAC. AFC may name the oldest unacknowledged frame less one to the
       newest sent, NAC the oldest unacknowledged to the next new one, and a
       NAC of the next new frame asks for nothing.
     - peer ``corrupt_ctrl`` (idle, busy, with stalls), ``nac_next_new``,
       ``bringup_basic``; pair ``pair_faults``; model cases
       ``link_afc_at_session_start``, ``link_nac_names_next_frame``
   * - L-2
     - The tail of a packet cut by a link down reaches the upper side as a
       packet of its own.
     - serious
     - Committed frames of an unfinished packet are discarded at the link
       down, whole packets are still delivered, and delivery drops a frame
       that would start a packet without the first flag.
     - peer ``down_rx_stalled``; pair ``pair_restart``; receiver bench
       ``rx_unit_down``; model cases ``link_down_partial_packet``,
       ``link_down_tail_after_cut``
   * - L-3
     - The advertised limit falls while a frame is written speculatively.
     - serious
     - The limit is the charge freed plus the buffer size, less what the
       buffer held at the start of the session, so it never falls.
     - peer ``credit_stalled``, ``credit_starvation``; proof ``link_credit``;
       model case ``link_first_credit_from_init``
   * - L-4
     - An end reset during bring-up comes up on the peer's stale INIT.
     - serious
     - The first INIT of every Init phase has the heard flag clear, and only
       a peer INIT arriving after it has left counts.
     - peer ``bringup_stale_init``, ``reset_dut``, ``reset_peer``
   * - L-5
     - Bring-up waits for the refresh, and the replay limit can trip first.
     - moderate
     - An AFC on going up and for every flagged INIT in Up, and no data frame
       before an AFC of the session.
     - peer ``bringup_staggered``, ``bringup_init_lost``; model case
       ``link_bringup_lost_init``
   * - L-6
     - A resent NAC restarts a replay already under way and trips a replay
       limit of 2.
     - moderate
     - A NAC naming the frame the running replay started from is ignored,
       and ``NAC_TIMER`` and ``REPLAY_TIMER`` have a lower bound.
     - peer ``replay_min_timers`` (timers 256, limit 1), ``nac_during_replay``
   * - M-1
     - An INIT or AFC that the peer sent in an earlier Init phase is still in
       the channel after the end's first INIT, counts as the peer's answer,
       and takes the end up against an old session (model case
       ``link_restart_stale_pairing``).
     - serious
     - INIT carries an 8-bit phase number stepped at every entry to Init and,
       with the heard flag, the peer phase heard. AFC carries the peer phase.
       An end comes up only on a word that echoes its own phase.
     - peer ``bringup_stale_echo``, ``up_new_peer_phase``,
       ``up_afc_wrong_echo``, ``init_new_phase_replaces``; model runs
       ``link_reset``, ``link_resets``, ``link_reset_short_quiet``
   * - M-2
     - Both ends start again at phase 1 after a reset, so a word from before
       the reset can still echo the current phase (model case
       ``link_reset_phase_repeats``). A stale INIT then takes the end up, the
       stale AFC opens the session and an old packet is delivered.
     - serious
     - Control state stays reset, so time must tell old words from new. A
       peer INIT is heard only after a quiet time of ``INIT_TIMER`` cycles
       from the first INIT of the phase, and ``INIT_TIMER`` has a lower bound
       that lets every word the peer sent before it took in that INIT arrive
       first.
     - peer ``stale_words``, ``stale_init_alone``, ``stale_min_timer``,
       ``stale_quiet_edge``; model run ``link_resets``
   * - LT-1
     - The first INIT of a phase counted as sent when the sender took it,
       while the PHY still held it, so a stale peer INIT brought the link up.
     - serious
     - The first INIT counts once the PHY has accepted it, past any INIT of
       an earlier phase still waiting.
     - peer ``bringup_stale_init``
   * - LT-2
     - CREDIT read 512 after reset, where the register map gives 0.
     - minor
     - The advertised limit stays 0 until the first session.
     - pair ``pair_registers``; peer ``reset_values``
   * - LT-3
     - A committed first frame of an unfinished packet was delivered after a
       link down and joined to the next session's first packet, when
       delivery was still inside an earlier whole packet.
     - serious
     - Open frames are dropped at every flush.
     - pair ``pair_restart``; receiver bench ``rx_unit_down``,
       ``rx_unit_down_random``
   * - LT-4
     - A frame starting in the cycle its rewound copy gave space back was
       refused for lack of room.
     - moderate
     - The free-space check counts space given back in the same cycle.
     - receiver bench ``rx_unit_no_room``, ``rx_unit_pressure``
   * - LT-5
     - An AFC offered under PHY back-pressure carried values about 20 cycles
       old, against the rule that a word carries the values of its offer
       cycle.
     - minor
     - The specification now gives the values of the cycle the sender takes
       the word in, at most four words ahead of its offer. The limit is
       cumulative, so an old value is never wrong, only late.
     - pair ``pair_random`` seeds 5 and 12 (PHY ready low 20% and 30%)
   * - LR-1
     - After one AFC freed 16 frames, STATUS showed the table emptying one
       frame per cycle, and a link down in those cycles counted acknowledged
       frames in TX_DISCARDS and set the DISCARD cause.
     - moderate
     - STATUS and the discard count take the frames pushed and not
       acknowledged from one register, set with one 8-bit subtract.
     - peer ``table_count_after_afc``
   * - LR-2
     - CREDIT did not hold its last values in Down: the credit left was
       cleared by the flush, and the limit rose as whole packets were
       delivered after it.
     - moderate
     - Both fields read copies that load only while the link is not Down.
     - peer ``credit_held_in_down``
   * - LR-3
     - With the PHY stalled, a 65th frame was taken into the descriptor
       register ahead of the full table, and a link down dropped it
       uncounted.
     - moderate
     - Ready is held low at a frame's first word while the frames in the
       table and the one waiting fill it, and a waiting frame is counted as
       discarded.
     - peer ``table_full_ready``
   * - LR-4
     - The receiver's free-space stage has a 16-bit compare and a 16-bit add
       in series, and the end word's CRC compare feeds the same add, against
       the rule of one wide operation per stage.
     - moderate
     - None yet. Synthesis meets 600 MHz with 142 ps to spare and these paths
       are not among the worst. Listed as a known issue.
     - ``make synth-link``
   * - LR-5
     - Counters and causes lag the PHY receive port by 5 to 6 cycles, against
       the 3 cycles that the specification gave.
     - minor
     - The specification now gives 8 cycles from the port cycle that causes
       the event.
     - none

Resets of one block and interrupt outputs
-----------------------------------------

Four faults were found by reading the finished engine and link block after
both had been laid out. Each fix was checked by a test that fails on the RTL
before it, and every test named below runs in ``make ci``. The tests of the
run signals were written from the two specifications by engineers who did
not read the RTL.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RB-1
     - The engine is reset alone in an 8 KiB Data Out. The link block still
       holds the packet open and takes the engine's next Command as its
       end, so the device gets one merged packet and the Command is lost.
     - serious
     - Each block drives a run output that is low in its reset. The link
       block ends an open upper packet when its run input is low (the open
       frame is taken back), and a first-flag frame that reaches delivery
       while a packet is open ends that packet with a cut beat.
     - over the link ``reset_engine_dout``, ``reset_engine_din``,
       ``reset_first_cycle``; peer ``run_tx_cut``, ``run_rx_cut``,
       ``run_rx_first_open``; framer bench ``framer_run``,
       ``framer_run_flush``; receiver bench ``rx_unit_run``,
       ``rx_unit_first_cut``
   * - RB-2
     - The link block is reset alone in a Data Out. It takes the engine's
       remaining beats as a new packet, so data reaches the device as a
       header. A Data In cut by the same reset is read with the next packet
       as one, and both are lost.
     - serious
     - The engine ends an open transmit packet when its run input is low
       (the rest is drained, not offered) and ends an open receive packet as
       cut short (error 0x15).
     - over the link ``reset_link_dout``, ``reset_link_din``; top-level
       ``link_cut_data_out``, ``link_cut_data_in``, ``link_cut_response``,
       ``engine_reset_alone``, ``link_run_idle``; run bench ``run_tx_*``,
       ``run_rx_*``
   * - RB-3
     - In the small configuration a Query write's local grant switches the
       RTT grant queue's input while an RTT grant waits, and the FIFO's
       stable-input assertion stops the run, although nothing is lost. The
       Data In release queue of the DMA list walker has the same priority
       mux in front of it.
     - minor
     - The FIFO's stable-input check can be left off per instance, and is
       off for those two queues. Each source's own handshake is checked at
       the unit's ports instead.
     - RTT bench ``rtt_unit_query_behind_full_queue``
   * - RB-4
     - ``irq_o`` was an OR of register outputs and a compare of TM_CQ, so a
       TM_CQ write could pulse another CQ's interrupt within a cycle.
     - moderate
     - Every ``irq_o`` bit comes from a register, one cycle later than
       before, as the specification states.
     - ``make lint`` structural check of both tops' ``irq_o``
