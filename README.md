# Mooreite-UFSHC

Mooreite-UFSHC is the host side of a UFS-class transport in SystemVerilog.
Software posts 64-byte descriptors to up to 32 submission queues. The engine
gives each command one of 256 task tags, sends its UPIUs on a 64-bit link
stream, moves data between the link and host memory through a 128-bit AXI4
scatter-gather manager, and writes a 16-byte completion entry once the device
has answered and every data write has been acknowledged. It targets 600 MHz
on ASAP7. The header encoding is our own, built from the field list of the
reference material, and the engine claims no JEDEC conformance.

```
              AXI4-Lite                                  irq_o (one per CQ)
                  |                                           ^
             +---------+   tails, config    +---------+      |
             | mo_regs |------------------->| mo_sqf  |  +--------+
             +---------+                    +---------+  | mo_cpl |<---------+
                                                 |       +--------+          |
                                            +---------+      ^ entries  retire picks
                                            | mo_tag  |      |               |
                                            +---------+      |           +-------+
                                                 | allocation            | mo_tm |
   AXI4 <-----------------------------------------------------+          +-------+
             |                     mo_dma                      |             ^
             +-------------------------------------------------+        tag events
                  ^ Data In, answers         | Data Out bytes
             +---------+    grants      +---------+   segments   +-------+
 link rx --->|  mo_rx  |--------------->| mo_rtt  |------------->| mo_tx |---> link tx
             +---------+                +---------+              +-------+
```

## Features

- 32 submission and completion queues of 2 to 4,096 entries, weighted round
  robin (weights 1 to 255), 8 descriptors prefetched, descriptor checks.
- 256 tags from a free FIFO with a run-time tag limit of 1 to 256, a context
  SRAM and an allocation record sent to every per-tag table at once.
- Command, Query Request, NOP OUT and Data Out UPIUs. A Query write carries
  its scatter list's bytes in the request, read through the Data Out path
  while Commands behind it go on. Data In, RTT, Response,
  Reject, NOP IN and Query Response parsed and checked (live tag, direction,
  offset, length, grant limit, answer kind, framing), with in-flight updates
  forwarded between back-to-back UPIUs of one tag.
- Scatter lists at any byte alignment, transfers of 0 bytes to 32 MiB, bursts
  split at entry ends, 256 bytes, 4 KiB and every Data In packet end.
- 32 grants across tags, 1 to 4 per tag, Data Out segments up to DOUT_SEG,
  an 8 KiB Data Out buffer, grants of answered tags discarded.
- Response buffers holding the answer UPIU and its sense data, written before
  the completion entry.
- Completion entries with a phase bit, per-CQ pending lists so a full CQ holds
  only its own tags, interrupt coalescing by count and timer.
- Error log with counters, late traffic counter, engine enable and idle,
  interrupt causes routed to the task management CQ.
- Task management: seven software slots and one escalation slot for Abort
  Task, Query Task, Logical Unit Reset, Clear Task Set and Target Reset, with
  per-slot sequence numbers and request timeouts. One shared walk over the
  tag table serves every slot, and a slot that joins mid-pass finishes after
  one lap.
- Recovery: a per-tag command timer, escalation from Abort Task through
  Logical Unit Reset and Target Reset to a device-lost verdict, and a tag
  retires only when the device or a task management result has answered it
  and its data has drained.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, header encoding, descriptor and entry formats, register map, operation, errors |
