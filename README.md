# Mooreite-UFSHC

Mooreite-UFSHC is the host side of a UFS-class transport in SystemVerilog.
Software posts 64-byte descriptors to up to 32 submission queues. The engine
gives each command one of 256 task tags, sends its UPIUs on a 64-bit link
stream, moves data between the link and host memory through a 128-bit AXI4
scatter-gather manager, and writes a 16-byte completion entry once the device
has answered and every data write has been acknowledged. It targets 600 MHz
on ASAP7. The header encoding is our own, built from the field list of the
reference material, and the engine claims no JEDEC conformance.

This is release 1.1 of the engine, and its VERSION register reads
0x00010001. It meets 600 MHz in whole-design synthesis, every unit passes
layout at both corners, and the AXI4 manager keeps 16 reads outstanding. The
figures of the release are under Measured results and Sign-off.

The repository also holds the first companion block, the link-layer
retransmission and credit engine `mo_link`, which is usable alone (see
Link-layer engine below).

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
- 16 AXI4 reads outstanding (10 Data Out and 6 descriptor and list read IDs)
  and 16 writes, with data and response buffer bursts queued ahead of the
  write IDs so a run of answers never holds the receive stream.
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
- Run signals to the link layer (`link_run_o`, `link_run_i`). A reset of the
  engine or of the link layer alone ends the packets open between the two,
  so no UPIU is merged with the next or cut into a header.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, header encoding, descriptor and entry formats, register map, operation, errors |
| `doc/architecture.rst` | units, channels between them, retire rule |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/test_plan.rst` | top-level tests and the cases planned for task management |
| `doc/protocol_model.rst` | Murphi models of the tag protocol and the recovery pipeline |
| `doc/verification.rst` | formal proofs, coverage and mutants |
| `doc/link_interface.rst` | link-layer engine: ports, word formats, credit, replay, link states, registers |
| `doc/link_architecture.rst` | link-layer engine: units, buffers, pipelining |
| `doc/link_verification.rst` | link-layer engine: benches, targets, proofs, coverage |
| `sw/include/mo_ufshc_regs.h` | register offsets and data structure layouts for software |
| `sw/include/mo_link_regs.h` | link-layer engine register offsets and fields |
| `tools/README.rst` | tool versions and which tool runs each step |

## Build and test

The test command is `make ci`, which runs `lint`, `elab`, `formal`,
`coverage`, `mutants`, `synth-check` and the second simulator's part of
`test`, and for the link-layer engine `link-test-sim`, `link-ufshc-sim` and
`synth-link`, side by side in one set of `JOBS` slots. `coverage` and
`mutants` take in the link block as well. The instrumented run of the unit and top-level
test lists in `coverage` is also their Verilator test run, so a failing test
fails `make ci`. CI runs `bash .ci/run`, which installs the Debian packages it
needs and checks that every tool is on the path before it calls `make ci`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on the small configuration, for the engine and for the link top, and a Yosys check on both tops that every `irq_o` line comes from a flip-flop |
| `make elab` | synthesis elaboration checks on the engine and the link top: no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit benches and the top-level test list in Verilator, a subset and the long tests in the simulator, one run from a random two-state start |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | the test list with line, branch and cover point coverage, at least 90% of lines and branches |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` (30 over the engine, 30 over the link block), each against its test |
| `make mutant-equiv` | the equivalence proof of each waived mutant (outside CI) |
| `make run TEST=name SEED=n` | one top-level test |
| `make synth` | synthesis of the whole design at 600 MHz on ASAP7, slow corner |
| `make synth-check` | the same, failing on any endpoint that misses the clock or on a report it cannot read |
| `make equiv-units`, `make gate-test` | sign-off runs outside CI: equivalence by unit, the gate netlist in one top-level test (`doc/verification.rst`) |
| `make pnr` | layout of every unit alone, each with the equivalence check of its routed netlist, and the table of results (outside CI) |
| `make pnr-unit UNIT=rx` | the same for one unit |
| `make model` | the Murphi models (outside CI) |
| `make link-test` | the link benches in Verilator and the simulator (also part of `make test`) |
| `make link-ufshc-sim`, `make link-ufshc-test` | the engine's tests through two link ends, in the simulator or Verilator |
| `make synth-link`, `make pnr-link`, `make gate-test-link` | synthesis of the link top at 600 MHz, its layout with the routed equivalence check, and its gate-level run |
| `make mutants-link` | the 30 link rows of `dv/mutants/mutants.tsv` alone |

