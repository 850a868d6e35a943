Link verification
=================

The link block is checked in three environments, each written from the
interface specification by engineers who did not read the RTL, with one
reference model of a link end (``dv/link/tb/tb_link_model_pkg.sv``) and one
channel model (``dv/link/tb/tb_link_channel.sv``, 64 cycles each way, keeping
word order, with random and one-shot drops, bit errors, control flag flips and
symbol error flags). The unit benches and the peer tests added for coverage
and for the review findings came later, and the authors of the unit benches
and of the coverage tests had read the units. Their expected values still
come from the specification and from the stimulus.

.. list-table::
   :header-rows: 1

   * - Environment
     - Bench and test list
     - Contents
   * - Two ends through the channel
     - ``tb_link_pair``, ``dv/link/tests/testlist_pair``
     - random packets of 1 byte to 32 KiB both ways with random stalls and
       faults, restarts, a reset of one end, and the four targets
   * - One end against a scripted peer
     - ``tb_link_peer``, ``dv/link/tests/testlist_peer``
     - the directed cases: lost and corrupted words of every kind, credit
       starvation, duplicates, sequence wrap, the full window, every protocol
       and frame error, the replay limit, INIT while up, the Init phases,
       resets of either end and link down with the upper side stalled
   * - The engine through two ends
     - ``tb_top`` built with ``TB_OVER_LINK``, ``dv/link/tests/testlist_ufshc``
     - ``read_96k``, ``write_64k`` and ``rw_random`` with channel faults, with
       the engine's own checks and a scoreboard of every packet
   * - Framer, sender and receiver units
     - ``dv/link/unit/framer``, ``dv/link/unit/sender``,
       ``dv/link/unit/receiver``
     - each path against its own scripted neighbours, including the timing
       targets of each side, and the framer against a frame table that holds
       push ready low for up to 3,000 cycles and frees late

``make link-test`` runs the first two environments and the unit benches in
Verilator and in the second simulator, and ``make link-ufshc-sim`` the third.
Both run in ``make ci``, where the Verilator runs of the link lists are those
of ``make coverage``.

The targets are measured by the pair bench. The throughput test counts new
frames' payload words on each end's PHY transmit port over the middle half of
the phase's payload, with the PHY always ready. The error test corrupts one
data frame in 1,000 at random bits and compares its throughput with an
error-free phase of the same run, over the middle 90%. The replay test
measures from the NAC's last cycle on the PHY receive port to the first replay
word offered, with each NAC arriving during a 256-byte frame.


Stale words after a reset
-------------------------

These tests run in the scripted-peer bench with 64 cycles of channel latency,
and the test writes the peer's words itself. ``INIT_TIMER`` is 1,024 or the
least value that the interface specification allows for that channel (Timer
bounds), 168 cycles. The phase number starts at 1 after every reset, so the
words left from the peer's first session echo the block's new phase.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``stale_words``
     - the peer's flagged INIT, AFC and a one-frame packet from the first
       session, still in the channel when the block is reset and enabled, and
       then the peer's new Init phase 1
     - the block stays in Init through the old words and drops the frame, the
       old packet never reaches ``up_rx``, and the link comes up on the new
       phase and carries traffic
   * - ``stale_init_alone``
     - as ``stale_words`` with a single stale INIT, with the heard flag
       (``HEARD=1``) and without it
     - the INIT neither makes the peer heard nor takes the link up
   * - ``stale_min_timer``
     - the least ``INIT_TIMER``, with the stale words ending one cycle before
       the quiet time and the peer's new INIT arriving in the next cycle
     - as ``stale_words``
   * - ``stale_quiet_edge``
     - a stale flagged INIT swept from 4 cycles before to 4 cycles after the
       end of the quiet time at the least ``INIT_TIMER``, also with the PHY
       holding the first INIT for 100 cycles (``HOLD=100``)
     - ignored when it arrives before the end and taken from the end on,
       counted from the cycle in which the PHY took the first INIT