| `doc/architecture.rst` | units, channels between them, retire rule |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/test_plan.rst` | top-level tests and the cases planned for task management |
| `doc/protocol_model.rst` | Murphi models of the tag protocol and the recovery pipeline |
| `doc/verification.rst` | formal proofs, coverage and mutants |
| `sw/include/mo_ufshc_regs.h` | register offsets and data structure layouts for software |
| `tools/README.rst` | tool versions and which tool runs each step |

## Build and test

The test command is `make ci`, which runs `lint`, `elab`, `formal`,
`coverage`, `mutants` and the second simulator's part of `test` side by side
in one set of `JOBS` slots. The instrumented run of the unit and top-level
test lists in `coverage` is also their Verilator test run, so a failing test
fails `make ci`. CI runs `bash .ci/run`, which installs the Debian packages it
needs and checks that every tool is on the path before it calls `make ci`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on the small configuration |
| `make elab` | synthesis elaboration checks: no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit benches and the top-level test list in Verilator, a subset and the long tests in the simulator, one run from a random two-state start |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | the test list with line, branch and cover point coverage, at least 90% of lines and branches |
| `make mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make mutant-equiv` | the equivalence proof of each waived mutant (outside CI) |
| `make run TEST=name SEED=n` | one top-level test |
| `make synth` | synthesis of the whole design at 600 MHz on ASAP7, slow corner |
| `make equiv-units`, `make gate-test` | sign-off runs outside CI: equivalence by unit, the gate netlist in one top-level test (`doc/verification.rst`) |
| `make pnr` | layout of every unit alone, each with the equivalence check of its routed netlist, and the table of results (outside CI) |
| `make pnr-unit UNIT=rx` | the same for one unit |
| `make model` | the Murphi models (outside CI) |

`rtl/mo_ufshc.f` is generated by `make filelist`. The house tools are named
only in `tools/`.

## Measured results

Top-level target measurements, memory latency 150 cycles, 4 KiB scatter
entries at odd alignment, out-of-order and in-order memory returns
(`make test`, tests named below):

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Receive ready low, 32 reads of 64 KiB, 32 KiB Data In | at most 5% | 0.04% at 1 queue with 4 tags and at 32 queues with 256 tags | `perf_read_q1`, `perf_read_q32` |
| First Data Out beat after an RTT, 64 KiB write as 24, 32 and 8 KiB | memory latency + 24 (175 cycles) | 169 to 172 cycles at 1 queue, 171 to 172 at 32 queues | `perf_write_latency_q1`, `perf_write_latency_q32` |
| The same with descriptor and response traffic on other queues | memory latency + 24 | 171 to 174 cycles, of which the engine's own part (RTT to the read's AR, plus the first R beat to the header) is at most 22 | `perf_write_latency_busy` |
| Data Out fill, 16 writes in flight | at least 90% | 99.93% to 99.96% at 1 queue (4 in flight), 99.96% to 100% at 32 queues | `perf_write_fill_q1`, `perf_write_fill_q32` |
| Logical Unit Reset walk over 256 tags | within 300 cycles of the doorbell | request's first beat 264 cycles after the doorbell at 32 queues with 256 tags and at 1 queue with 4 tags, 264 with seven slots walking | `tm_lu_reset_other_lun`, `tm_walk_join` |

The stage-by-stage write latency budget is in `doc/architecture.rst`.

Synthesis of the whole design at 600 MHz (`make synth`, ASAP7 slow corner,
macros from the RAM wrappers) does not yet meet the clock on the landed RTL:

| Figure | Result |
| --- | --- |
| Cells | 321,284, of them 65,938 registers |
| Area | 69,487 um2 |
| Worst slack | -25.6 ps |
| Failing endpoints | 4, all grant counters of the receive parser |
| Layout estimate | met with 4 ps to spare, latest path from the held write address of the register block (`wr_addr_sel_q`) to its read-modify-write value (`wr_value_q`) |

The three worst paths between registers:

| Start | End | Slack |
| --- | --- | --- |
| `u_rx/u_check.rtt_q` | `u_rx/u_tags.count_q[521]` | -25.6 ps |
| `u_rx/u_check.rtt_q` | `u_rx/u_tags.count_q[497]` | -15.4 ps |
| `u_rx/u_check.rtt_q` | `u_rx/u_tags.count_q[566]` | -4.7 ps |

Proofs at 4 tags, 2 queues and 2 grants (`make formal`, details in
`doc/verification.rst`): all four properties are proved unbounded, by
k-induction or abc pdr, in 12 jobs.

| Property | Result |
| --- | --- |
| No tag is allocated while live | proved, unbounded |
| Every Data Out byte lies inside a grant and is sent once | proved, unbounded, in the RTT engine and through the transmit builder |
| Each accepted descriptor yields exactly one completion, after its writes are acknowledged | proved, unbounded, in recovery and the completion writer |
| Every tag retires within 9 cycles of the later of its answer and its task management scope release, once drained | proved, unbounded |

Mutants (`make mutants`): 30 one-line faults drawn across the units, 29
killed and one waived as equivalent (`dv/mutants/waivers.tsv`), in 295 s alone on
a loaded machine. The waived one, m025, is proved equivalent by eqy
(`make mutant-equiv`, 102 s). Row m017 left the table when its line was rewritten, and
m031 was drawn in its place.

Coverage (`make coverage JOBS=2`, the whole test list and the unit benches,
24 minutes): 97.8% of RTL lines and 96.8% of branches, 92 of the 96 cover
points of `dv/coverage/points.tsv`. One of the misses belonged to
`list_entry_errors`, which passes now but has not been through a coverage
run, and the other three are in `dv/coverage/known_misses`.

`bash .ci/run` on a clean clone took 549 s on 8 cores: 97 instrumented unit
and top-level runs and 34 runs in the second simulator passed, every proof
passed, and the mutants took 411 s beside the rest.

Sign-off runs outside CI (details in `doc/verification.rst`, Sign-off runs).
The equivalence checker proves each unit's netlist and the whole engine at
the small configuration equal to the RTL (`make equiv-units`, `make equiv`).
The netlist of the landed RTL runs `tur` in the simulator from an unknown
start, and all 46 control outputs are known on every cycle after reset
(`make gate-test`).

The engine is far over 40,000 cells, so it is laid out unit by unit from one
configuration and one SDC (`syn/config.mk`, `syn/constraints.sdc`). `make pnr`
takes each unit through synthesis, layout and the equivalence check of its
routed netlist, and prints the table below. Slacks are the worst at the slow
(WC) and fast (BC) corners. It ran on the RTL of the commit "Update the write
latency and fill figures from the final run":

| Unit | Cells | Cells placed | Macros | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | DRC | Antenna | Unrouted nets | Routed netlist | Layout (s) | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mo_regs` | 40,115 | 59,126 | 0 | 415.6 | 521.7 | 51.4 | 14.9 | 0 | 0 | 0 | equivalent | 422 | pass |
| `mo_cpl` | 30,925 | 42,119 | 4 | 337.2 | 494.8 | 60.4 | 15.9 | 0 | 0 | 0 | equivalent | 273 | pass |
| `mo_sqf` | 25,895 | 33,619 | 0 | 439.8 | 847.1 | 45.0 | 18.3 | 0 | 0 | 0 | equivalent | 194 | pass |
| `mo_tag` | 10,496 | 15,488 | 3 | 405.7 | 550.8 | 22.1 | 7.9 | 0 | 0 | 0 | equivalent | 104 | pass |
| `mo_tx` | 4,478 | 6,179 | 0 | 353.9 | 489.9 | 8.4 | 20.6 | 0 | 0 | 0 | equivalent | 91 | pass |
| `mo_rx` | 17,821 | 22,514 | 2 | 427.3 | 878.6 | 44.6 | 14.7 | 0 | 0 | 0 | equivalent | 178 | pass |
| `mo_dma` | 59,034 | missing | missing | missing | missing | missing | missing | 14 | 0 | 0 | equivalent | 962 | FAIL |
| `mo_rtt` | 25,038 | 32,057 | 1 | 248.1 | 517.7 | 42.2 | 14.2 | 0 | 0 | 0 | equivalent | 152 | pass |
| `mo_tm` | 114,123 | 142,714 | 0 | 35.6 | 528.6 | 40.6 | 11.5 | 0 | 0 | 0 | equivalent | 572 | pass |