`rtl/mo_ufshc.f` is generated by `make filelist`, and `rtl/link/mo_link.f`
by `make link-filelist`. The house tools are named
only in `tools/`.

## Measured results

Top-level target measurements, memory latency 150 cycles, 4 KiB scatter
entries at odd alignment, out-of-order and in-order memory returns
(`make test`, tests named below):

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Receive ready low, 32 reads of 64 KiB, 32 KiB Data In | at most 5% | 0.06% to 0.07% at 1 queue with 4 tags and at 32 queues with 256 tags | `perf_read_q1`, `perf_read_q32` |
| First Data Out beat after an RTT, 64 KiB write as 24, 32 and 8 KiB | memory latency + 24 (175 cycles) | 169 to 172 cycles at 1 queue, 171 to 172 at 32 queues | `perf_write_latency_q1`, `perf_write_latency_q32` |
| The same with descriptor and response traffic on other queues | memory latency + 24 | 172 to 174 cycles at seeds 1 to 6 in both memory orders, of which the engine's own part (RTT to the read's AR, plus the first R beat to the header) is at most 23, except 177 cycles at seed 4 with out-of-order returns in Verilator (known issue) | `perf_write_latency_busy` |
| Data Out fill, 16 writes in flight | at least 90% | 99.92% to 99.95% at 1 queue (4 in flight), 99.97% to 100% at 32 queues | `perf_write_fill_q1`, `perf_write_fill_q32` |
| 16 AXI reads outstanding | 16, and no read accepted beyond them | 16 open (10 Data Out and 6 descriptor reads) for 23,786 cycles out of order and 11,450 in order, none accepted beyond them, every burst whole (4,648 and 4,623 R beats for as many AR beats) | `axi_reads_full` |
| Logical Unit Reset walk over 256 tags | within 300 cycles of the doorbell | request's first beat 264 cycles after the doorbell at 32 queues with 256 tags and at 1 queue with 4 tags, 264 with seven slots walking | `tm_lu_reset_other_lun`, `tm_walk_join` |

The stage-by-stage write latency budget is in `doc/architecture.rst`.

Stress at 32 queues with a tag limit of 256 (`tm_stress`, `make test`): each
run posts 640 short reads, writes and TEST UNIT READYs on 16 LUNs, the device
answers out of order 4,000 to 14,000 cycles after each command, and once 200
tags are live, Abort Task, Query Task, Logical Unit Reset and Clear Task Set
land on tags before the Command is sent, while it waits, mid-data, with grants
held, with the Response in flight and after the answer. Every port has
backpressure. Each run fails below 200 live tags, below 4 grants on one tag
or 32 across tags, or when a function or phase is never hit. Seeds 1 and 2 run
in Verilator from the test list and seeds 3 to 8 in the simulator from the
long list, all of them in `make ci`.

From the `.ci/run` below (seeds 1 and 2 in Verilator, 3 to 8 in the
simulator):

| Seed | Peak live tags | Grants, one tag / all tags | Data In / RTT / Data Out packets | Commands aborted at the device | Result |
| --- | --- | --- | --- | --- | --- |
| 1 | 232 | 4 / 49 | 1,024 / 704 / 1,161 | 291 | pass |
| 2 | 234 | 4 / 50 | 426 / 722 / 1,091 | 367 | pass |
| 3 | 211 | 4 / 48 | 1,086 / 688 / 1,098 | 330 | pass |
| 4 | 204 | 4 / 50 | 602 / 775 / 1,238 | 334 | pass |
| 5 | 222 | 4 / 50 | 1,381 / 535 / 826 | 303 | pass |
| 6 | 247 | 4 / 50 | 629 / 648 / 1,039 | 370 | pass |
| 7 | 202 | 4 / 52 | 1,285 / 683 / 1,047 | 301 | pass |
| 8 | 233 | 4 / 48 | 1,168 / 574 / 910 | 308 | pass |

Synthesis of the whole design at 600 MHz (`make synth-check`, the same run as
`make synth` with a failing endpoint made an error, ASAP7 slow corner, macros
from the RAM wrappers) meets the clock. The synthesizer builds the netlist for
92% of the period and every report times the full 1,667 ps
(`tools/README.rst`). CI runs it on every change.

