Verification
============

Formal proofs
-------------

We prove four properties of the engine with SymbiYosys at the small
configuration (``mo_pkg::MoSmallCfg``: 4 tags, 2 queues, 2 grants). Each one is
proved on the smallest group of units that holds it. A harness in
``dv/formal`` instantiates those units, drives every input freely except where
an assumption below restricts it, and keeps its own helper state and counters.
The properties in the harnesses are immediate assertions, because that is the
form the proof flow reads. The same properties are written as concurrent
assertions in ``dv/formal/mo_fv_props.sv`` for simulation.

Most harnesses watch one tag, and the Data Out proofs also one byte offset or
one segment. The solver picks them and holds them for the whole trace, so a
pass covers every tag and every offset. Each harness has cover statements that
show its antecedents can happen, and these run as their own jobs.

The proofs need SymbiYosys, Yosys with its ``read_slang`` front end (and the
``yosys-abc`` it ships), yices and bitwuzla on the path.

``make formal`` runs every job into ``$(BUILD)/formal``, ``JOBS`` at a time,
and prints one line per job with its result and run time. It fails if a proof
fails, times out (1,500 s per job by default, ``FORMAL_TIMEOUT``), cannot find
its tools or does not run. ``make ci`` runs it beside the other checks. A proof that
finds a bug stays in the list and is marked in ``dv/formal/run.sh`` as a known
failure with its reason.

Properties
~~~~~~~~~~

Every proof is unbounded. It uses either ``abc pdr`` or k-induction
(``smtbmc`` with the induction depth given). A k-induction harness carries
extra assertions about the internal state of its units, and these are proved
along with the property.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Units
     - Engine
     - Time
   * - No tag is handed out while live, counting a tag as live from its
       allocation to its free
     - ``tag_live``
     - ``mo_tag``
     - k-induction, depth 2, bitwuzla
     - 8 s
   * - The live flag of a tag in recovery is set from its allocation to its
       free
     - ``tm_retire``
     - ``mo_tm``
     - abc pdr
     - 767 s
   * - A tag gets one retire record per allocation, taken while it is live
       with its DMA busy bit clear, naming its own SQ and command identifier,
       and the busy bit stays clear until the free
     - ``tm_retire``
     - ``mo_tm``
     - abc pdr
     - same job
   * - A tag that is answered, drained, holds no grant and no pending command
       and is in no slot's scope has its retire record offered within 9 cycles
     - ``tm_retire``
     - ``mo_tm``
     - abc pdr
     - same job
   * - A byte of a tag goes into at most one Data Out segment, and only if a
       grant of that tag covers it
     - ``seg_fetch``
     - ``mo_rtt``
     - k-induction, depth 3, yices
     - 103 s
   * - The stop flag that the RTT engine registers for the grant in its cursor
       equals the stop bit of that grant's tag
     - ``seg_fetch``
     - ``mo_rtt``
     - k-induction, depth 3, yices
     - same job
   * - The Data Out buffer offers each segment record at most once, and only
       one that was cut
     - ``seg_offer``
     - ``mo_rtt_buf``
     - k-induction, depth 3, bitwuzla
     - 28 s
   * - A Data Out byte is pushed toward the link once for every segment taken
       that holds it, and each packet carries exactly its declared length
     - ``tx_bytes``
     - ``mo_tx``
     - k-induction, depth 2, yices
     - 41 s
   * - The link output register passes every pushed beat on once, in order
       and unchanged
     - ``tx_bytes``
     - ``mo_tx``
     - k-induction, depth 2, yices
     - same job
   * - A taken retire record gives exactly one command entry write, and the
       tag is freed only after that entry's own acknowledgement
     - ``cpl_once``
     - ``mo_cpl``
     - k-induction, depth 2, bitwuzla
     - 66 s

The four properties of the specification follow from these rows:

- No tag is allocated while live: ``tag_live`` for the allocator, and
  ``tm_retire`` for the live flags of recovery, which follow the same
  allocation and free events.
- Every Data Out byte lies inside a grant and is sent once: ``seg_fetch``, then
  ``seg_offer``, then ``tx_bytes``. Each step passes a byte on at most as
  often as it received it, and only the first step creates a segment, from a
  grant.