Eight units pass, each with a routed netlist proved equal to its RTL. `mo_dma`
keeps 14 router DRC violations, and extraction then stops, so its row has no
timing (details in `doc/verification.rst`, Layout by unit). Layout is the
wall time of the flow. The whole run took 3,491 s with 2 threads per step.

The Murphi models (`make model`) pass in five runs of up to 9.1 million
states each, and each of their 18 counterexamples fails with its rule
switched off (`doc/protocol_model.rst`).

## Known issues

- The whole design misses 600 MHz by 25.6 ps on four grant counters of the
  receive parser (`make synth`). The grant push reaches the counters of all
  256 tags, and its buffer tree is on the path.
- The synthesis result is sensitive to small RTL changes, although a run of the
  same RTL repeats exactly. The paths that fail move between units from one
  change to the next, mostly where a late select or a register with a
  fan-out over 100 is left with a weak buffer tree. Variants of the RTT
  cursor and of the receive grant counters with the same function gave
  between -25.6 ps and -108.1 ps, in the RTT cursor, the RTT space count, the
  Data Out row pick and the register block.
- A Task Management Request waits for a packet already started on the
  transmit stream, so with Data Out streaming its first beat can leave about
  DOUT_SEG/8 cycles after the 300-cycle walk, as the specification allows
  (`tm_lu_reset_write_stream` measures 8,185 cycles at 64 KiB segments).
- Three cover points are not reached in the coverage run
  (`dv/coverage/known_misses`). 16 AXI reads are never outstanding at once
  (`axi_reads_full` sees at most 9 Data Out reads and 6 descriptor and list
  reads). Data In and Data Out ending at 32 MiB are reached only by
  `xfer_32mib`, which runs in the second simulator outside the coverage run.
- `axi_reads_full` fails. The Data Out plan queue holds 8 chunks beside the
  one in the row pick, which caps Data Out reads at 9 of their 10 IDs. A
  queue of 9 or 10 reaches 16 reads, but then `perf_write_latency_busy`
  misses its target (207 cycles with in-order returns, target 175).
- `tm_timeout_raised` needs 16.8 million cycles, so it runs only in the
  simulator from `dv/tests/testlist_long` (in `make ci` through
  `make test-sim`), and the coverage figures do not include it.
- With 8 scatter entries cached per tag, the 1.3 KiB list lookahead holds
  only for entries of about 333 bytes or more.
- The Data In write buffer uses 128-bit rows in a one-read, one-write RAM
  rather than 256-bit one-port rows.
- Commands and Data Out alternate one packet each, so a Command can wait
  behind a whole Data Out segment (about 1,000 cycles at 8 KiB).
- Sign-off is not complete (`doc/verification.rst`, Sign-off runs). The
  equivalence check proves every unit and the small configuration as a whole,
  but gives no answer on the whole 316,000-cell design in the memory of a
  shared machine. Every unit passes layout (`make pnr`).
- The proofs assume the timer settings stay constant, which software keeps
  by writing them only while the engine is idle.