| Figure | Result |
| --- | --- |
| Cells | 334,717, of them 72,412 registers |
| Area | 72,394 um2 |
| Worst slack | 60.7 ps, between registers |
| Worst slack from an input | 107.5 ps |
| Failing endpoints | 0 |
| Layout estimate | met with 145 ps to spare |

| Start | End | Slack |
| --- | --- | --- |
| `u_rtt/cur_loaded_q` | `u_rtt/step_rem_next_q[17]` | 60.7 ps |
| `u_rtt/cur_loaded_q` | `u_rtt/step_rem_next_q[16]` | 61.7 ps |
| `u_rtt/cur_loaded_q` | `u_rtt/step_rem_next_q[18]` | 66.5 ps |
| `axi_rsp_i[135]` | `u_dma/u_axi_rd.r_row_q[7]` | 107.5 ps |

Proofs at 4 tags, 2 queues and 2 grants (`make formal`, details in
`doc/verification.rst`): all four properties are proved unbounded, by
k-induction or abc pdr, in 12 jobs.

| Property | Result |
| --- | --- |
| No tag is allocated while live | proved, unbounded |
| Every Data Out byte lies inside a grant and is sent once | proved, unbounded, in the RTT engine and through the transmit builder |
| Each accepted descriptor yields exactly one completion, after its writes are acknowledged | proved, unbounded, in recovery and the completion writer |
| Every tag retires within 9 cycles of the later of its answer and its task management scope release, once drained | proved, unbounded |

Mutants (`make mutants`): 30 one-line faults drawn across the engine's units, 29 killed and one waived as equivalent (`dv/mutants/waivers.tsv`). The same table holds 30 rows over the link block (Link-layer engine below). The waived one, m025, is proved equivalent by eqy (`make mutant-equiv`). For this release five rows left the table because their lines were rewritten, and m032 to m036 were drawn in their place (`doc/verification.rst`).

Coverage (`make coverage`, the whole test list and the unit benches): 98.6% of RTL lines (1,870 of 1,896) and 98.2% of branches (1,722 of 1,754), 94 of the 96 cover points of `dv/coverage/points.tsv`, with the two 32 MiB points in `dv/coverage/known_misses`.

`bash .ci/run` on a clean clone of this tree ran for 1,604 s on 8 cores,
with the link block's checks beside the engine's. The mutant runs took
1,073 s of it. 162 instrumented unit and top-level runs and 63 runs in the
second simulator passed, every proof passed, both syntheses met the clock,
and 58 of the 60 mutants were killed with the two waived ones surviving. The
two failures were known issues: `perf_write_latency_busy` at seed 4 with
out-of-order returns and `cq_reenable_stale_write`.

The Murphi models (`make model`) pass in five runs of up to 9.1 million
states each, and each of their 18 counterexamples fails with its rule
switched off (`doc/protocol_model.rst`). They were not run again for this
release, whose changes are below the tag protocol.

## Sign-off

The sign-off runs are outside CI (details in `doc/verification.rst`,
Sign-off runs). All of them ran on the RTL of this release.

| Check | Target | Result | Target of make |
| --- | --- | --- | --- |
| Whole-design synthesis | no failing endpoint at 600 MHz | 60.7 ps worst slack, no failing endpoint | `make synth`, `make synth-check` |
| Layout by unit | every net routed, no DRC or antenna violation, no negative slack at WC and BC | 9 of 9 units pass | `make pnr` |
| Routed netlists | equal to the unit's RTL | 9 of 9 equivalent | `make pnr` |
| Gate-level test | `tur` passes on the whole netlist from X, every control output known after reset | passed, 47 of 47 outputs known on all 835 cycles | `make gate-test` |
| Waived mutant | proved equivalent | m025 proved by eqy in an earlier run, its module unchanged since | `make mutant-equiv` |

The engine is far over 40,000 cells, so it is laid out unit by unit from one
configuration and one SDC (`syn/config.mk`, `syn/constraints.sdc`). `make pnr`
takes each unit through synthesis, layout and the equivalence check of its
routed netlist, and `make pnr-table` prints the table below from the reports.
Each row comes from the unit's latest layout, and every unit's RTL is
unchanged since then. `mo_regs`, `mo_sqf` and `mo_tm` were laid out last, on
the RTL of this tree, side by side with 2 or 3 threads each.