- Each accepted descriptor yields exactly one completion, after its writes are
  acknowledged: ``tm_retire`` for the single pick with the DMA drained, and
  ``cpl_once`` for the single entry and the free after its acknowledgement.
  The DMA clears a tag's busy bit only once every write of the tag has been
  acknowledged, which is the DMA's own rule and is not proved here.
- Every tag retires within a stated depth of its device answer: ``tm_retire``.
  The depth is 9 cycles, counted from the first cycle in which the tag is
  answered, drained, holds no grant and no pending command and is in no task
  management slot's scope, to the cycle in which its record is offered to the
  completion writer. A scoped tag waits for its slot's result, so its count
  starts at the later of its answer and the last result that releases it. The
  depth is tight, since the proof fails at 8. Each other tag can be picked once ahead of it, at two
  cycles per pick, which gives 2 x NumTags + 1 cycles. The simulation check
  uses that formula at the size under test, but the proof covers 4 tags only,
  where the picker has a single group.

Invariants
~~~~~~~~~~

The k-induction proofs of the transmit builder, the completion writer and the
tag allocator hold only with invariants that rule out states reset cannot
reach. Without them, pdr did not converge in runs of 4 to 10 minutes for the
first two, and took over 9 minutes for the allocator with recovery attached.

- ``tag_live`` places every tag in exactly one of: not yet handed out (at or
  above the fresh counter), the free list, the allocation slice, or live.

- ``tx_bytes`` monitors beats where they are pushed into the output register,
  and follows one pushed beat (chosen by the solver) through the register to
  the link. The invariants tie the monitor's beat count and captured header
  fields, the remaining beat count of the segment channel and the count of
  watched bytes owed to the packet state of the builder and to the last
  segment taken. Two more place the followed beat in the register or its skid
  entry. The run input is held high, so no packet is drained, and one more
  invariant states that. The drain of a packet that the link layer stopped is
  covered by simulation (``dv/unit/run``).
- ``cpl_once`` counts, for every tag, its appearances in the pick and link
  stages, the two pending lists, the flight queue and the acknowledgement
  stage, and requires exactly one for a taken tag and none otherwise. Task
  management entries in the flight queue name no tag and are not counted. The
  lists are followed node by node from the head for their count, and must end
  at the tail. The entries waiting in the output queue and the build stage
  line up with the flight queue after the writes already sent. The watched
  entry sits in the flight queue at the place that the acknowledgement
  counter expects.

The invariants name internal signals of the units by hierarchical reference. A
change to those units may therefore need the harness changed with it, and the
proof will fail rather than pass silently.

Times
~~~~~

Times are wall-clock seconds of one ``make formal JOBS=2`` run on a shared
machine whose load average was 30 to 40 during the run. The whole run took 13
minutes, and the cover jobs took 5 to 283 s each. ``tm_retire`` is the longest
job and sets the total. The default time-out of 1,500 s per job leaves about
twice its time on a machine as loaded as this one.

Assumptions
~~~~~~~~~~~

