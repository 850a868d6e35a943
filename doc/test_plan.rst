Test plan
=========

The block is verified at the top level by a directed SystemVerilog
testbench (``dv/tb``). A behavioural device model serves LUNs and W-LUNs,
and a transaction-level reference model written from ``doc/interface.rst``
predicts every completion entry and the host memory image. The memory model
applies a write only when it returns the write response, so an entry that
overtakes its data is caught when the entry is checked. Reads of chosen
address ranges can be given a longer latency, which holds one command's data
back while other traffic flows. The tests run in
Verilator with assertions on and in the simulator, four-state and from a
random two-state start. The DMA, the RTT write engine and the common parts
also have unit benches (``dv/unit``). The RTT engine's bench runs at the small
configuration and checks every Data Out segment and byte against the grants
in the order they were taken.

Every test ends with ``TEST PASSED <name>`` only if it made checks and saw
no error. A cycle watchdog ends a test that hangs. ``dv/tests/testlist`` is
the list that ``make test`` runs, and ``dv/tests/known_issues`` names the
tests that are run and reported but do not fail the target.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``read_96k``
     - the reference documents' 96 KB read in three 32 KB Data In units
     - data through the scatter list, entry fields
   * - ``write_64k``
     - the reference documents' 64 KB write granted by 24, 32 and 8 KB RTTs
     - Data Out inside grants, in order, once each, entry fields
   * - ``tur``
     - TEST UNIT READY and VERIFY(10) with no data, W-LUNs
     - entries, no data phase
   * - ``check_condition``
     - READ answered with CHECK CONDITION and sense data
     - response buffer, status and sense present when the entry is seen
   * - ``rw_one_queue``
     - READ(10) and WRITE(10) mixed on one queue, tag limit 4, odd
       alignment, up to 256 KiB
     - entries, memory image
   * - ``rw_random``
     - random traffic on several queues with backpressure on every port
     - entries, memory image, SQ heads
   * - ``reset_mid_traffic``
     - reset with commands open, register access and doorbell in the first
       cycle after reset, then traffic
     - reset values, no stale completion, later traffic clean
   * - ``tag_limit_one``
     - TAG_LIMIT 1
     - one command at a time, all complete
   * - ``descriptor_checks``
     - every descriptor check failure, doorbells past the queue size
     - error codes and response 0x83, doorbell errors logged

Directed corner and error tests are added in ``dv/tests/testlist`` as they
pass (back-to-back RTTs, early answers on writes, Data In errors, answer
kind mismatch, Reject of a task management request, a full CQ, doorbell
races, disable while fetching, AXI errors, malformed packets, late traffic
and interrupts), and the target measurements as ``perf_*`` tests.

Command path tests added later
------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``din_cut_short``
     - a 32 KiB Data In cut short after 8 bytes while another read streams
     - error 0x15, no host byte past the 8 received changed, the other
       read's data, receive ready low for at most one burst's 16 beats
   * - ``query_read_write``
     - Query reads with response buffers longer and shorter than the
       answer, a 200-byte Query write from two odd entries, a NOP OUT
     - Query Request fields and data segment, response buffers, entries
   * - ``xfer_32mib``
     - a 32 MiB read and a 32 MiB write at once, odd entries (run by the
       second simulator from ``dv/tests/testlist_long``)
     - data checked as it lands or leaves, entries
   * - ``answer_too_long``
     - a Response declaring 64 KiB of data
     - error 0x15 on its command
   * - ``query_write_cases``
     - Query writes of exactly DOUT_SEG over five odd entries and one byte
       longer, a read error on the first data byte, an RTT and a Data In
       naming a Query write, a Data In naming a Query read, a 64 KiB Query
       write whose read at byte 60,001 fails late, and commands without data
       made ready behind a Query write with slow data, followed by a second
       Query write and a Command ready behind it (each step posted once the
       scatter list read before it has returned)
     - data segment in scatter order, 0x05 and 0x83 with nothing sent, 0x20
       and 0x83 with nothing sent, 0x10 logged three times and the Query
       read's response buffer holding only its Query Response, either
       outcome of the late error (not sent, or zeros from the failing read
       with 0x20 then 0x24 logged), the commands ahead of the slow Query
       write, the second Query write and its Command behind it
   * - ``query_write_early_answer``
     - nine Query writes of 3,000 to 8,192 bytes over entries of 64 to 120
       bytes at odd addresses (DOUT_SEG 8 KiB, transmit ready 50%), each
       answered while its request is on the link: after the header, at the
       middle or 16 beats before the end. The Query Response carries good
       status, response 0x01 with underflow and a residual, or status 0x02
       with a 20-byte data segment. A read and a write through short
       entries and three other commands run alongside, then a command on
       every tag at once
     - the entry and response buffer against the model with error 0, the
       request sent whole with the scatter bytes in order, no list or data
       read of the Query write from its last beat on or after its entry
       write, the entry after the last beat, the last read and the response
       buffer write, every Query write tag used again, no error logged or
       late packet counted, and the DMA busy assertions quiet
   * - ``counter_carry``
     - 700 late packets and 700 logged errors
     - LATE_COUNT, ERR_COUNT and ERR_LOST past two carries, oldest log
       entries first
   * - ``alloc_reuse_fast``
     - TAG_LIMIT 1, then 2, then 4, with 120 commands each on one SQ:
       reads, writes through several odd scatter entries, TEST UNIT READY
       and VERIFY, and CHECK CONDITION with sense data after part of the
       data or none. The device sends the first Data In, RTT or Response in
       the cycle after the Command and memory answers within 6 cycles, so
       each tag retires and the next descriptor takes one at once
     - every entry and the memory image, sense data in the response
       buffer, as many tags live at the device as TAG_LIMIT and never more.
       The shortest time from an answer to the next Command at TAG_LIMIT 1
       is printed