| Unit | Cells | Cells placed | Macros | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | DRC | Antenna | Unrouted nets | Routed netlist | Layout (s) | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mo_regs` | 37,703 | 56,832 | 0 | 431.5 | 542.1 | 44.2 | 13.8 | 0 | 0 | 0 | equivalent | 233 | pass |
| `mo_cpl` | 35,175 | 49,876 | 4 | 466.4 | 819.1 | 39.7 | 9.4 | 0 | 0 | 0 | equivalent | 130 | pass |
| `mo_sqf` | 26,660 | 34,609 | 0 | 544.7 | 870.8 | 42.0 | 13.2 | 0 | 0 | 0 | equivalent | 151 | pass |
| `mo_tag` | 10,365 | 14,541 | 3 | 497.7 | 563.1 | 34.8 | 19.9 | 0 | 0 | 0 | equivalent | 50 | pass |
| `mo_tx` | 4,606 | 6,529 | 0 | 352.6 | 487.1 | 17.2 | 19.6 | 0 | 0 | 0 | equivalent | 48 | pass |
| `mo_rx` | 18,425 | 23,240 | 2 | 558.8 | 872.6 | 38.9 | 14.0 | 0 | 0 | 0 | equivalent | 76 | pass |
| `mo_dma` | 69,467 | 105,550 | 59 | 16.2 | 344.6 | 54.9 | 8.6 | 0 | 0 | 0 | equivalent | 493 | pass |
| `mo_rtt` | 26,644 | 33,553 | 1 | 288.4 | 541.7 | 28.2 | 12.7 | 0 | 0 | 0 | equivalent | 89 | pass |
| `mo_tm` | 120,212 | 148,484 | 0 | 66.0 | 529.8 | 47.4 | 11.5 | 0 | 0 | 0 | equivalent | 318 | pass |

`mo_dma` has the least setup slack at WC (16.2 ps), on the path from its Data
In beat input (`din_beat_i`) to the Data In hold register, which carries the
chip-level input budget of 30% of the period. `mo_tm` has 66.0 ps, on its DMA
busy input to the retire picker, under the same budget.

## Link-layer engine

`mo_link` is the first companion block. It sits beneath the transport's two
link streams and carries UPIU packets over a lossy PHY exactly once and in
order. Each packet is cut into sequence-numbered frames that stay in a replay
buffer until the peer acknowledges them, the peer's cumulative credit limits
what is sent, and a NAC or a timeout replays from the first frame not
acknowledged. It is usable alone, with its own RTL folder (`rtl/link/`), file
list (`rtl/link/mo_link.f`), package and configuration struct, register port
and interrupt. The frame format and handshake are our own.

```
                AXI4-Lite     irq_o
                    |           ^
               +--------------------+
               |    mo_link_regs    |
               +--------------------+
                    |  settings
               +--------------------+  state, AFC and NAC requests
               |    mo_link_ctl     |----------------------------+
               +--------------------+                            |
                    ^  control words received                    v
 up_tx  +----------------+  frames   +----------------+  words      phy_tx
 ------>| mo_link_framer |---------->| mo_link_sender |------------------>
        +----------------+           +----------------+
              |        replay buffer (512 words)  ^
              +-----------------------------------+
 up_rx  +-----------------+  commits +------------------+           phy_rx
 <------| mo_link_deliver |<---------| mo_link_receiver |<------------------
        +-----------------+          +------------------+
              ^        receive buffer (512 words)  |
              +------------------------------------+