Every harness starts in reset. Where a unit drives an assumed input, the same
rule is checked on that unit by a proof or by an assertion in simulation.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Jobs
     - Checked by
   * - Allocation names a tag in range that is not live
     - ``tm_retire``
     - ``tag_live``, ``alloc_not_live_a``
   * - The completion writer frees only a live tag, once per allocation
     - ``tag_live``
     - ``tm_retire``, ``cpl_once``, ``free_taken_a``
   * - The completion writer frees only a tag whose record it took and has not
       yet freed
     - ``tm_retire``
     - ``cpl_once``, ``free_taken_a``, ``free_held_a`` in ``mo_cpl``
   * - The completion writer takes every retire record from its second cycle
       out of reset
     - ``tm_retire``
     - ``retire_accepted_a``
   * - Once a tag is answered, its DMA busy bit and grant bit never rise
     - ``tm_retire``
     - ``busy_after_answer_a``, ``grant_after_answer_a``, and in ``mo_dma``
       ``busy_after_answer_a`` and ``list_after_answer_a`` (no list read
       for an answered tag once its busy bit has fallen)
   * - Timer settings (TICK, CMD_TIMEOUT, TM_TIMEOUT) hold from reset on,
       with TICK at least 256 and TM_TIMEOUT at least 1
     - ``tm_retire``
     - ``timer_range_a`` for the range. The settings are written only while
       the engine is idle
   * - Request fields of a slot do not change while the slot is busy, and the
       escalation slot has no doorbell
     - ``tm_retire``
     - ``slot_req_stable_a``, ``esc_doorbell_a``
   * - A lost grant names a tag in range
     - ``tm_retire``
     - ``grant_lost_range_a``
   * - The grant channel holds a grant until it is taken. Grants of a tag are
       contiguous from offset 0, at least one byte long, and end within
       32 MiB
     - ``seg_fetch``
     - ``grant_hold_a``, ``grant_contiguous_a``, and ``grant_stable_a`` in
       ``mo_rtt``
   * - The segment size setting does not change
     - ``seg_fetch``
     - not checked, configuration is written only while the engine is idle
   * - Data Out reads return in order as 16-byte beats, the last one shorter.
       The model holds at most two reads at once
     - ``seg_fetch``
     - ``data_beat_size_a``, ``full_beat_inside_a`` in ``mo_rtt_buf``
   * - A segment holding a given byte is cut once at most
     - ``seg_offer``
     - ``seg_fetch``
   * - Segments and beats are held until taken, and each segment has exactly
       ceil(length / 8) beats with last on the final one
     - ``tx_bytes``
     - ``dout_seg_stable_a``, ``dout_beat_stable_a``, ``dout_last_count_a`` in
       ``mo_tx``
   * - A task management request is held until taken
     - ``tx_bytes``
     - ``tm_req_hold_a``
   * - Context responses come two cycles after their read
     - ``tx_bytes``
     - the read pipeline of ``mo_tag``, ``ctx_rsp_paired_a`` in ``mo_tx``
   * - A retire record is held until taken and names a tag in range whose last
       record has been freed
     - ``cpl_once``
     - ``tm_retire``, ``retire_stable_a`` in ``mo_tm``
   * - A task management entry is held until taken
     - ``cpl_once``
     - ``tm_cpl_hold_a``
   * - Entry writes are acknowledged in order, one acknowledgement per write
     - ``cpl_once``
     - ``ack_expected_a``

Two harnesses mark the watched item in a data field so that the other bits of
that field drop out of the proof. In ``cpl_once`` only the watched tag has bit 0
of its command identifier set, and only command entries count, so a task
management entry naming the same command does not stand for it. This is sound
because ``tm_retire`` proves that a record carries the identifier of its own
allocation and the writer does not compute on it. In ``seg_offer`` one whole
segment (tag, offset, length) is watched, and any byte of a segment stands
for it.

The Data Out buffer macro is replaced by ``dv/formal/mo_fv_ram_free.sv``, whose
read data is free every cycle. The byte positions on the link depend only on
headers, keep and last, never on buffer data, so this only widens the proof.

Simulation
~~~~~~~~~~

``dv/formal/mo_fv_props.sv`` holds the same properties as concurrent
assertions and binds them into every ``mo_ufshc``, at the configuration under
test. It keeps per-tag state, so it checks every tag at once rather than one
watched tag. The Data Out check is the per-tag form of the proved property:
segments of a tag must start at or after the end of the last one sent and end
within the granted bytes. Command entry writes are matched to tags by SQ
number and command identifier, and task management entries only take their
place in the acknowledgement order. The retire depth is counted only while the
tag is in no slot's scope, read from the scope bits of recovery. The file also
checks the assumptions above on the inputs of
recovery. It is listed in ``dv/tb.f`` after the design, so it runs in every
top-level test in both simulators.

Findings
~~~~~~~~