Run signals
-----------

These tests also run in the scripted-peer bench, which plays the engine. It
drives ``up_run_i`` low for three cycles, offers and takes no beat then and in
the cycle after, and ends its own open packets as the engine's interface
specification requires. Assertions in every peer test check that
``up_run_o`` is low in reset and high from the first cycle after it, and that
``up_tx_ready_o`` and ``up_rx_valid_o`` are low in every cycle after one with
``up_run_i`` low.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``run_tx_cut``
     - ``up_run_i`` low after beat 20 (``BEATS=20``), beat 3 or beat 16 of a
       1,000-byte packet, with 64-byte frames, so that beat 16 closes a frame
       and leaves the open one empty
     - the frames closed before are sent and the open one is not,
       ``TX_DISCARDS`` counts the packet once and ``DISCARD`` is set, and the
       next packet is sent whole from a first-flag frame
   * - ``run_rx_cut``
     - ``up_run_i`` low after 5 beats of a 2,000-byte packet, and again while
       the first beat of a packet is offered and not taken
     - the rest of the open packet is not offered and is counted once in
       ``RX_DISCARDS``, the packet after it arrives whole, and so does the
       packet not yet taken
   * - ``run_rx_first_open``
     - a first-flag frame after a packet whose last frame never came, once
       with delivery running and once with the upper side holding every beat
     - the open packet is ended by a cut beat and counted once in
       ``RX_DISCARDS``, and the next packet arrives whole
   * - ``run_reset_first_cycle``
     - a reset of the block in mid-packet both ways, with a new packet
       offered and ``STATUS`` read in the first cycle after it
     - no beat is taken or offered in that cycle, ``STATUS`` reads Down, and
       every packet after the bring-up arrives whole


Formal proofs
-------------

We prove three properties of the link block with SymbiYosys, each on the
smallest group of units that holds it, at ``mo_link_pkg::MoLinkSmallCfg``
(64-word buffers, an 8-entry frame table and 8 receive frames).

Each harness in ``dv/formal`` instantiates its units, a free model of the link
state (``mo_link_fv_state``) in place of the link control, and a checker
module that keeps the bookkeeping of its property. Every input is free unless
an assumption below restricts it. The checker modules are shared with
simulation. Built for a proof (``FORMAL`` defined) they hold immediate
assertions and the assumptions of the harness, and otherwise they hold the same
properties as concurrent assertions and check the assumptions as assertions.

The state model moves from Down to Init, from Init to Up or Down and from Up to
Down whenever the solver asks, and drives the session and down pulses and
``session_afc`` as the control unit does. It keeps the rules that the units
rely on:

- Down to Init only while the sender is not busy, and never in the cycle of
  the down pulse;
- Init to Up only once the peer has been heard.

It does not follow protocol errors or the replay limit, so the link may stay
up after either, and the proofs cover that as well.

``make formal`` runs the three proofs and their cover jobs beside the
engine's, as described in the engine's verification notes. Each harness has
cover statements that show its antecedents can happen.

Times in the table are wall-clock seconds from one run of every formal job,
the engine's included, two at a time on a shared machine at a load average of
about 20. The whole run took 6.5 minutes, and the link cover jobs took 25 s
(``link_order``), 21 s (``link_credit``) and 123 s (``link_replay``).

Properties
~~~~~~~~~~