Resets of one block over the link
---------------------------------

These tests run in ``tb_top`` built with ``TB_OVER_LINK``, from
``dv/link/tests/testlist_ufshc``. The engine, the host-side link end and the
device-side link end each have their own reset. The device models and the
memory contents carry on through a reset of the engine alone, while the
memory model's port is reset with the engine, because an AXI burst cannot be
abandoned. The packet scoreboard of the bridge applies the run-signal rules
of both interface specifications:

- a packet that starts after a reset arrives whole and as a packet of its
  own;
- a packet open at the engine's transmit side when the engine is reset
  arrives as its closed frames followed by a cut beat, sent when the next
  packet reaches the device end;
- a packet open at the engine's receive side when the engine is reset ends
  where it stood, and the rest of it is dropped by the host-side end;
- a packet in flight when a link end is reset arrives whole, ends short or
  is lost, and is never joined to the next.

The first beat of every packet that reaches the device model must be a UPIU
header. The device model drops a packet that ends before its header's length
or with a cut beat, and the number it drops must equal the cut beats the
link delivered. TX_DISCARDS, RX_DISCARDS and the DISCARD cause of each end
must match the resets, and after a reset of a link end the sequence numbers
and credit must match the new session. The old session's packets that reach
the engine whole after its reset are expected in LATE_COUNT.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``reset_engine_dout``
     - the engine reset alone for 5 cycles after beat 200 of an 8 KiB Data
       Out, a doorbell and an ID read in its first cycle after reset, then
       a TEST UNIT READY with CMD_TIMEOUT at 0
     - the closed frames and one cut beat at the device model, the Command
       whole, its entry, one TX_DISCARDS at the host-side end and one
       RX_DISCARDS at the device-side end
   * - ``reset_engine_din``
     - the engine reset alone after beat 200 of a 32 KiB Data In, then eight
       reads and writes
     - the rest of the Data In dropped, the Response behind it whole and
       counted as late traffic, one RX_DISCARDS at the host-side end, the
       later entries and memory image
   * - ``reset_link_dout``
     - the host-side link end reset alone after beat 200 of an 8 KiB Data
       Out, with AUTO_RESTART at the device-side end, an INT_ENABLE write and
       an ID read in its first cycle, then an Abort Task of the write and
       eight reads and writes
     - the device-side end down with peer restart and up again, one cut
       packet at the device model and no Data Out byte taken, the abort's
       entries, the later packets whole
   * - ``reset_link_din``
     - the host-side link end reset alone after beat 200 of a 32 KiB Data
       In, then eight reads and writes
     - the read completed by its Response with error 0x15 logged, only the
       bytes of the beats taken written, the later packets whole
   * - ``reset_first_cycle``
     - the engine reset alone after beat 100 of the first Data Out of a 16
       KiB write, with a TAG_LIMIT write and an ID read in its first cycle,
       six commands, then the host-side link end reset alone after beat 100
       of a 16 KiB Data In, six commands
     - TAG_LIMIT holding the value written in the first cycle, then the
       checks of the tests above for each reset

Coverage tests
--------------