No property failed. One limit was found on the way. The retire picker is fair
only while a ready tag stays ready until it is picked. With busy bits that rise
again after the answer, two tags whose ready bits alternate every cycle keep
the first stage choosing one of them, the candidate is cancelled the next
cycle, the round-robin pointer never moves, and a third ready tag waits
forever. Today no ready bit of an answered tag falls before its pick, which
``busy_after_answer_a`` and ``grant_after_answer_a`` check. A task management
scope covers only unanswered tags, so it cannot take a ready tag out either,
and the retire proof holds with the scope bits of the full recovery unit.

Not proved
~~~~~~~~~~

- The values of Data Out bytes. The proofs place bytes by offset only.
- Tag reuse in the Data Out proofs. They follow one lifetime of the watched
  tag, and reuse is covered by the retire rule, which waits for the grants to
  drain.
- Changes of configuration while traffic runs.
- The DMA's busy count itself, and any unit not named above.
- The default configuration, which is checked in simulation only.

Coverage
--------

``make coverage`` builds the top-level testbench and the unit benches with
Verilator's line coverage and user cover points, runs the whole test list
and every unit list, merges the data and scores the RTL alone
(``dv/coverage/report.py``). The testbench is kept out of the instrumented
build by ``dv/coverage/coverage.vlt``, and the only exclusion is the
assertion blocks, with its reason in ``dv/coverage/exclusions.tsv``. The
target fails below 90% of lines or branches, and when a cover point of
``dv/coverage/points.tsv`` is never hit unless ``dv/coverage/known_misses``
names it with a reason. A failing test records no coverage.

The cover points are ``cover property`` statements in ``dv/coverage``, built
into the instrumented top level only. They sit where their event is seen:

- at the ports of the engine (``mo_cov_points.sv``), for what the link
  streams and the AXI port show;
- bound to the ports of one unit, for state that the top-level ports do not
  show. These are grants and Data Out bytes at the RTT engine, task
  management entries, queue pointers and coalescing at the completion
  writer, live tags at the allocator, picks of the fetch arbiter and the
  error events at the error log. Only port lists are used, never a signal
  inside a unit;
- in the testbench (``tb_cov_points.sv``), for facts that only the testbench
  knows, such as the length of a scatter entry or the phase in which the
  device model holds a command. Class code counts each such event, and a
  count that moves is scored as a hit.

The Data Out buffer point is a lower bound. It counts bytes requested from
memory and not yet passed to the transmit builder, at eight bytes per beat,
and it is trusted only until the first discarded grant, read error or
discarded Query write after reset.

In ``make ci`` this run is also the test run of the Verilator lists, and a
failing test fails the target there, so the plain benches are not built.
``make test-sim`` runs the second simulator's suites beside it, which together
cover what ``make test`` runs. ``make test`` alone still builds the plain
benches and runs every suite.