The commit order and credit proofs are unbounded, by k-induction with the
depth given. The replay buffer proof is bounded. It checks every trace of up
to 20 cycles from reset, which is long enough for the framer to take a frame,
the sender to send it, an AFC to free it and the framer to write its words
again (the cover job reaches that write in 17 cycles).

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Units
     - Engine
     - Time
   * - The receiver commits a frame only in Up, and only when a frame with
       the next number of the session, a start word, as many payload words as
       its byte count needs, an end word and no symbol error has ended since
       the last commit. The commit carries that frame's byte count and packet
       flags, and the expected number follows the commits.
     - ``link_order``
     - ``mo_link_receiver``
     - k-induction, depth 4, bitwuzla
     - 11 s
   * - The charge of committed frames not yet freed never exceeds the receive
       buffer
     - ``link_order``
     - ``mo_link_receiver``
     - same job
     - same job
   * - The sender chooses a new frame only in a session that has been up,
       after an AFC of the session, and only when its charge fits the last
       limit received less the charge of the new frames before it. Every frame
       chosen carries a number at most the table depth behind the next new
       number.
     - ``link_credit``
     - ``mo_link_sender``
     - k-induction, depth 3, bitwuzla
     - 13 s
   * - The framer writes a replay buffer word only when no frame holds it and
       pushes only frames whose words it has written. The sender reads only
       words of frames it holds, or after a link down those of the frame it is
       finishing. It sends only pushed frames, and frees them in order, each
       with its own word count and only after a session AFC has covered it.
     - ``link_replay``
     - ``mo_link_framer``, ``mo_link_sender``
     - bounded, depth 20, abc bmc3
     - 112 s

An AFC covers a frame when it names a number from that frame to the newest
frame sent, and the checker counts it only then. The sender counts a frame as
sent once it has chosen it, and the checker does the same in the proof.

Where the checkers watch
~~~~~~~~~~~~~~~~~~~~~~~~

In the proofs the credit and replay checkers see a start word in the cycle the
sender chooses it (its ``take_frame``), and the order checker sees each word
at the receiver's decode stage, two registers after the port. The sender's
output queue and the receiver's input registers only delay words in order,
and watching at the ports would need invariants of their contents as well.
For the replay proof this also counts frames as sent when the sender does, so
its AFCs can stay free. In simulation the checkers watch the ports.

The order proof leaves the CRC-32 out of the good frame and holds payload
words at zero. The solver could not show the checker's CRC network equal to
the receiver's in useful time, and payload words reach the commit only
through the CRC, which the end word can still make good or bad. Simulation
checks the CRC.

Invariants
~~~~~~~~~~

The two induction harnesses carry assertions about the internal state of their
units, which are proved along with the properties and keep the induction to
states that reset can reach. They name signals inside the units by
hierarchical reference, so a change to a unit may need its harness changed
with it, and the proof then fails rather than passing silently.

- ``link_order`` ties the checker's open frame to the receiver's framing
  stage, its newest queued frame to the end check stage and a queued frame to
  the result stage, and the receiver's free space to the buffer size less the
  charge held and the charge reserved by frames being written, checked or
  committed. The free space trails these by the cycle in which the receiver
  sums its changes.
- ``link_credit`` ties the checker's counts to the sender's next number and
  charge, and its limit to the sender's limit and to a received limit still
  in the sender's input register. The credit left trails the limit and the
  charge by a cycle, and a frame chosen in that cycle keeps the sender inside
  the frame until it is exact.

The replay buffer harness has no invariants. We tied every word of the
framer's ring to the frames held by the sender, the frame waiting to be pushed
and the open frame, and counted the sender's open frames against the end words
in its output queue, but an induction of depth 2 to 4 with these ran for 10 to
20 minutes without an answer. As assertions they also made each bounded step
about ten times slower, so the bounded proof runs without them.

Assumptions
~~~~~~~~~~~