These tests reach cover points that the tests above leave out.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``rx_check_errors``
     - one bad packet for each of seven commands: a Data In of length 0, an
       RTT of count 0, a second RTT with GRANT_LIMIT 1, an RTT on a read, a
       Data In on a write, an RTT at a skipped offset and one past the
       expected length, then the good packets
     - codes 0x13, 0x13, 0x14, 0x10, 0x10, 0x11 and 0x12 logged in packet
       order and in the entries, no command completed by a bad packet, data
       through the offsets the dropped packets left alone
   * - ``list_entry_errors``
     - a read with 8 KiB of Data In for a 4 KiB scatter list, and a read
       whose list holds an entry of length 0
     - 0x25 in the entry and logged by the DMA, no host byte written past
       the list, response buffer holding the Response
   * - ``one_byte_entries``
     - reads and writes through lists of 1-byte entries mixed with longer
       ones, and through 64 entries of 1 byte, Data In in 1,000-byte packets
     - memory image, Data Out bytes, entries
   * - ``queue_depths``
     - an SQ and a CQ of 2 entries with 7 commands, and an SQ and a CQ of
       4,096 entries with 4,100 commands
     - every entry, the phase bit of each CQ flipped after its wrap, SQ heads
   * - ``sq_weights``
     - 20 commands on each of three SQs of weights 255, 1 and 1, all posted
       before CTRL.ENABLE is set
     - no run of descriptor reads of one SQ longer than its weight while
       another SQ has work, every descriptor read once
   * - ``sq_weight_rewrite``
     - 900 TEST UNIT READY commands on an SQ of 1,024 entries and WEIGHT 2
       and 400 on an SQ of 512 entries and WEIGHT 1, posted before
       CTRL.ENABLE is set. While both have work, the first SQ's SQ_CTRL is
       rewritten with WEIGHT 1 and 2 in turn, 0 to 2 idle cycles after each
       write response. Then five SQs of 200 commands each, whose weights are
       rewritten at random times with values from 0 to 255
     - no turn of an SQ longer than the largest WEIGHT that may be in force
       during it while another SQ has work (a written WEIGHT may be in force
       from the cycle its write is offered until the next write's response),
       every descriptor read once, GOOD status in every entry, the last
       WEIGHT of each SQ read back
   * - ``queue_registers``
     - distinct base, size and control values written to every SQ and CQ,
       sizes and counts past their limits, single-byte and half-word
       strobes, writes and doorbells to enabled and disabled queues, writes
       to unmapped queue addresses, then commands on eight SQ and CQ pairs
     - reset values, every register read back in a random order against a
       register model, unstrobed bytes kept from the same queue, base, size
       and CQ number held while a queue is enabled, doorbells ignored and
       pointers at reset while it is disabled, unmapped addresses reading 0,
       a different head or tail for each queue after the commands
   * - ``live_field_rewrite``
     - commands on four SQs and held commands on a fifth while bursts of
       writes alternate small and large values of CQ_CTRL COUNT, TIMER and
       IRQ_ENABLE of two busy CQs, DOUT_SEG, GRANT_LIMIT, TAG_LIMIT, TICK,
       CMD_TIMEOUT (0 among the small values), TM_TIMEOUT and INT_MASK, 0
       to 3 idle cycles after each response. A value counts as in force
       from its write's acceptance until the response of the next write
       plus 8 cycles
     - each interrupt sample raised only if some COUNT or TIMER in force
       allows it and raised wherever every one requires it, the cause
       interrupt of TM_CQ following INT_MASK, each Data Out segment the
       length of some DOUT_SEG in force since its RTT, no RTT refused below
       the smaller GRANT_LIMIT, TAG_LIMIT unchanged and never exceeded, each
       held command expiring and each Query Task timing out inside the
       window of the smallest and largest values in force, no other command
       expiring, every entry and the error log
   * - ``coalesce_count_255``
     - 255 entries for a CQ with COUNT 255 and no timer
     - interrupt low with 254 entries, high after the 255th, low after the
       head doorbell
   * - ``cq_tail_read_wrap``
     - a CQ of three entries that wraps every few entries, its CQ_TAIL read
       back to back over 1,500 commands
     - each read gives the tail and phase of a count of entries acknowledged
       around it, so tail 0 never comes with the phase of the pass just
       ended
   * - ``cq_reenable_stale_write``
     - CQ 0 disabled and enabled twice between the AW and the response of
       an entry write, once with an OKAY and once with an SLVERR response
     - CQ_TAIL at tail 0 phase 1 and no interrupt with COUNT 1 after the
       response, 0x23 logged for the error, the next entry written at slot
       0 of the new enable
   * - ``grant_table_full``
     - a 64 KiB grant while the link takes no beat for 3,000 cycles, then
       sixteen 4 KiB writes granted in 1 KiB RTTs while every AXI read takes
       3,000 cycles
     - no Data Out beat while the link is held, every RTT served, Data Out
       bytes and entries
   * - ``axi_reads_full``
     - every AXI read takes 1,000 cycles, with out-of-order and in-order
       returns. Four 16 KiB writes keep Data Out reads open while 512-byte
       reads with short list entries arrive on six more SQs every 150 to
       400 cycles
     - 16 reads outstanding reached, no AR handshake with 16 open, an AR
       within 16 cycles of a last R beat that left 15 open (the held
       seventeenth read), ARLEN + 1 beats per read with RLAST on the last
       and the data of the oldest read of its ID, no read left open, every
       Data Out byte, every entry and the memory image

Link resets
-----------

The engine and the link layer can be reset apart, and each tells the other
through its run output. In the plain testbench the link models play the link
layer's side: they drive ``link_run_i`` (high unless a test resets the link)
and read ``link_run_o``. A link reset is played the way the link block
behaves. The models stop taking and offering beats, hold the run input low
for 2 to 6 cycles, drop the rest of the open packet in each direction, and
move nothing in the cycle after. When ``link_run_o`` is low they drop the open
packets as well and keep whole every packet of which no beat was taken. Over
the link (``TB_OVER_LINK``) the link blocks drive the run signals instead, and
these tests are refused.

Every test checks that ``link_run_o`` is low in reset and high from the first
cycle after it. After a transmit packet is cut, the first beat the engine
offers from the third cycle of the low run input on must start a UPIU, and no
remaining data beat of a cut Data Out may be offered for the rest of the test.
The engine registers its run input and may hold its last beat until its copy
is low, so the first two cycles are not checked.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``link_cut_data_out``
     - a 16 KiB grant whose first 8 KiB Data Out segment loses its link
       after 190 to 210 beats, a second write granted alongside, then ten
       mixed commands
     - no remaining beat of the cut segment offered, the next beat offered
       starts a UPIU, the second segment whole at offset 8,192, the write
       completed by the device's answer with error 0 after the device got
       8,192 bytes, later packets whole, nothing logged
   * - ``link_cut_data_in``
     - a 16 KiB Data In cut at a random data beat with another read's Data
       In right behind it, a Data In of the other read cut right after its
       header and sent again, then a 4 KiB Data In for a tag that is not
       live cut in its data segment
     - 0x15 logged and in both reads' entries, the bytes of the beats
       carried written and none past them, the next Data In taken at the
       offset after the declared length, or at the same offset after the
       header-only cut, the packet behind each cut parsed as its own, the
       stray packet counted as late traffic with nothing logged
   * - ``link_cut_response``
     - a 52-byte CHECK CONDITION Response cut after 4 to 6 beats with a
       TEST UNIT READY's Response right behind it, then the whole Response
     - the 48-byte response buffer holding the beats carried and zeros, the
       command not answered by the cut packet, the Response behind it
       completing its own command, 0x15 logged and in the entry
   * - ``engine_reset_alone``
     - the engine reset for 3 to 20 cycles while a Data Out and a Data In
       are open and the link models stay up, a register write and read in
       the first cycle after reset, then 12 reads and writes
     - ``link_run_o`` low in reset and high in the first cycle after, both
       open packets dropped at the link, every packet the link held
       delivered whole and counted in LATE_COUNT with nothing logged, the
       first beat after the reset starting a UPIU, later traffic clean
   * - ``link_run_idle``
     - link resets of 2 to 6 cycles during 24 mixed commands with 60%
       transmit ready and 20% receive gaps. Every 20 to 300 cycles the
       models stop starting packets, and the run input falls once both
       streams are between packets
     - no packet cut, every entry and the memory image, no error or late
       packet, at least 20 resets with some over a first beat offered and
       not taken and some over a packet waiting at the link

On the engine with its run ports every line passes in Verilator (under 25 s
each) and in the simulator. With ``link_run_i`` tied high in a copy of the
testbench, as for an engine without the port, three tests fail:

- ``link_cut_data_out``: a data beat of the cut segment is offered as the
  first beat of the next packet.
- ``link_cut_data_in``: the header of the other read's Data In is written into
  the cut read's buffer.
- ``link_cut_response``: the next Response is taken as the rest of the cut
  one, so the buffer holds its bytes and its own command never completes.

``engine_reset_alone`` fails the run output check when ``link_run_o`` stays
high. ``link_run_idle`` passes either way, because an engine that ignores its
run input also changes nothing when no packet is open.

Cover points
------------

``make coverage`` scores the cover points of ``dv/coverage/points.tsv``, which
names the tests that reach each one. Where each kind of point sits is
described in ``doc/verification.rst``. The table gives the groups and the
tests that reach them in the last full run.

.. list-table::
   :header-rows: 1

   * - Group
     - Cover points
     - Reached by
   * - Receive stream
     - ``rx_header_cut_c``, ``rx_data_cut_c``, ``rx_overrun_c``,
       ``rx_rtt_back_to_back_c``, ``rx_stall_c``, ``rx_data_in_32mib_end_c``
     - ``malformed_packets``, ``din_cut_short``, ``rtt_back_to_back``, the
       ``perf_*`` tests. The 32 MiB point only in a run of ``xfer_32mib``
       outside ``make coverage``
   * - Transmit stream
     - ``tx_stall_c``, ``tx_command_after_dout_c``, ``tx_tm_request_c``,
       ``tx_query_request_c``, ``tx_nop_out_c``, ``tx_command_no_data_c``,
       ``tx_data_out_32mib_end_c``
     - ``rw_random``, ``perf_write_fill_*``, the task management tests,
       ``query_read_write``, ``tur``. The 32 MiB point only in a run of
       ``xfer_32mib`` outside ``make coverage``
   * - AXI port
     - ``axi_reads_full_c``, ``axi_writes_full_c``, ``axi_read_error_c``,
       ``axi_write_error_c``, ``burst_split_4k_c``
     - ``perf_write_latency_busy``, ``axi_errors``, ``dout_read_error``, the
       ``perf_*`` tests, ``axi_reads_full``
   * - Interrupts and reset
     - ``irq_upper_queue_c``, ``coalesce_count_1_c``,
       ``coalesce_count_255_c``, ``coalesce_timer_c``,
       ``reset_mid_traffic_c``
     - ``interrupts``, ``coalesce_count_255``, ``rw_random``,
       ``reset_mid_traffic``
   * - Queues
     - ``sq_depth_2_wrap_c``, ``sq_depth_4096_wrap_c``,
       ``cq_depth_2_wrap_c``, ``cq_depth_4096_wrap_c``, ``cq_full_c``,
       ``wrr_weight_1_turn_passed_c``, ``wrr_weight_255_turn_kept_c``
     - ``queue_depths``, ``cq_full``, ``sq_weights``
   * - Tags
     - ``tag_limit_1_waiting_c``, ``tag_all_live_c``
     - ``tag_limit_one``, ``write_early_answer``, ``tm_lu_reset_other_lun``
   * - Grants and Data Out
     - ``rtt_tag_grants_full_c``, ``rtt_grant_table_full_c``,
       ``rtt_dout_buffer_full_c``
     - ``grant_table_full``, ``perf_write_fill_q32``, ``rw_one_queue``
   * - Scatter lists
     - ``scatter_one_byte_entry_c``
     - ``one_byte_entries``, ``query_write_cases``
   * - Task management results
     - ``tm_<function>_<result>_c`` for Abort Task, Clear Task Set, Logical
       Unit Reset, Target Reset and Query Task, each answered complete,
       succeeded or failed, rejected, timed out and ended by device lost,
       ``tm_abort_task_not_found_c``, ``tm_query_task_not_found_c``,
       ``tm_unknown_function_c``, ``tm_late_answer_c``
     - ``tm_outcomes``, ``tm_registers``, ``reject_tm_request`` and the other
       task management tests
   * - Abort Task targets
     - ``tm_target_queued_c``, ``tm_target_sent_c``,
       ``tm_target_mid_data_c``, ``tm_target_grants_held_c``,
       ``tm_target_answered_c``
     - ``tm_abort_phases``
   * - Error log
     - one ``err_*`` point for each code the log takes (0x10 to 0x18, 0x20
       to 0x25, 0x40 to 0x44) and ``late_traffic_c``
     - ``rx_check_errors``, ``malformed_packets``, ``axi_errors``,
       ``dout_read_error``, ``descriptor_checks``, the task management
       tests, ``late_traffic``, ``list_entry_errors``

The coverage run of release 1.1 reached 94 of the 96 points. The other two
are listed with their reasons in ``dv/coverage/known_misses``:

- ``rx_data_in_32mib_end_c`` and ``tx_data_out_32mib_end_c``. Only
  ``xfer_32mib`` moves 32 MiB. It needs 4.7 million cycles, so it runs in the
  second simulator from ``dv/tests/testlist_long``, which records no
  coverage. One run of it alone on the instrumented top level hit both.

Protocol model counterexamples
------------------------------

Each counterexample of the protocol models (``doc/protocol_model.rst``)
becomes a directed test. Those that need no task management are covered now.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Covered by
   * - ``rx_answer_wrong_kind``
     - ``answer_kind_mismatch``
   * - ``rx_back_to_back_rtt``
     - ``rtt_back_to_back``
   * - ``dout_grant_after_check_condition``,
       ``dout_early_answer_discards_grant``
     - ``write_early_answer``
   * - ``cpl_single_pick_long_write``
     - ``rw_random`` with the retire picker's assertion (not yet a directed
       test with a slow entry write response)
   * - ``sq_head_out_of_order_fetch``
     - the SQ head check of every test under out-of-order memory returns
       (not yet a directed test)