Every check of ``make ci`` takes its job slots from one set of ``JOBS`` slots
(make's jobserver), and so do the compiler runs of the bench builds, the test
runner, the proofs and the mutant runs. The cores stay busy without running
more processes than there are slots, which also bounds the memory in use.

Verilator writes each scheduling step of the design as one C++ function. With
coverage counters some of these reached 10,000 lines, and the compiler's time
grows faster than the length of a function, so one file of the instrumented top
level took over ten minutes of CPU time. The bench builds therefore cut
functions at 2,000 statements (``--output-split-cfuncs``) and compile every
generated file on its own. The longest file of the instrumented top level then
takes about 25 s of CPU time.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from the coverage run of one ``bash .ci/run`` on
8 cores, on the RTL with the fetcher, command timer and CQ_TAIL mends.
162 runs passed and two failed as known issues (``perf_write_latency_busy``
at seed 4 and ``cq_reenable_stale_write``), whose points are left out of the
score.

============ ================ ======================================
Measure      Result           Target
============ ================ ======================================
Lines        1,870 of 1,896   at least 90%
             (98.6%)
Branches     1,722 of 1,754   at least 90%
             (98.2%)
Cover points 94 of 96         every point hit or in ``known_misses``
============ ================ ======================================

The two points that were missed are the 32 MiB points of
``dv/coverage/known_misses``. They need ``xfer_32mib``, which runs in the
second simulator only and was not part of this run. An earlier run of it
alone on the instrumented top level passed in 26 minutes (4.7 million cycles)
and hit both. ``axi_reads_full_c`` is hit now. The least covered file is
``mo_sqf_buf.sv`` (81.2% of lines). No exclusion was added.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults for testing
the tests. ``dv/mutants/draw.py`` drew their lines once with ``shuf`` from a
fixed seed across the units, half in control logic, and took each fault from
the operator list in ``dv/mutants/operators.tsv``. The table was committed
before any run. A row that has moved keeps its text and has its line number
followed. ``make mutants`` applies each fault to a copy of the tree, runs its
test in the simulator and fails on a survivor that is neither killed by a
later test nor waived in ``dv/mutants/waivers.tsv``, or on a row that could
not be run. A build error is no kill, and the testbench's cycle watchdog is
one. The mutant runs start beside the runs of the unmutated design, and a
mutant whose test fails on the unmutated design is reported as not run.

For release 1.1 the RTL of every unit changed. Twenty-two rows kept their
text at a new line and had their line numbers followed. Five rows (m003,
m007, m015, m024 and m026) left the table because their lines were
rewritten, and ``draw.py --count 5`` drew m032 to m036 in their place, two in
control logic and three in data, so the table now holds 14 control and 16
data rows. Three of the new rows survived their drawn tests: m034 is killed
by ``tm_escalation_fatal``, and m032 and m033 got new unit tests
(``tm_unit_esc_answered_in_target`` and ``dma_walk_yield``) that pass on the
design and fail on the mutant.

The link run signals, the receive cut and the FIFO's input check moved the
lines of eight engine rows (m001, m002, m004, m013, m016, m028, m030 and
m035) without changing their text, and their line numbers were followed.

Two faults outside the table are run by hand. Each inverts the base select
of a queue pick in ``mo_regs`` (``if (base_hot[q])`` made ``if
(!(base_hot[q]))``), in ``pick_cq`` and in ``pick_sq``. Either one makes a
queue's BASE_LO and BASE_HI read the OR of the other queues' bases, and a
partial write to them merge with those bytes. ``queue_registers`` fails on
each at seeds 1, 2 and 3, at the first read-back of the written bases, and
passes on the design. The runs were made with ``make run`` on a mutated copy
of the tree.

A survivor is waived only when eqy proves it equivalent. ``make
mutant-equiv`` copies ``rtl/`` twice, applies the mutant's row to the second
copy and runs eqy on the mutated module from its ``.eqy`` file in
``dv/mutants``. The target fails if the row no longer matches its line, if eqy
gives no answer or if any partition is left unproved. Both copies are read
with ``SYNTHESIS`` defined, which leaves out the assertion blocks that the
proof front end cannot read.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Module
     - Result
     - Time
   * - m025
     - ``mo_sqf_buf``
     - equivalent, all 1,191 partitions proved by the SAT strategy
     - 102 s with ``JOBS=2``

The same run with ``full_o`` changed in the second copy fails on that
partition, so the setup does find a difference where one exists. The proof
is not part of ``make ci``.

Sign-off runs
-------------

The sign-off flow runs outside CI. Each step is a make target that fails when
its tool is missing, when the check fails, and when the tool gives no answer
within its budget. The settings of each tool are described in
``tools/README.rst``. The equivalence and gate-level figures below come from
the RTL of the commit "Specify how a Query write reads and sends its data
segment", on a shared 8-core machine whose load average stayed between 20 and
66, so wall times are long and vary from run to run. The layout figures come
from later RTL, named in their section.

Equivalence
~~~~~~~~~~~

Every synthesis run writes its intermediate stages beside the netlist, and the
equivalence checker takes them as hints when it proves the netlist equal to a
reference written from the RTL. Macros are compared at their pins. Synthesis
keeps every macro of the RTL, even one whose data nothing reads, because the
checker gives no answer when a macro of the reference has no partner in the
netlist. Each reference has one unknown constant, the unreachable default of a
``unique case`` select, so an X of the RTL may take any value in the check.

The whole design (316,279 cells) gave no answer. We stopped that run after
327 s at 8.8 GB resident, because the shared machine was close to running out
of memory. We therefore check each unit synthesized alone against its own RTL
(``make equiv-units``), and the whole engine at the small configuration
(``make synth-small``, then ``make equiv EQUIV_TOP=mo_ufshc_small``). Every
check has a wall budget of 1,800 s and a memory budget of 8 GB.

================== ======== =========== ================
Netlist            Cells    Result      Checker time (s)
================== ======== =========== ================
``mo_tx``          3,402    equivalent  9
``mo_tag``         10,524   equivalent  56
``mo_rx``          17,866   equivalent  32
``mo_rtt``         24,480   equivalent  64
``mo_sqf``         25,999   equivalent  66
``mo_cpl``         31,140   equivalent  93
``mo_regs``        40,724   equivalent  195
``mo_dma``         55,944   equivalent  219
``mo_tm``          112,880  equivalent  707
``mo_ufshc_small`` 117,059  equivalent  500
``mo_ufshc``       316,279  no answer   327, stopped
================== ======== =========== ================

Gate-level test
~~~~~~~~~~~~~~~

``make gate-test`` runs one top-level test (``GATE_TEST``, ``tur`` by default)
in the simulator on the whole-design netlist of ``make synth``, with the ASAP7
cell models and the macro models of ``rtl/models``, and without timing. The
wrapper ``dv/gate/mo_ufshc.sv`` takes the engine's name, parameters and ports,
so the testbench is built unchanged. Every flip-flop and every macro word
starts unknown. The wrapper checks that every control output is known on every
cycle after reset: the valids, readies and last bits of the AXI4, AXI4-Lite and
link ports, the interrupts and the link run output (47 bits in all). It also fails the run if none
of them was unknown before the first reset, so a netlist that does not start
from X cannot pass. The testbench's own check that no port offers a transfer in
reset runs as well.

=========================== ============ ====== ======== ===========================
Netlist                     Test         Cycles Wall (s) Result
=========================== ============ ====== ======== ===========================
RTL of the commit above     ``tur``      840    34       test passed, X check failed
RTL of the commit above     ``read_96k`` 13,242 73       test passed, X check failed
Later RTL, W last bit reset ``tur``      840    36       passed
Later RTL, W last bit reset ``read_96k`` 13,242 210      passed
Release 1.0 RTL             ``tur``      840    24       passed
Release 1.1 RTL             ``tur``      845    18       passed
Current RTL                 ``tur``      845    3        passed
=========================== ============ ====== ======== ===========================

On the first netlist ``axi_req_o.w.last`` was unknown from reset until the
first W beat (343 of 830 cycles after reset in ``tur``), because the DMA's two W
output slots had no reset. Every other control output was known. The last two
rows are a netlist of later RTL in which the slots keep ``last`` in reset
flip-flops, and both tests pass there with no unknown control output.
The last three rows are the netlists of the two releases' ``make synth`` runs
and of the current RTL's. In each, every control output (46 in the releases,
47 now) was unknown before the first reset and known on every cycle after it
(830, 835 and 835 cycles).

