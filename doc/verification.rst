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

``make formal`` runs every job into ``build/formal`` and prints one line per job
with its result and run time. It fails if a proof fails, times out (900 s per
job by default, ``FORMAL_TIMEOUT``) or does not run. A proof that finds a bug
stays in the list and is marked in ``dv/formal/run.sh`` as a known failure
with its reason.

Properties
~~~~~~~~~~

Unbounded proofs use either ``abc pdr`` or k-induction (``smtbmc`` with the
induction depth given). A k-induction harness carries extra assertions about
the unit's internal state, and these are proved along with the property.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Units
     - Engine
     - Depth
     - Time
   * - No tag is handed out while live, a retire record names a live tag
     - ``tag_live``
     - ``mo_tag``, ``mo_tm``
     - abc pdr
     - unbounded
     - 133 s
   * - A tag gets one retire record per allocation, taken with its DMA busy
       bit clear, naming its own SQ and command identifier, and the busy bit
       stays clear until the free
     - ``tm_retire``
     - ``mo_tm``
     - abc pdr
     - unbounded
     - 15 s
   * - A tag that is answered, drained, holds no grant and no pending command
       has its retire record offered within 9 cycles
     - ``tm_retire``
     - ``mo_tm``
     - abc pdr
     - unbounded
     - same job
   * - A byte of a tag goes into at most one Data Out segment, and only if a
       grant of that tag covers it
     - ``seg_fetch``
     - ``mo_rtt``
     - k-induction, yices
     - unbounded (induction depth 3)
     - 19 s
   * - The Data Out buffer offers each segment record at most once, and only
       one that was cut
     - ``seg_offer``
     - ``mo_rtt_buf``
     - k-induction, bitwuzla
     - unbounded (induction depth 3)
     - 8 s
   * - A Data Out byte leaves on the link once for every segment taken that
       holds it, and each packet carries exactly its declared length
     - ``tx_bytes``
     - ``mo_tx``
     - smtbmc, bitwuzla
     - 14 cycles
     - 78 s
   * - A taken retire record gives exactly one entry write, and the tag is
       freed only after that entry's own acknowledgement
     - ``cpl_once``
     - ``mo_cpl``
     - smtbmc, bitwuzla
     - 15 cycles
     - 51 s

The four properties of the specification follow from these rows:

- No tag is allocated while live: ``tag_live``.
- Every Data Out byte lies inside a grant and is sent once: ``seg_fetch``, then
  ``seg_offer``, then ``tx_bytes``. Each step passes a byte on at most as often
  as it received it, and only the first step creates a segment, from a grant.
- Each accepted descriptor yields exactly one completion, after its writes are
  acknowledged: ``tm_retire`` for the single pick with the DMA drained, and
  ``cpl_once`` for the single entry and the free after its acknowledgement.
  The DMA clears a tag's busy bit only once every write of the tag has been
  acknowledged, which is the DMA's own rule and is not proved here.
- Every tag retires within a stated depth of its device answer: ``tm_retire``.
  The depth is 9 cycles, counted from the first cycle in which the tag is
  answered, drained, holds no grant and no pending command, to the cycle in
  which its record is offered to the completion writer. It is tight, since
  the proof fails at 8. Each other tag can be picked once ahead of it, at two
  cycles per pick, which gives 2 x NumTags + 1 cycles. The simulation check
  uses that formula at the size under test, but the proof covers 4 tags only,
  where the picker has a single group.

The bounded proofs are the last step of each chain. ``tx_bytes`` runs to 14
cycles, and the watched byte first reaches the link in cycle 8, so the bound
covers the first one or two packets after reset with commands between them.
``cpl_once`` runs to 15 cycles, and a record taken in cycle 2 is freed in
cycle 11 at the earliest, so the bound covers one passage of the watched tag
with another entry ahead of it. Neither reaches states with full queues, so
both are much weaker than the other rows. Unbounded proofs of both need
invariants on the output register slice of ``mo_tx`` and on the pending lists
of ``mo_cpl``, and pdr without them did not converge in runs of 4 to 10
minutes.

Times are wall-clock seconds of one ``make formal`` run on a loaded two-core
machine, and the cover jobs add 4 to 10 s each.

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
   * - The completion writer frees only a tag whose record it took and has not
       yet freed
     - ``tag_live``, ``tm_retire``
     - ``cpl_once``, ``free_taken_a``, ``free_held_a`` in ``mo_cpl``
   * - The completion writer takes every retire record from its second cycle
       out of reset
     - ``tm_retire``
     - ``retire_accepted_a``
   * - Once a tag is answered, its DMA busy bit and grant bit never rise
     - ``tm_retire``
     - ``busy_after_answer_a``, ``grant_after_answer_a``
   * - The grant channel holds a grant until it is taken. Grants of a tag are
       contiguous from offset 0, at least one byte long, and end within
       32 MiB
     - ``seg_fetch``
     - ``grant_hold_a``, ``grant_contiguous_a``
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
   * - Context responses come two cycles after their read
     - ``tx_bytes``
     - the read pipeline of ``mo_tag``, ``ctx_rsp_paired_a`` in ``mo_tx``
   * - A retire record is held until taken and names a tag in range whose last
       record has been freed
     - ``cpl_once``
     - ``tm_retire``, ``retire_stable_a`` in ``mo_tm``
   * - Entry writes are acknowledged in order, one acknowledgement per write
     - ``cpl_once``
     - ``ack_expected_a``

Two harnesses mark the watched item in a data field so that the other bits of
that field drop out of the proof. In ``cpl_once`` only the watched tag has bit 0
of its command identifier set, which is sound because ``tm_retire`` proves that
a record carries the identifier of its own allocation and the writer does not
compute on it. In ``seg_offer`` one whole segment (tag, offset, length) is
watched, and any byte of a segment stands for it.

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
within the granted bytes. Entry writes are matched to tags by SQ number and
command identifier. The file is listed in ``dv/tb.f`` after the design, so it
runs in every top-level test in both simulators.

Findings
~~~~~~~~

No property failed. One limit was found on the way. The retire picker is fair
only while a ready tag stays ready until it is picked. With busy bits that rise
again after the answer, two tags whose ready bits alternate every cycle keep
the first stage choosing one of them, the candidate is cancelled the next
cycle, the round-robin pointer never moves, and a third ready tag waits
forever. Today no ready bit of an answered tag falls before its pick, which
``busy_after_answer_a`` and ``grant_after_answer_a`` check. A later change that
lets a ready tag drop out, such as a task management scope, must keep the
picker moving.

Not proved
~~~~~~~~~~

- The values of Data Out bytes. The proofs place bytes by offset only.
- Tag reuse in the Data Out proofs. They follow one lifetime of the watched
  tag, and reuse is covered by the retire rule, which waits for the grants to
  drain.
- Changes of configuration while traffic runs.
- The DMA's busy count itself, and any unit not named above.
- The default configuration, which is checked in simulation only.