The task management counterexamples are covered by the tests below.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Covered by
   * - ``tm_reject_names_slot``
     - ``reject_tm_request``, ``tm_reject_slot``
   * - ``tm_software_timeout``
     - ``tm_software_slot_timeout``
   * - ``tm_stale_answer_after_timeout``
     - ``tm_stale_answer_after_timeout``
   * - ``tm_abort_targets_query_tag``
     - ``tm_abort_targets_query_tag``
   * - ``tm_abort_unsent_command``, ``tm_abort_answered_unsent_command``
     - ``tm_abort_queued_command``
   * - ``esc_step_after_answer``
     - ``tm_escalation_response_race``
   * - ``tm_failed_abort_after_lost_traffic``
     - ``tm_failed_abort_lost_rtt``
   * - ``esc_two_tags_expire_together``
     - ``tm_expire_together``
   * - ``tm_lu_reset_command_on_wire``, ``tm_lu_reset_command_offered``
     - ``tm_lu_reset_stalled_command``
   * - ``tm_walk_join_mid_pass``
     - ``tm_walk_join``

Task management
---------------

The device model takes a Task Management Request at its last beat, without
waiting for room on its own transmit side, and answers it by a policy set per
slot or per request: FUNCTION COMPLETE, FUNCTION SUCCEEDED, FUNCTION FAILED,
Reject, never, or a test's own answer at a chosen moment. A successful Abort
Task, Clear Task Set, Logical Unit Reset or Target Reset stops the tasks it
names when the request is taken, except tasks whose answer is already queued.
Resets other than Target Reset leave Queries and NOP OUTs alone, as the
engine does. Query Task answers FUNCTION SUCCEEDED while the device holds the
task. The device also checks every request's header and that each slot takes
its next free sequence number.