Layout by unit
~~~~~~~~~~~~~~

The whole design is far over 40,000 cells, and at the small configuration it
still has 117,059, so we lay out the units one by one. ``make pnr`` takes each
of the nine units through its own synthesis, layout and the equivalence check
of its routed netlist, all from ``syn/config.mk`` and ``syn/constraints.sdc``,
and prints the table below from the reports of each unit
(``make pnr-table``). Every unit runs even if an earlier one fails.
``make pnr-unit UNIT=rx`` does the same for one unit. A unit passes when the
router leaves every net routed with no DRC or antenna violation, setup and
hold slack are non-negative at the slow (WC) and fast (BC) corners, and the
routed netlist is proved equal to the unit's RTL. Every port has its own
minimum and maximum delay from the constraints.

Settings in ``syn/config.mk`` for the unit layouts:

- A unit laid out alone brings all of its internal ports to the die edge.
  ``mo_sqf`` has 4,562 of them, more than pins on every second track can take
  at 40% utilization, so pins take every track.
- The register file macros (``fakeregfile_128x64``) bring every signal pin out
  in one M4 column on a vertical edge, beside the macro's own M4 straps.
  ``syn/macro_snap.tcl`` runs after macro placement and moves each macro by
  less than one M5 pitch, so that its pin column lies half way between two
  tracks. Where an M5 track crossed the column, the first layout of ``mo_rx``
  left 338 DRC violations.
