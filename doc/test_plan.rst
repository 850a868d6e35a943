Test plan
=========

The block is verified at the top level by a directed SystemVerilog
testbench (``dv/tb``). A behavioural device model serves LUNs and W-LUNs,
and a transaction-level reference model written from ``doc/interface.rst``
predicts every completion entry and the host memory image. The memory model
applies a write only when it returns the write response, so an entry that
overtakes its data is caught when the entry is checked. The tests run in
Verilator with assertions on and in the simulator, four-state and from a
random two-state start. The DMA and the common parts also have unit benches
(``dv/unit``).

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

The others (``tm_reject_names_slot``, ``tm_software_timeout``,
``tm_stale_answer_after_timeout``, ``tm_abort_targets_query_tag``,
``tm_abort_unsent_command``, ``tm_abort_answered_unsent_command``,
``esc_step_after_answer``, ``tm_failed_abort_after_lost_traffic``,
``esc_two_tags_expire_together``, ``tm_lu_reset_command_on_wire``,
``tm_lu_reset_command_offered``, ``tm_walk_join_mid_pass``) wait for task
management and are in the list below.

Planned with task management
----------------------------

These cases wait for the task management slots, walks, per-tag timer and
escalation ladder. Each becomes a directed test.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``tm_abort_races_response``
     - Abort Task and the tag's Response cross, in both orders; the first
       answer wins
   * - ``tm_rtt_while_aborting``
     - an RTT arrives for a tag being aborted; dropped, no Data Out, tag
       marked as having lost traffic
   * - ``tm_lu_reset_other_lun``
     - Logical Unit Reset on one LUN while another LUN streams
   * - ``tm_lu_reset_stalled_command``
     - a Command held on the link by ready low when the walk starts counts
       as sent (DR-11)
   * - ``tm_walk_join``
     - a reset doorbell during an Abort walk and with every slot busy; walk
       finishes within 300 cycles (DR-12)
   * - ``tm_clear_task_set``, ``tm_target_reset``
     - under traffic
   * - ``tm_escalation_fatal``
     - a silent device taken through Abort Task, Logical Unit Reset and
       Target Reset to the fatal state, and recovery by enable
   * - ``tm_failed_abort_lost_rtt``
     - an abort answered with a failure after an RTT was dropped (DR-7)
   * - ``tm_expire_together``
     - several tags expiring in one sweep (DR-8)
   * - ``tm_timeout_max``
     - timeout at the largest allowed setting (DR-16)
   * - ``tm_reject_slot``
     - a Reject of a Task Management Request ends its slot with a
       non-success result (R2-1)
   * - ``tm_software_slot_timeout``
     - an unanswered software request times out and releases its scope
       (R2-2)
   * - ``tm_lu_reset_query``
     - a Logical Unit Reset leaves a Query on the same LUN byte alone
       (R2-3)
   * - ``tm_abort_queued_command``
     - an aborted command still queued in the transmit builder is dropped
       and its tag is not reused before the builder lets go (R2-4)
   * - ``tm_escalation_response_race``
     - a Response that arrives during an escalation lap ends the
       escalation (R2-5)