The reference model predicts:

- response 0x81 for every command the device stopped, because nothing else
  will answer it, and the device's own answer for every other command;
- 0x82, 0x84, 0x85 and 0x86 where a test sets up device lost, a target not
  found, a timeout or an unknown function;
- the task management entry of every request (slot, function, SQ, command
  identifier and response), matched per slot in any order across slots, with
  the response taken from what the device sent back before the entry;
- TM_STATUS from the entry's response, and the ERR_LOG entries of each case as
  a set where the order is free.

The doorbell to request time is measured from the rising edge that accepts
the doorbell write to the first beat of the request on the transmit stream.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``tm_registers``
     - reset values, clamping of TICK, CMD_TIMEOUT and TM_TIMEOUT, field
       widths, slot 7 writes, an unknown function, TM_CQ moved
     - read-back values, outcome 6 and entry 0x86, INT_CAUSE.TM as RW1C and
       its interrupt under INT_MASK
   * - ``tm_abort_races_response``
     - Abort Task and the tag's Response in both orders
     - the first answer wins, the second Response is late traffic
   * - ``tm_rtt_while_aborting``
     - RTT after the request is on the link
     - error 0x18 logged, no Data Out, entry 0x81 with error 0x18
   * - ``tm_failed_abort_lost_rtt``
     - the same RTT, then FUNCTION FAILED
     - the tag expires at once and slot 7 aborts it (DR-7)
   * - ``tm_lu_reset_other_lun``
     - Logical Unit Reset of LUN 0 while LUN 1 streams reads, at 32 queues
       with 256 tags in flight and at 1 queue with 4 tags
     - LUN 0 commands aborted, LUN 1 untouched, request within 300 cycles
   * - ``tm_lu_reset_stalled_command``
     - transmit ready low, the reset doorbell swept across the Command's
       offer
     - a Command that reaches the device first is in scope (DR-11)
   * - ``tm_walk_join``
     - Abort Task walk, a reset joining it, then all seven software slots
       busy over 128 tags
     - every request within 300 cycles of its doorbell (DR-12)
   * - ``tm_clear_task_set``, ``tm_target_reset``
     - three requests under read and write traffic on four LUNs
     - every entry and the memory image
   * - ``tm_escalation_fatal``
     - silent device through Abort Task, Logical Unit Reset and Target Reset
     - entries 0x85 then 0x82 for every command, FATAL, INT_CAUSE, a slot
       doorbell and fetching while FATAL, recovery by CTRL.ENABLE
   * - ``tm_expire_together``
     - six commands expiring in one sweep
     - each escalated and aborted, six 0x44 entries logged (DR-8)
   * - ``tm_dout_read_error_abort``
     - read error in the second Data Out segment of a write that the device
       never answers, reads and writes on other LUNs
     - at most two segments sent, the tag expired and aborted by slot 7,
       error 0x20 kept, 0x20, 0x24 (if padded) and 0x44 logged (DR-6)
   * - ``tm_timeout_max``
     - CMD_TIMEOUT 32,767 with TICK 256 (8.4 million cycles)
     - expiry inside the window of CMD_TIMEOUT to CMD_TIMEOUT + 2 ticks
       (DR-16)
   * - ``tm_reject_slot``
     - Logical Unit Reset and Abort Task rejected, eight commands live
     - outcome 3, entry 0x80, no command answered (R2-1)
   * - ``tm_software_slot_timeout``
     - Logical Unit Reset never answered, TM_TIMEOUT 2
     - outcome 4 inside the timeout window, 0x42 logged, scope released,
       next request skips the held sequence number (R2-2)
   * - ``tm_stale_answer_after_timeout``
     - escalation Abort Task times out, its answer arrives during the Logical
       Unit Reset
     - the old answer is late traffic and does not end the reset
   * - ``tm_lu_reset_query``
     - Logical Unit Reset and Clear Task Set next to Queries on the same LUN
       byte
     - SCSI commands aborted, Queries end with their own answer (R2-3)
   * - ``tm_abort_queued_command``
     - Abort Task of a command queued behind a stalled one, and of one whose
       scatter list read is outstanding
     - command never sent, entry 0x81, tags reused cleanly (R2-4)
   * - ``tm_escalation_response_race``
     - Response ahead of the escalation abort's answer, and a Response
       during the escalation reset that then times out
     - ladder ends, no Target Reset (R2-5)
   * - ``tm_abort_targets_query_tag``
     - Abort Task and Query Task naming a Query, a NOP OUT, no command and
       the wrong SQ
     - outcome 2, entry 0x84, nothing sent
   * - ``tm_query_task``
     - Query Task answered SUCCEEDED, FAILED and Reject
     - entries, the target keeps its own answer
   * - ``tm_slot_busy_doorbell``
     - second doorbells of busy slots 0 and 3
     - BUSY at once, 0x41 logged with the slot, one request per slot
   * - ``query_write_abort``
     - Abort Task naming a Query write that waits for its data, a Logical
       Unit Reset of its LUN byte next to a sent command, and a Query write
       that expires while its data read is outstanding
     - outcome 2 with nothing sent, the reset leaves the Query write alone,
       the escalated Query write starts at Target Reset, is never sent and
       ends with 0x81 and error 0x44
   * - ``tm_abort_races_held_response``
     - a Data In of 4 to 64 KiB, or up to 24 other Responses, then the
       target's Response and a successful Abort Task answer back to back on
       the link, with AXI write addresses or data held or slowed so the
       Response waits for its response buffer write (R3-3)
     - the Response answers the command with its own status, not 0x81
   * - ``tm_timeout_raised``
     - CMD_TIMEOUT raised from 0 to 1,000 on a command live for 65,552 ticks
       of 256 cycles (R3-7). At 17 million cycles it runs from
       ``dv/tests/testlist_long`` in the second simulator, which takes 4 to
       7 minutes on a loaded machine
     - escalation request within 2 ticks, 8 cycles and the walk bound of the
       write
   * - ``tm_timeout_raised_young``
     - 256 live commands a few ticks old while CMD_TIMEOUT goes from 0 to
       1,000 ticks and back six times, 4 to 40 idle cycles after each write
     - nothing expires: no 0x44 logged, INT_CAUSE.ERROR clear, no request
       from slot 7, then every command completes with the device's status
       and error 0
   * - ``tm_lu_reset_write_stream``
     - Logical Unit Reset of LUN 0 while LUN 0 and LUN 1 writes stream 64 KiB
       Data Out segments
     - request by the later of 300 cycles and one cycle after the packet on
       the link, no reset LUN segment starts after it, LUN 1 data intact,
       LUN 0 writes end with 0x81
   * - ``tm_random``
     - random reads and writes on three queues with random aborts, Query
       Task and resets, backpressure on every port
     - every entry and the memory image
   * - ``tm_outcomes``
     - each of the five functions answered FUNCTION COMPLETE, FUNCTION
       SUCCEEDED, FUNCTION FAILED and Reject, Abort Task and Query Task naming
       no command, all five timing out at once, and all five waiting when the
       escalation of two silent commands declares the device lost
     - every entry and TM_STATUS, targets aborted only on success, five 0x42
       logs, then 0x44, 0x42 and 0x43 for the escalation
   * - ``tm_abort_phases``
     - Abort Task of a command sent with no data moved, part way through its
       Data In, holding two grants whose data reads are slow, answered with
       its entry waiting behind a full CQ, and allocated with its scatter list
       read outstanding
     - the phase holds at the doorbell and when the request reaches the
       device, entries 0x81 and 0x84 (answered target), the data that moved
       before the abort