- ``mo_rx`` and ``mo_cpl`` get a horizontal macro halo of 8 um. With the
  common 2 um halo the placer left a pin column 2.5 um from the next macro, a
  channel with no cells through which every pin must leave, and an earlier
  ``mo_rx`` netlist kept 3 M4 violations there against the macro's strap.
- ``mo_dma`` has 59 register file macros. Before detailed routing,
  ``syn/macro_pin_keepout.tcl`` blocks V4 on the first M5 track inside each
  pin column, because vias there landed on M4 between the macro's power
  straps and left 14 violations, two of them shorts. Its hold repair also ends
  10 ps above zero (``HOLD_SLACK_MARGIN``), because the routed wires to the
  macro data pins took up to 3.4 ps of the slack that repair had left at the
  fast corner.
- The flow's metrics keep only the worse of the two corners, so the hook
  ``syn/corner_slack.tcl`` writes the setup and hold slack of each corner after
  the final report. It changes nothing in the layout.

The table is the output of ``make pnr-table`` after the latest
``make pnr-unit`` run of each unit, and no unit's RTL has changed since its
run. ``mo_regs``, ``mo_sqf`` and ``mo_tm`` were laid out last, side by side
with 2 or 3 threads each on the 8-core machine. Slacks are
in picoseconds. Cells are those of the unit's synthesis, and placed cells
count every standard cell of the final layout, taps, tie cells and buffers
included, and fillers left out.

=========== ======= ======= ====== ======== ======== ======= ======= === ======= ======== ============== ========== ======
Unit        Cells   Placed  Macros Setup WC Setup BC Hold WC Hold BC DRC Antenna Unrouted Routed netlist Layout (s) Result
=========== ======= ======= ====== ======== ======== ======= ======= === ======= ======== ============== ========== ======
``mo_regs`` 37,703  56,832  0      431.5    542.1    44.2    13.8    0   0       0        equivalent     233        pass
``mo_cpl``  35,175  49,876  4      466.4    819.1    39.7    9.4     0   0       0        equivalent     130        pass
``mo_sqf``  26,660  34,609  0      544.7    870.8    42.0    13.2    0   0       0        equivalent     151        pass
``mo_tag``  10,365  14,541  3      497.7    563.1    34.8    19.9    0   0       0        equivalent     50         pass
``mo_tx``   4,606   6,529   0      352.6    487.1    17.2    19.6    0   0       0        equivalent     48         pass
``mo_rx``   18,425  23,240  2      558.8    872.6    38.9    14.0    0   0       0        equivalent     76         pass
``mo_dma``  69,467  105,550 59     16.2     344.6    54.9    8.6     0   0       0        equivalent     493        pass
``mo_rtt``  26,644  33,553  1      288.4    541.7    28.2    12.7    0   0       0        equivalent     89         pass
``mo_tm``   120,212 148,484 0      66.0     529.8    47.4    11.5    0   0       0        equivalent     318        pass
=========== ======= ======= ====== ======== ======== ======= ======= === ======= ======== ============== ========== ======

Every unit passes. ``mo_dma`` has the least setup slack at WC (16.2 ps), on
the path from its Data In beat input to the Data In hold register, which
carries the chip-level input budget of 30% of the period. Release 1.0 failed
here by 23.3 ps, from the allocation input to the list wait bits, before the
allocation was registered at the DMA input. ``mo_tm`` has 66.0 ps, on its
DMA busy input to the retire picker, under the same budget.

Not run
~~~~~~~

- The whole engine at the small configuration (117,059 cells) was synthesized
  and proved equivalent, but not laid out.
- The whole-design netlist of ``make synth`` has not been proved equivalent.
  It passes the gate-level test above.
- ``make equiv-units`` was not run again on the release RTL. The routed
  netlist of every unit was proved equal to its RTL by ``make pnr``.