Every harness starts in reset, and reset is free afterwards.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Jobs
     - Checked by
   * - The link state follows the rules of the state model above
     - all
     - ``no_down_to_up_a``, ``no_up_to_init_a``, ``no_init_after_down_a``,
       ``init_sender_idle_a``, ``session_afc_a`` in ``mo_link_ctl``
   * - Delivery frees 8 to 32 words of charge at a time, and no more than is
       held
     - ``link_order``
     - ``free_held_a``
   * - Every session AFC carries a limit less than 2^15 above the charge sent,
       and limits never move back
     - ``link_credit``
     - ``peer_credit_a`` for the first part. A limit that moves back is a
       protocol error, which ends the session
   * - A frame descriptor comes only in Up, holds 1 to ``MAX_PAYLOAD`` bytes
       and waits until taken unless the link goes down
     - ``link_credit``
     - ``push_stable_a`` in ``mo_link_sender``, and the framer itself in
       ``link_replay``
   * - One good control word at a time and none in Down, INIT requested only
       in Init and NAC only in Up
     - ``link_credit``, ``link_replay``
     - ``ctrl_one_kind_a``, ``ctrl_not_in_down_a`` in ``mo_link_receiver``,
       ``init_request_state_a``, ``nac_request_state_a`` in ``mo_link_ctl``
   * - Settings hold for the whole trace and lie in the ranges of the
       register map
     - ``link_credit``, ``link_replay``
     - not checked, settings are written only while the block is disabled
   * - An upper beat is held until taken
     - ``link_replay``
     - ``up_stable_a`` in ``mo_link_framer``

Payload words are held at zero in the transmit proofs as well (replay buffer
read data and upper data). Neither the sender's nor the framer's control
depends on them, so this only removes data from the proof.

Simulation
~~~~~~~~~~

``dv/formal/mo_link_fv_props.sv`` binds the three checkers into every
``mo_link`` at the configuration under test. It watches the PHY ports, the
frame descriptors, the replay buffer ports, the receiver's commits and the
received control words, and follows every replay buffer word at once. The
order checker there includes the CRC-32. A link testbench lists the three
checker files and ``mo_link_fv_props.sv`` after the design. With them bound,
eight tests of the two-instance bench (``pair_random`` seeds 1 and 6,
``pair_faults`` seeds 1 and 4, ``pair_restart``, ``pair_reset_one``,
``pair_stalls`` and ``perf_errors``, seed 1) passed in the first simulator,
and ``pair_faults`` seed 1 passed in the second, with no assertion fired.

At the port the replay checker counts a frame as sent when its start word is
offered, a few cycles after the sender has chosen it. An AFC naming a frame
in that gap is taken by the sender and ignored by the checker, which would
then report the frame's free. Only a faulty peer can send such an AFC.

Not proved
~~~~~~~~~~

- Payload values and the CRCs, which simulation checks.
- That frames received in Init are dropped. The order proof shows only that
  nothing is committed outside Up.
- Delivery, the link control and the register file.
- Progress, such as the replay of a lost frame or the return of credit.
- The default configuration, which is checked in simulation only.

Coverage
--------

``make coverage`` scores the link block beside the engine, through its own
target ``coverage-link``. The pair, scripted-peer, framer, sender and receiver
benches are built again with Verilator's line coverage and user cover points, every
line of their test lists runs, and the merged data of ``rtl/link`` alone is
scored against 90% of lines and of branches. The common parts are scored with
the engine. The engine-over-link bench is left out to keep the run short,
because it builds the whole engine testbench. Data files are named by test,
seed and plusargs, because the peer list runs one test and seed with several
settings.

The exclusions in ``dv/coverage/link_exclusions.tsv`` each carry a reason.
Besides the assertion blocks, they are:

- the range clamps of ``MAX_PAYLOAD`` and ``AFC_FRAMES`` in the register
  file. Each branch ends in a return inside a function, which Verilator's line
  coverage never counts as hit. The ``registers`` and ``init_phases`` tests
  write values on both sides of each range and check what reads back;
- the sender's guards against a ``REPLAY_TIMER`` or ``REPLAY_LIMIT`` of 0,
  which the register file never passes on.

Both pick their lines by a pattern of the source text (``re:`` in the lines
column), so they follow the code when lines move.