Recovery cases found by reading
-------------------------------

Two cases of the known issues were found by reading the design and had no
run behind them. We test both at the ports. The AXI port monitor keeps every
AR and AW with the cycle of its last R beat or its B, so each read and write
is matched to a command by its scatter list, data and response buffer
addresses.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``device_lost_prefetch``
     - TAG_LIMIT 2, a silent device and CMD_TIMEOUT 4 ticks of 256 cycles.
       Two data commands on short odd entries are live, and four more wait
       in the prefetch buffer while slot 7 climbs to the device-lost
       verdict. Two descriptors are posted as the Target Reset leaves, with
       their reads slowed to 3,000 cycles so they land after the verdict,
       and two more are posted while FATAL is set. After recovery by
       CTRL.ENABLE the tag limit is raised to 256 and a command is held on
       every tag at once
     - the six commands allocated while FATAL complete with status 0,
       response 0x82, error 0 and residual 0, with no AXI access to their
       lists, data or response buffers and nothing at the device. The live
       two end with 0x82 and 0x44. Three 0x85 entries of slot 7, 0x44 twice,
       0x42 three times and 0x43 logged. No packet on the transmit stream
       from the Target Reset to recovery, the SQ head at 8 and nothing
       fetched while FATAL, the two held descriptors run after recovery, and
       all 256 tags live at once
   * - ``dout_answer_list_refill``
     - DOUT_SEG of 4 or 8 KiB by seed, a manual write of six segments over
       entries of 64 to 120, 120 to 200 or 64 to 200 bytes at odd
       addresses, granted as two RTTs of three segments. A CHECK CONDITION
       Response, or an Abort Task answered FUNCTION COMPLETE, lands inside
       the first, second or third segment while it is on the link. Two
       writes and a read on other LUNs run alongside, two rounds of each
       kind, then a command on every tag at once
     - the entry against the model, the segment on the link at the answer
       sent whole, no later Data Out segment of the tag, no data read past
       the bytes the 8 KiB Data Out buffer could already hold behind that
       segment and no list read more than 8 entries past them, no read of
       the command's list or data after its entry write, and the entry
       within 2 x 256 + 1 + 64 cycles of the answer, the last Data Out beat
       and the last read or write of the command, whichever is latest