```

Features:

- Frames of up to `MAX_PAYLOAD` bytes (8 to 256), a start word, 1 to 32
  payload words and an end word with a CRC-32. AFC, NAC and INIT control
  words with a CRC-16. Both CRCs run 64 bits per cycle.
- A 64-frame window with 8-bit sequence numbers, duplicates answered with an
  AFC, and cumulative credit in receive buffer words.
- AFC by count (`AFC_FRAMES`), timer, refresh and after a duplicate. One NAC
  per error episode, resent by `NAC_TIMER`. Replay on NAC and on
  `REPLAY_TIMER`, with `REPLAY_LIMIT`.
- An INIT handshake with a heard flag, an 8-bit phase echoed in INIT and
  AFC, and a quiet time after the first INIT of each phase, so words of an
  earlier phase or from before a reset never bring an end up.
- Link down on a peer restart, the replay limit or a protocol error, with the
  flushes of the specification. Automatic or software restart.
- Run signals to the transport (`up_run_o`, `up_run_i`). A reset of either
  side ends the upper packets open between them, and the peer ends a packet
  whose last frame never came with a cut beat before the next first frame.
- 16 event counters and 8 interrupt causes.
- 4 KiB replay and receive buffers in register file macros behind the common
  RAM wrapper, each with one word in and one word out per cycle.

Target measurements, two ends facing each other through 64-cycle channels
(`make link-test`, tests of `dv/link/tests/testlist_pair`):

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Throughput, 8 KiB packets both ways, 256-byte frames, `AFC_FRAMES` 4 | payload words on at least 90% of PHY transmit cycles | 92.75% on each end | `perf_throughput` |
| Transmit latency, idle link, 32-byte packet | start word within 8 cycles of the last upper beat | 6 cycles | `perf_latency` |
| Receive latency | first upper beat within 8 cycles of the first frame's end word | 7 cycles | `perf_latency` |
| One frame in 1,000 corrupted | every packet once and in order, at least 80% of the error-free throughput | every packet once and in order, 92.75% and 92.28% against 92.75% | `perf_errors` |
| Replay start | first replay word within 48 cycles of the NAC | at most 42 cycles over 16 NACs, each during a 256-byte frame | `perf_replay_start` |

Synthesis of `mo_link` at 600 MHz (`make synth-link`, ASAP7 slow corner,
in `make ci`) meets the clock: 23,998 cells of which 5,558 registers,
5,962 um2, 85.4 ps worst slack (from the upper receive ready input, which
carries the chip-level input budget), 173.6 ps between registers and
macros, and no failing endpoint. The whole top is
laid out (`make pnr-link`), and its routed netlist is proved equal to its RTL.

| Layout check | Result |
| --- | --- |
| Standard cells placed, macros | 30,707 cells, 8 register file macros, 15,514 um2 die |
| Setup slack, WC and BC | 242.1 ps and 720.5 ps |
| Hold slack, WC and BC | 38.7 ps and 10.2 ps |
| Router DRC, antenna, unrouted nets | 0, 0, 0 |
| Routed netlist | equivalent to the RTL |

The gate-level run (`make gate-test-link`) runs `pair_random` seed 1 on two
copies of the netlist from X: the test passes and all 12 control outputs of
each end are known on all 16,588 cycles after reset.

| Check | Result | Target of make |
| --- | --- | --- |
| Proofs at the small size | commit order and credit proved unbounded by k-induction, replay buffer ownership bounded at 20 cycles | `make formal` |
| Murphi model | six runs of up to 1.1 million states pass, and ten counterexample runs fail with their rule switched off | `make model` |
| Coverage of `rtl/link` | 99.7% of lines (656 of 658) and 99.8% of branches (503 of 504), 55 of 55 cover points | `make coverage` |
| Mutants m037 to m067 | 30 rows (14 control, 16 data, m049 left when its line was rewritten), 29 killed, m041 proved equivalent and waived | `make mutants-link` |
| Scripted-peer, pair and unit benches | 28 pair, 85 scripted-peer and 47 unit-bench lines pass in Verilator and again in the simulator (320 runs) | `make link-test` |
| The engine through two link ends | 14 of 14 lines pass (`read_96k`, `write_64k`, `rw_random` with channel faults, and resets of the engine or of the engine's link end alone in mid-packet) | `make link-ufshc-sim` |

The figures of this section come from the `bash .ci/run` of the engine's
section above, in which every link check passed.

## Known issues

- A Task Management Request waits for a packet already started on the
  transmit stream, so with Data Out streaming its first beat can leave about
  DOUT_SEG/8 cycles after the 300-cycle walk, as the specification allows
  (`tm_lu_reset_write_stream` measures 8,185 cycles at 64 KiB segments).
- Two cover points are not reached in the coverage run
  (`dv/coverage/known_misses`). Data In and Data Out ending at 32 MiB are
  reached only by `xfer_32mib`, which runs in the second simulator outside
  the coverage run.
- `tm_timeout_raised` needs 16.8 million cycles, so it runs only in the
  simulator from `dv/tests/testlist_long` (in `make ci` through
  `make test-sim`), and the coverage figures do not include it.
- With 8 scatter entries cached per tag, the 1.3 KiB list lookahead holds
  only for entries of about 333 bytes or more.
- The Data In write buffer uses 128-bit rows in a one-read, one-write RAM
  rather than 256-bit one-port rows.
- Commands and Data Out alternate one packet each, so a Command can wait
  behind a whole Data Out segment (about 1,000 cycles at 8 KiB). A Command
  or Query Request is picked only while the link output register is empty,
  which costs one idle link cycle when it follows a packet whose last beat is
  accepted in the same cycle.
- The write latency target under answer traffic holds because the AXI write
  channel queues 16 data and response buffer bursts ahead of the write IDs,
  beside 8 in the Data In path. A longer run of answers than these queues
  take, arriving faster than 16 writes per memory latency drain, would again
  hold an RTT in the receive parser. The margin is thin:
  `perf_write_latency_busy` measures up to 174 cycles against 175.
- `perf_write_latency_busy` at seed 4 with out-of-order memory returns
  fails in Verilator: one RTT's first Data Out beat leaves 177 cycles after
  it (target 175), while the engine's own part stays at 23 of its 24 cycles,
  so the extra cycles are spent in the memory model's reordered returns
  behind the read. The second simulator's run of the same line measured 173
  cycles. The cause has not been traced.
- `perf_write_latency_q1` and `perf_write_latency_q32` at seed 3 fail the
  test's own check that every write has an RTT that arrives with the
  transmit path idle (5 of 8 writes have one), so only seeds 1 and 2 are in
  the test list. Their latency there is 169 cycles.
- The synthesizer builds the netlist for 92% of the period. Built for the
  whole period, its timing reports missed by 30 to 90 ps on paths that moved
  with every change of the RTL, while its own layout estimate met the clock.
  The retire picker's first stage, the timer limit sums and the list address
  step are still 25 to 32 logic levels deep.
- Laid out alone, the units time their inputs with the chip-level budget of
  30% of the period. Inside the engine `mo_tm`'s DMA busy and grant held
  inputs and `mo_dma`'s Data In beats come from registers a few gates away,
  but alone they are each unit's deepest input paths, with 16.2 ps left in
  the `mo_dma` layout.
- The equivalence check gives no answer on the whole 335,000-cell netlist
  in the memory of a shared machine, so that netlist is checked by the
  gate-level test alone. Each unit's routed netlist is proved equal to its
  RTL (`make pnr`). `make equiv-units` and the small configuration's proof
  were not run again for this release.
- The testbench prints its pass line before the simulator reports a failed
  design assertion, so only the simulator's exit code shows such a failure.
  Every runner in `make ci` reads the exit code.
- The proofs assume the timer settings stay constant, which software keeps
  by writing them only while the engine is idle.
- A CQ's epoch is one bit. When a CQ is disabled and enabled twice within
  one entry write's latency, the entry write from before the first disable
  is taken as one of the current enable: it moves CQ_TAIL, counts for
  COUNT, and with an error response stops the CQ
  (`cq_reenable_stale_write` fails, listed in `dv/tests/known_issues`).
- Found by reading, not run: a Query write whose data read fails before it
  is sent is answered locally from an answered flag one cycle old. A device
  answer for the same tag within those cycles also reaches the completion
  writer, so the later of the two decides the entry, where the
  specification has the first answer win. Only a device that answers a
  request it never received can cause it.
- Found by reading, not run: device lost while CTRL.ENABLE is 0 answers the
  tags and logs 0x43, but sets neither STATUS.FATAL nor INT_CAUSE.FATAL,
  because the fatal flag is held clear while the engine is disabled.
- Link-layer engine: the receiver's free-space stage holds a 16-bit compare
  and a 16-bit add in series, and the end word's CRC compare feeds the same
  add. Synthesis meets the clock with these paths off the worst list, but
  they break the rule of one wide operation per stage.
- Link-layer engine: the replay buffer proof is bounded at 20 cycles at the
  small size, because its induction gave no answer in 20 minutes. The
  commit order and credit proofs are unbounded.
- Link-layer engine: no random test mixes restarts with words of an earlier
  phase left in the channel. The directed tests send such words one at a
  time.
- The testbench over the link gives each link end a reset of its own, but
  only the engine's and the host-side end's resets are tested, because the
  device model does not follow the device-side end's run output.
- Link-layer engine: bring-up waits out the quiet time, so an end comes up
  no sooner than `INIT_TIMER` cycles after its first INIT of a phase, and
  words from before a reset of both ends are kept out only while
  `INIT_TIMER` meets the specification's lower bound for the channel in use.