``dv/coverage/mo_link_cov_points.sv`` is bound into every ``mo_link`` and
reads the units' signals by hierarchical reference, so a renamed signal
breaks the coverage build instead of silently ending a count. Its cover
points take in every frame error kind, every protocol error, every change of
link state (Up to Down once per cause), every timer, the replay cases, the
flush cases and the meeting points listed under "Where requests meet" in the
interface specification. ``dv/coverage/link_points.tsv`` names the tests that
hit each one.

Tests added for coverage
~~~~~~~~~~~~~~~~~~~~~~~~

These run in the scripted-peer bench, with the peer's words written by the
test. Three of them sweep one event across another a cycle at a time, because
the bench cannot know the cycle in which the block sees either. Their checks
hold at every offset, and the cover points show that the sweep includes the
cycle in which the two meet.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``rx_missing_first``
     - frames that would open a packet without the first flag, between whole
       packets
     - each is committed, dropped and counted in ``RX_DISCARDS``, its credit
       returns, and only the whole packets are delivered
   * - ``rx_long_frame``
     - a frame of 70 payload words whose byte count needs 8, with a good CRC
     - one frame error and a NAC, then the frame is taken when resent
   * - ``init_phases``
     - INITs queued behind a PHY that takes nothing, Init left by clearing
       ``ENABLE``, and a peer INIT that arrives after an INIT of the first
       phase has left but before one of the second phase has
     - the early peer INIT does not count as hearing the peer, and the
       handshake completes on the next ones
   * - ``nac_meets_timer``
     - a NAC naming the oldest frame, swept across the cycle in which the
       replay timer runs out
     - exactly one replay from that frame at every offset
   * - ``credit_wrap``
     - 2,100 frames of 256 bytes, which take the advertised limit past 2^16
     - ``CREDIT`` and the AFC limit follow modulo 2^16, and every frame is
       delivered
   * - ``cause_write_meets_event``
     - a bad control word swept across a write of 1 to ``CTRL_ERROR``
     - the cause ends clear while the event precedes the write and set from
       then on, with one change over the sweep
   * - ``disable_meets_commit``
     - ``ENABLE`` cleared across the commit of a one-frame packet
     - each round either commits and delivers the frame or drops and counts
       it, and both outcomes occur

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from the coverage run of one ``bash .ci/run`` on
8 cores, with the quiet time and the run signals in the RTL. All 160 runs
passed. The two lines and one branch left are in ``mo_link_deliver``.

============================== ==================== ======
Measure                        Result               Target
============================== ==================== ======
Lines of ``rtl/link``          656 of 658 (99.7%)   90%
Branches of ``rtl/link``       503 of 504 (99.8%)   90%
Cover points                   55 of 55             all
============================== ==================== ======

An earlier run on the same machine took 12.3 min of CPU time, nearly all of
it in the builds, with the runs about 45 s.

Mutants
-------

Thirty rows of ``dv/mutants/mutants.tsv`` (m037 to m066) were drawn over the
six link units by ``dv/mutants/draw.py --units link``, 15 in control and 15 in
data, and committed before any run. ``make mutants-link`` applies each to a
copy of the tree and runs its test in the second simulator. All 30 are killed
except m041, which eqy proves equal to the design (``make mutant-equiv``) and
which is waived in ``dv/mutants/waivers.tsv``. Ten of the kills come from the
design's own assertions or the RAM wrapper's, not from bench checks. m037 is
run on the framer bench, because inside the block the sender never holds push
ready low while the framer offers a frame. The
Init phase change and the review fixes moved the lines of 16 rows without
changing their text, and their line numbers were updated.

The quiet time and the run signals moved the lines of eleven more rows, whose
line numbers were followed. m049's line, the acceptance of the first INIT of
a phase, was rewritten, so the row left the table and ``draw.py --units link
--count 1`` drew m067 (a data row in the framer) in its place. The link rows
now hold 14 control and 16 data rows, and m067 is killed by its drawn test.