An answer counts as taken 32 cycles after the Response's last beat, and an
Abort Task marks its target by 300 cycles after the doorbell. A round fails
if its segment ended before that point. The specification does not say
whether a segment whose reads have begun but which never reaches the link
may still be read after the answer, so those reads are counted and printed,
not failed. The bound properties of ``dv/formal/mo_fv_props.sv`` run in both
tests, and ``busy_after_answer_a`` is the check that the busy bit of an
answered tag does not rise again.

Stress
------

``tm_stress`` runs the engine at 32 queues with a tag limit of 256 and keeps
at least 200 tags live, while aborts, Query Tasks and resets land on tags in
every phase. Each of the 32 SQs (16 entries, weight 1 to 4, eight CQs, half
of them coalescing by interrupt) posts 20 commands, 640 in all:

- READ(10) and WRITE(10) of 1 to 24 blocks of 512 bytes on 16 LUNs, reads
  35% to 55% of them by seed, and TEST UNIT READY for the rest;
- a few answered with CHECK CONDITION after part of their data, or BUSY;
- one scatter list in 16 read with 2,500 cycles of latency, which keeps its
  tag allocated with the Command unsent.

The device answers each command 4,000 to 14,000 cycles after it arrives and
picks the next tag to serve at random, so Data In (1 to 2 KiB) and RTTs (512
bytes to 2 KiB) of many tags interleave. DOUT_SEG is 512 and GRANT_LIMIT 4.
Every port sees backpressure: 80% ready on the transmit stream and the AXI
request channels, 15% gaps on the receive stream and the AXI responses, 150
cycles of memory latency with up to 120 of jitter, and out-of-order,
interleaved read data. Once the device has held 200 tags, transmit ready
drops to 5% for 3,000 to 6,000 cycles every 3,000 to 8,000 cycles, with Data
In cut to 256 bytes meanwhile, so RTTs outrun Data Out and the engine's
table of 32 grants fills.

From the same point a free slot of 0 to 6 is rung every 100 to 700
cycles: Abort Task (50%), Query Task (36%), Logical Unit Reset (7%) and Clear
Task Set (7%), answered FUNCTION COMPLETE or FUNCTION SUCCEEDED.
Abort Task and Query Task choose their target by phase, and the least hit
phase is chosen more often:

.. list-table::
   :header-rows: 1

   * - Phase
     - Target at the doorbell
   * - unsent
     - posted, its Command not at the device (a slow list is preferred)
   * - waiting
     - sent, no data moving, or all data moved and no answer yet
   * - mid-data
     - part of its Data In sent or Data Out received
   * - grants held
     - a write with grants not fully received
   * - response in flight
     - its Response queued in the device model or on the link
   * - answered
     - Response delivered, completion entry not yet seen

The outcome of a request depends on where the walk meets the target, so the
reference model accepts each outcome that the specification allows and
checks its consequences:

- A targeted request ends with 0x84 and sends nothing only if the target's
  answer had reached the engine, or its Command reached the device after the
  doorbell (no tag when the walk passed).
- Such a request still takes the slot's next sequence number, because a
  request takes its number when its doorbell is accepted (Task management
  and recovery, Timeouts and sequence numbers).
- An Abort Task that reaches the device before its target's Command means the
  Command was dropped. The command completes with 0x81 and must never reach
  the device.
- ERR_LOG holds only 0x18 and, for an RTT behind a dropped one, 0x11, because
  the offset check comes before the aborting check.

At the end the test prints the commands, the peak of live tags, the peak of
grants on one tag and across tags, the requests by function and response,
and the tags hit by each function in each phase. It fails if the peak is
below 200 tags, no tag held 4 grants, fewer than 32 grants were open across
tags, a function never hit a tag, or no request hit a tag unsent, mid-data,
with grants held or with its Response in flight.

``tm_stress`` seeds 1 and 2 are in ``dv/tests/testlist`` and seeds 3 to 8 in
``dv/tests/testlist_long``. We ran all eight in Verilator, seeds 1 to 8 in
the simulator, and ``tm_abort_slow_list`` and ``tm_abort_list_queued`` in
both. Every run posted 640 commands. Requests are counted by function over all Abort Task, Query Task,
Logical Unit Reset and Clear Task Set requests of the run, and a result of
0x84 means the request found nothing and sent nothing.

.. list-table:: Verilator runs
   :header-rows: 1

   * - Seed
     - Peak live tags
     - Grants peak (one tag, all tags)
     - Requests (AT, QT, LUR, CTS)
     - AT and QT ending with 0x84
     - Result
     - Run time
   * - 1
     - 222
     - 4, 50
     - 103, 85, 16, 23
     - 28, 29
     - passes
     - 48 s
   * - 2
     - 205
     - 4, 52
     - 93, 78, 25, 19
     - 25, 28
     - passes
     - 54 s
   * - 3
     - 208
     - 4, 51
     - 114, 95, 20, 16
     - 40, 29
     - passes
     - 56 s
   * - 4
     - 228
     - 4, 49
     - 89, 55, 13, 24
     - 28, 13
     - passes
     - 52 s
   * - 5
     - 241
     - 4, 49
     - 85, 70, 17, 17
     - 26, 18
     - passes
     - 48 s
   * - 6
     - 255
     - 4, 51
     - 102, 86, 15, 13
     - 33, 30
     - passes
     - 55 s
   * - 7
     - 208
     - 4, 49
     - 119, 63, 18, 16
     - 37, 21
     - passes
     - 51 s
   * - 8
     - 214
     - 4, 46
     - 104, 70, 18, 13
     - 31, 24
     - passes
     - 44 s

Every run hit tags unsent, waiting, mid-data, with grants held, with the
Response in flight and answered.

Seeds 1, 4 and 6 used to fail ``busy_after_answer_a``. In each case an Abort
Task found its target unsent, the device answered 40 cycles after taking the
request, and 240 to 4,500 cycles later the DMA busy bit of the tag rose. The
target was waiting in the allocation queue of the list prefetch, whose head
waits while all four release slots are reserved (by first list reads still
outstanding, with 2,500-cycle lists, or by released commands while transmit
ready was low). Its busy bit was low there, and its list read started after
the answer. The busy bit now stays up from the allocation of a tag whose list
must be read (Microarchitecture, List wait).

``tm_abort_slow_list`` did not reproduce this, because its target is alone and
its list read starts at once. ``tm_abort_list_queued`` holds the four release
slots with four reads whose lists take 2,500 cycles, then aborts a read and in
a second round a write queued behind them, with the device answering FUNCTION
COMPLETE 40 cycles after the request. It expects response 0x81 for the target,
no Command at the device, and the four reads completed normally. On the RTL
before the change it fails ``busy_after_answer_a`` in both rounds.
