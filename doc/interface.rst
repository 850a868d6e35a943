Interface specification
=======================

Mooreite-UFSHC is the host side of a UFS-class transport. Software places
64-byte descriptors in submission queues (SQs) in host memory and rings a
tail doorbell. The engine fetches each descriptor, gives it a task tag, sends
the request UPIU to the link layer, moves data between the link and host
memory through the descriptor's scatter list, and writes a 16-byte entry to a
completion queue (CQ) once the device has answered and every data write of the
command has been acknowledged.

The transaction model follows the reference documents ("Let's take a look at
how the commands or requests in UFS are executed" for the UPIU kinds and the
command, data and status phases, and "UFS 4.1 transport layer and command
set", sections 2 to 4, for the header fields and task management). Those
documents give no bit positions or type codes. The header encoding below is
our own, built from their field list, and the engine claims no JEDEC
conformance. CDBs pass through opaque. Direction and expected length come
from the descriptor.

This document describes what is seen at the ports and in the registers. The
sizes are those of the default configuration (32 queues, 256 tags).

Clock and reset
---------------

Everything runs on ``clk_i`` (600 MHz target on ASAP7). ``rst_ni`` is an
asynchronous active-low reset of the whole block, released synchronously by
the integrator. While ``rst_ni`` is low no port accepts or offers a transfer:
every ready and valid output is low and ``irq_o`` is low. The first cycle
after reset is a normal cycle in which any port may be used. Reset clears
every register to its reset value, drops every command in flight and returns
every tag to the free list. There is no other reset domain.

A reset of the engine ends both link streams where they stand. No further beat
of a packet in progress is offered or taken, and the link layer learns of the
reset from ``link_run_o``, which it must take as the end of any packet in
progress on either stream. ``link_run_o`` is a register that ``rst_ni`` clears
and that every rising edge of ``clk_i`` with ``rst_ni`` high sets, so it is low
during reset and until the first such edge, while neither link stream moves.
The link layer can be reset alone, and ``link_run_i`` low tells the engine to
end the packets that the link layer has left open, as described under Link
streams.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``axil_req_i``, ``axil_rsp_o``
     - in, out
     - 32-bit data, 16-bit address
     - AXI4-Lite subordinate for the register map
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - 128-bit data, 64-bit address, 4-bit ID
     - AXI4 manager for queues, scatter lists, data and response buffers
   * - ``irq_o``
     - out
     - one per CQ
     - level interrupt per completion queue, from a register
   * - ``link_tx_data_o``, ``link_tx_keep_o``, ``link_tx_last_o``,
       ``link_tx_valid_o``, ``link_tx_ready_i``
     - out
     - 64 + 8 + 1
     - transmit stream to the link layer, one UPIU per packet
   * - ``link_rx_data_i``, ``link_rx_keep_i``, ``link_rx_last_i``,
       ``link_rx_valid_i``, ``link_rx_ready_o``
     - in
     - 64 + 8 + 1
     - receive stream from the link layer, one UPIU per packet
   * - ``link_run_o``
     - out
     - 1
     - low while the engine is in reset, to the link layer's run input
   * - ``link_run_i``
     - in
     - 1
     - the link layer's run output, tied high where no link layer can be
       reset apart from the engine

The AXI and AXI4-Lite ports are request and response structs passed as type
parameters. Their default types (``mo_pkg::axi_req_t``, ``axi_rsp_t``,
``axil_req_t``, ``axil_rsp_t``) carry the usual AXI4 channel signals.

Link streams
------------

Both streams carry one UPIU per packet with valid-ready handshakes. Byte 0 of
the packet is in ``data[7:0]`` of its first beat. Every UPIU starts with a
32-byte header (four beats). A data segment follows at beat 4, byte lane 0,
so a packet with a data segment of L bytes has 4 + ceil(L/8) beats.
``last`` marks the final beat. ``keep`` is all ones except on the last beat
of a packet whose length is not a multiple of 8, where the low L mod 8 bits
are set. The transmitter holds data stable while valid is high and ready is
low, and may drop valid between beats of one packet.

On the receive stream the engine takes byte validity from the header's data
segment length and does not check ``keep``.

A packet is open on a stream from the cycle in which one of its beats is taken
until its last beat is taken. The engine registers ``link_run_i`` once, and in
every cycle in which the registered copy is low it ends the open packets:

- Transmit. The engine offers none of the remaining beats of the open packet.
  It passes them on internally and treats the packet as sent in full. A
  Command, Query Request or NOP OUT then waits for its answer, a Data Out
  segment counts as sent within its grant, and a Task Management Request
  waits for its answer or its timeout. The next beat offered is the first beat
  of a packet, and it follows once the remaining beats have passed, which for
  Data Out means once their data has been read. A packet of which no beat has
  been taken stays offered and is sent whole later.
- Receive. The open packet is ended as cut short, as if a last beat carrying no
  bytes had come right after the beats already taken, and it is handled as
  error 0x15 in the error table. It is never well formed, because that beat
  either comes before the header and data segment are complete or runs past
  them. The next beat taken is the first beat of a packet.

The copy lags ``link_run_i`` by one cycle, so the link layer must take and
offer no beat in the cycle after the first rising edge at which ``link_run_i``
is sampled low. A link layer meets this when its run output is a register like
``link_run_o`` and it moves no beat while that output is low. From the cycle
after that one, the engine may drop ``link_tx_valid_o`` of an open packet
while ``link_tx_ready_i`` is low.

Header encoding
---------------

Multi-byte fields are little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Use
   * - 0
     - transaction type (bits 5:0), bits 7:6 zero
     - see the type table
   * - 1
     - flags
     - bit 0 read, bit 1 write, bit 2 overflow, bit 3 underflow
   * - 2
     - LUN
     - bit 7 WLUN_ID, bits 6:0 UNIT_NUMBER_ID
   * - 3
     - task tag
     - command tag 0 to 255, or task management slot 0 to 7
   * - 4
     - function
     - Query function (Query Request), task management function
   * - 5
     - reserved
     -
   * - 6
     - response
     - UTP response, Query response, Reject reason
   * - 7
     - status
     - SCSI status
   * - 8 to 11
     - data segment length
     - bytes of data segment after the header
   * - 12 to 15
     - word 1
     - Command: expected data transfer length. Response: residual count
   * - 16 to 19
     - word 2
     - Data In, Data Out, RTT: buffer offset. Task management request:
       parameter 1 (target LUN in byte 16). Task management response:
       service response in byte 16. Reject: rejected transaction type in
       byte 16
   * - 20 to 23
     - word 3
     - RTT: data transfer count. Task management request: parameter 2
       (target task tag in byte 20)
   * - 24 to 31
     - words 4 and 5
     - task management parameter 3 in bytes 24 to 27
   * - 16 to 31
     - CDB or Query fields
     - Command: the 16 CDB bytes (CDB byte 0 at byte 16). Query Request and
       Response: 16 opaque bytes

Transaction types, with bit 5 set for device-to-host UPIUs:

.. list-table::
   :header-rows: 1

   * - Host to device
     - Code
     - Device to host
     - Code
   * - NOP OUT
     - 0x00
     - NOP IN
     - 0x20
   * - Command
     - 0x01
     - Response
     - 0x21
   * - Data Out
     - 0x02
     - Data In
     - 0x22
   * - Task Management Request
     - 0x04
     - Task Management Response
     - 0x24
   * - Query Request
     - 0x06
     - Query Response
     - 0x26
   * -
     -
     - Ready To Transfer (RTT)
     - 0x31
   * -
     -
     - Reject
     - 0x3F

Fields that a type does not use are sent as zero and ignored on receipt.

The engine sends these packets:

- Command: flags bit 0 for a read, bit 1 for a write, the descriptor's LUN,
  the tag, data segment length 0, word 1 the expected length, bytes 16 to 31
  the CDB.
- Query Request: flags bit 0 for a Query read (direction none, its data
  returns in the Query Response) and bit 1 for a Query write,
  LUN 0, the tag, the descriptor's Query function in byte 4, word 1 the
  expected length, bytes 16 to 31 the descriptor's opaque bytes. A Query
  write carries its data in the request: the data segment length is the
  expected length and the data segment holds the bytes of the scatter list in
  order. A Query read has data segment length 0.
- NOP OUT: the descriptor's LUN and the tag, every other field zero.
- Data Out: the LUN of the RTT it answers, the tag, the segment length, word
  2 the segment's buffer offset, then the data.

SCSI status values are the usual ones (GOOD 0x00, CHECK CONDITION 0x02, BUSY
0x08). The UTP response values below 0x80 are the device's own (0x00 target
success, 0x01 target failure). The engine reports its own outcomes with the
values in the completion entry section.

Descriptor
----------

A submission queue entry is 64 bytes at SQ base + index x 64.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0
     - kind (bits 1:0), direction (bits 3:2), bits 7:4 zero
     - kind 0 SCSI command, 1 Query, 2 NOP OUT. Direction 0 none, 1 read
       (Data In), 2 write (Data Out)
   * - 1
     - LUN
     - sent in the request header
   * - 2 to 3
     - command identifier
     - chosen by software, returned in the completion entry
   * - 4 to 7
     - expected length
     - bytes, 0 to 32 MiB (0x0200_0000)
   * - 8 to 9
     - scatter entry count
     - entries in the scatter list
   * - 10 to 11
     - response buffer length
     - bytes, 0 for none
   * - 12
     - Query function
     - Query descriptors only
   * - 13 to 15
     - reserved
     -
   * - 16 to 31
     - opaque bytes
     - CDB or Query fields, sent unchanged
   * - 32 to 39
     - scatter list address
     - any 16-byte aligned address
   * - 40 to 47
     - response buffer address
     - any byte alignment
   * - 48 to 63
     - reserved
     -

The engine checks each descriptor before it reaches the link. The first
failing check in this order gives the error code, and the command completes
with that code and response 0x83 without any UPIU being sent. These failures
are reported in the completion entry only, not in the error log:

.. list-table::
   :header-rows: 1

   * - Check
     - Error code
   * - kind is 3
     - 0x04
   * - expected length above 32 MiB
     - 0x01
   * - direction is 3, expected length is zero but direction is not none
       (or the reverse), a NOP OUT with a direction, or a Query with
       direction read
     - 0x02
   * - nonzero expected length with scatter entry count 0
     - 0x03
   * - a Query write longer than the maximum Data Out segment
     - 0x05

The data of a Query read comes back in the Query Response's data segment and
is written to the response buffer. The Query write check uses DOUT_SEG as it is
when the descriptor arrives.

The data of a Query write is read through its scatter list as if it were one
Data Out segment at offset 0 of the expected length, and the Query Request is
sent the way a Data Out UPIU is:

- As for a Data Out UPIU, its header leaves once the first bytes of its data
  have been read, without waiting for the rest. Commands and NOP OUTs behind
  it in the transmit order do not wait for its data to be read, so they can
  leave before it. One Query write at a time waits for its data this way. A
  second Query write, and everything behind it, waits until the first one's
  data has been read. The transmit order is the order in which commands
  become ready to send: a command without data once its tag is allocated, a
  command with data (a Query write included) once its first scatter entries
  have been read. It can differ from the order of the descriptors.
- It joins the engine's queue of grants, which holds 32 grants not yet
  started, and waits while that queue is full. It does not count against
  GRANT_LIMIT. The order between a Query write and the Data Out of other tags
  is free.
- A read error is handled as for a Data Out segment (error table, 0x24). An
  error on the first 16 bytes of its data means the request is never sent.
  After those, the request is either never sent or completed with zero bytes
  to its declared length and logged with 0x24 after the read error's own
  0x20 (which of the two is free). A Query write that is never sent keeps
  0x20 as its error code and completes with response 0x83 (not sent),
  status 0 and residual 0. This holds while its tag is aborting too, and an
  answer that came earlier wins as usual.
- A Query write that has not started when its tag becomes aborting is dropped
  like any command not yet sent.

A Query never takes an RTT or a Data In: either is a UPIU on a non-data
command (0x10).

Scatter list
------------

A scatter list is an array of 16-byte entries: bytes 0 to 7 the buffer
address (any byte alignment), bytes 8 to 11 its length in bytes (at least
1), bytes 12 to 15 reserved. The transfer's bytes fill the entries in order.
Transfer bytes that fall in an entry of length 0, or past the last entry, are
an error (code 0x25) on the command. An entry that no byte reaches is not.
Data In bytes that fall there are not written. A Data Out
segment that needs them is treated like a read error (see the error table).

Completion entry
----------------

A completion entry is 16 bytes, written as one AXI beat at CQ base + tail x
16. Reserved fields are written as zero.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 1
     - command identifier
     - from the descriptor
   * - 2
     - SQ number (bits 4:0)
     - queue the descriptor came from
   * - 3
     - phase (bit 0), kind (bits 3:1)
     - kind 0 command, 1 task management, 2 queue event
   * - 4 to 5
     - SQ head (bits 11:0)
     - the queue's stored head when the entry was built
   * - 6
     - SCSI status
     -
   * - 7
     - UTP response
     -
   * - 8
     - error code
     - first error recorded on the command, 0 for none
   * - 9
     - flags
     - overflow (bit 2) and underflow (bit 3) as in the device's header,
       other bits 0
   * - 10 to 11
     - reserved
     -
   * - 12 to 15
     - residual count
     -

Status, response, flags and residual depend on how the command ended:

.. list-table::
   :header-rows: 1

   * - Ended by
     - Status
     - Response
     - Flags and residual
   * - Response, NOP IN or Query Response from the device
     - the header's status
     - the header's response
     - the header's flags and word 1
   * - Reject naming the command's tag
     - 0
     - 0x80 (rejected)
     - 0
   * - Descriptor check failure, or a Query write whose data read failed
       before it was sent
     - 0
     - 0x83 (not sent)
     - 0
   * - Successful Abort Task, Logical Unit Reset, Clear Task Set or Target
       Reset that had the command in scope
     - 0
     - 0x81 (aborted)
     - 0
   * - Device lost
     - 0
     - 0x82 (device lost)
     - 0

The phase bit is 1 for every entry of the first pass through a CQ after it is
enabled and flips each time the tail wraps to 0. Software consumes entries
while their phase matches the phase it expects.

The stored head of an SQ advances by one, in queue order, as each descriptor
of the queue has been read into the engine. A slot between the last reported
head and the tail must not be rewritten by software. Number the descriptors
posted to an SQ since it was enabled 0, 1, 2 and so on. If a command's
descriptor is number k and P descriptors have been posted when its entry is
read, the SQ head in the entry equals n modulo the queue size for some n with
k + 1 <= n <= P.

Response buffer
---------------

When a command is answered by a Response, Query Response or Reject that names
its tag, the whole UPIU (32-byte header followed by its data segment, sense
data for example) is written to the response buffer, cut to the response
buffer length, before the completion entry is written. A NOP IN is not
written there.

Register map
------------

Registers are 32 bits wide. The AXI4-Lite port takes one read and one write at
a time, and the two run independently. Byte strobes are honoured. Every
access gets an OKAY response. Unmapped addresses, and queue registers of
queues at or above the configured number, read as 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - 0x0000
     - ID
     - RO
     - 0x4D4F5546
     - 0x4D4F5546
   * - 0x0004
     - VERSION
     - RO
     - [15:0] minor, [31:16] major
     - 0x00010001 (1.1)
   * - 0x0008
     - CAPS
     - RO
     - [15:0] tags, [23:16] queues, [31:24] grants
     - configuration
   * - 0x0010
     - CTRL
     - RW
     - [0] ENABLE
     - 0
   * - 0x0014
     - STATUS
     - RO
     - [0] IDLE, [1] FATAL
     - 1
   * - 0x0018
     - TAG_LIMIT
     - RW
     - [8:0] tags in flight, clamped to 1 to the number of tags
     - the number of tags (256)
   * - 0x001C
     - DOUT_SEG
     - RW
     - [16:0] maximum Data Out segment in bytes, rounded down to a multiple
       of 8 and clamped to 64 to 65,536
     - 8192
   * - 0x0020
     - GRANT_LIMIT
     - RW
     - [2:0] outstanding grants per tag, clamped to 1 to the grants per tag
     - the configuration's grants per tag (4)
   * - 0x0024
     - TM_CQ
     - RW
     - [4:0] CQ for task management and queue event entries
     - 0
   * - 0x0028
     - INT_CAUSE
     - RW1C
     - [0] ERROR, [1] FATAL, [2] HALT, [3] TM
     - 0
   * - 0x002C
     - INT_MASK
     - RW
     - same bits as INT_CAUSE
     - 0
   * - 0x0030
     - ERR_COUNT
     - RO
     - error events since reset, saturating
     - 0
   * - 0x0034
     - ERR_LOG
     - RO, read pops
     - [7:0] code, [15:8] tag, [16] tag valid, [19:17] source, [31] valid
     - 0
   * - 0x0038
     - ERR_LOST
     - RO
     - error events not logged because the log was full, saturating
     - 0
   * - 0x003C
     - LATE_COUNT
     - RO
     - late traffic packets dropped, saturating
     - 0
   * - 0x0040
     - TICK
     - RW
     - [15:0] cycles per timer tick, clamped to 256 to 65,535
     - 4096
   * - 0x0044
     - CMD_TIMEOUT
     - RW
     - [14:0] command timeout in ticks, 0 for none
     - 0
   * - 0x0048
     - TM_TIMEOUT
     - RW
     - [14:0] task management request timeout in ticks, 0 is stored as 1
     - 1024

TAG_LIMIT takes a write only while CTRL.ENABLE is 0 and STATUS.IDLE is 1.
The error log holds 16 entries. The source field names the unit that saw the
error (0 fetcher, 1 receive parser, 2 DMA, 3 completion writer, 4 RTT
engine, 5 register block, 6 recovery). Events raised in one cycle are logged in source
order. For an error that names no tag, the tag field holds the queue number
(plus 0x20 for a CQ) and the tag valid bit is 0.

Submission queue n has its registers at 0x1000 + 0x40 x n, completion queue n
at 0x2000 + 0x40 x n.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - SQ + 0x00
     - SQ_BASE_LO
     - RW
     - [31:6] base address bits, bits 5:0 read 0
     - 0
   * - SQ + 0x04
     - SQ_BASE_HI
     - RW
     - base address bits 63:32
     - 0
   * - SQ + 0x08
     - SQ_SIZE
     - RW
     - [12:0] entries, clamped to 2 to 4,096
     - 2
   * - SQ + 0x0C
     - SQ_CTRL
     - RW
     - [0] ENABLE, [12:8] CQ, [23:16] WEIGHT (0 is stored as 1)
     - 0x00010000
   * - SQ + 0x10
     - SQ_TAIL
     - RW
     - [11:0] tail doorbell
     - 0
   * - SQ + 0x14
     - SQ_HEAD
     - RO
     - [11:0] stored head, [16] HALTED
     - 0
   * - CQ + 0x00
     - CQ_BASE_LO
     - RW
     - [31:4] base address bits, bits 3:0 read 0
     - 0
   * - CQ + 0x04
     - CQ_BASE_HI
     - RW
     - base address bits 63:32
     - 0
   * - CQ + 0x08
     - CQ_SIZE
     - RW
     - [12:0] entries, clamped to 2 to 4,096
     - 2
   * - CQ + 0x0C
     - CQ_CTRL
     - RW
     - [0] ENABLE, [1] IRQ_ENABLE, [15:8] COUNT (0 is stored as 1),
       [31:16] TIMER in units of 16 cycles, 0 for no timer
     - 0x00000100
   * - CQ + 0x10
     - CQ_HEAD
     - RW
     - [11:0] head doorbell
     - 0
   * - CQ + 0x14
     - CQ_TAIL
     - RO
     - [11:0] tail of acknowledged entries, [16] phase of the next entry
     - 0x00010000

The base, size and CQ number of a queue take writes only while the queue is
disabled, so a single SQ_CTRL write that sets ENABLE and the CQ number takes
the CQ number when the queue was disabled before the write. Registers with a
clamped or rounded field read back the stored value. A CQ number at or above the number of queues is ignored. Entry
writes already issued when a CQ is disabled still land, and entries not yet
issued wait, with their tags, until it is enabled again. STATUS.IDLE stays 0
while they wait, so software lets the queue's commands complete before it
disables a CQ to reuse the ring's memory. While a queue is disabled its tail, heads and phase are held at
their reset values (phase 1) and doorbell writes are ignored, so enabling a
queue starts it empty. A doorbell value at or above the queue size is ignored
and logged with code 0x40 (the log's tag field is the queue number, plus 0x20
for a CQ). A software header with these offsets is in
``sw/include/mo_ufshc_regs.h``.

Operation
---------

Fetch
~~~~~

A queue has work when it is enabled, CTRL.ENABLE is set, it is not halted and
its tail differs from the engine's fetch position. A tail equal to the head
means an empty queue, so an SQ holds at most its size minus one descriptors. The fetcher serves such
queues by weighted round robin: a queue sends up to WEIGHT descriptors in its
turn, then the turn passes on. WEIGHT may be rewritten while the queue is
busy. A turn keeps the WEIGHT it started with, so a turn that starts as the
write lands follows either the old or the new value. Up to 8 descriptors are prefetched, and one
more waits at the allocator, so up to 9 are read ahead of their tags. Each is
read as one 64-byte burst. A doorbell written while the queue is being fetched is
never lost, and the fetcher sees the new tail within a few cycles.

Clearing CTRL.ENABLE stops fetching, and at most 5 descriptor reads already
chosen still go out. Descriptors already fetched run to
completion. STATUS.IDLE is 1 only when no tag is live, no descriptor is
prefetched or being read, no completion is pending and no task management
slot is busy.

Allocation
~~~~~~~~~~

Each fetched descriptor takes a free tag while fewer than TAG_LIMIT tags are
live. Tags are handed out in no particular order. A tag stays live until its
completion entry has been written and acknowledged.

Reads
~~~~~

For a command with data, the engine reads the first scatter entries before it
sends the Command UPIU. The device may send Data In UPIUs for any live read
tag, interleaved with other tags at packet boundaries. Each Data In must start
at the offset where the previous one for the tag ended (0 for the first) and
stay within the expected length. Its payload is written through the scatter
list at that offset.

Writes
~~~~~~

Each RTT grants the bytes from its offset for its count. It must start where
the tag's previous grant ended (0 for the first) and stay within the expected
length, and a tag may hold at most GRANT_LIMIT grants not yet fully sent.
Grants are served in the order their RTTs arrived. Once a command is
answered, its grants are discarded at the next segment boundary: a Data Out
segment already started finishes, and no further segment of the command
starts. A grant of count C at
offset O leaves as Data Out UPIUs at offsets O, O + S, O + 2S and so on, each
min(S, bytes left) long, where S is DOUT_SEG. All segments of one grant leave
before the first segment of the next grant. The engine sends Data Out only
inside a grant, and each granted byte exactly once.

Answers
~~~~~~~

A Response answers a SCSI command, a Query Response a Query and a NOP IN a NOP
OUT. A Reject naming a command tag answers that command. The first answer for
a tag wins, and anything for the tag after it is late traffic. After the
answer the engine waits for every data write of the tag to be acknowledged,
then writes the completion entry.

Completion and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

Each SQ names its CQ in SQ_CTRL. A CQ is full when tail + 1 equals its head
modulo its size. Entries for a full CQ wait, and other CQs keep completing.
When tags run out because entries wait, allocation stops until software frees
space. The order of entries across commands is free, also within one SQ.

A CQ's interrupt is raised when the entries written since the last CQ_HEAD
write reach COUNT, or when TIMER is nonzero and TIMER x 16 cycles have passed
since the acknowledge of the first such entry's write. It is raised only after the entry's own write has
been acknowledged, and ``irq_o`` shows it while IRQ_ENABLE is set. A write to
CQ_HEAD clears it, along with the count and the timer. An entry written just
before the head write is then not counted, so software checks the queue again
after every CQ_HEAD write. Each ``irq_o`` bit changes only at a clock edge,
one cycle after the interrupt, IRQ_ENABLE or the cause interrupt of TM_CQ
that it shows.

AXI manager
-----------

The manager issues INCR bursts of 16-byte beats, at most 256 bytes long, that
never cross a 4 KiB boundary. It keeps at most 16 reads and 16 writes
outstanding, uses any of the 16 IDs, accepts read data of different IDs out of
order and interleaved, and keeps ``r_ready`` and ``b_ready`` high from the
second cycle after reset. Write
strobes mark the bytes written, and a W beat may be offered before its AW
has been accepted. Reads of partial beats read the whole beat.
A completion entry is written only after every data and response buffer write
of its command has been acknowledged, and nothing else is promised about the
order of accesses.

Receive checks and errors
-------------------------

Each check below is made on every received UPIU. An error on a command is
kept (the first one only) and reported in its completion entry. Every error
is also logged in ERR_LOG.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Code
   * - Data In, RTT, Response, NOP IN, Query Response or Reject for a tag that
       is not live or already answered
     - packet dropped, LATE_COUNT incremented, nothing logged
     -
   * - Data In on a write or non-data command, RTT on a read or non-data
       command
     - UPIU dropped, error on the command, which still waits for its answer
     - 0x10
   * - Data In or RTT with offset not equal to the expected one
     - same
     - 0x11
   * - Data In or RTT past the expected length
     - same
     - 0x12
   * - Data In or RTT of length 0
     - same
     - 0x13
   * - RTT while the tag already holds GRANT_LIMIT grants
     - same
     - 0x14
   * - RTT for a tag that is aborting or has lost traffic (see Task
       management)
     - RTT dropped, error on the command
     - 0x18
   * - answer type that does not match the command's kind (for example a
       NOP IN for a SCSI command)
     - same
     - 0x16
   * - packet ending before its header or data segment is complete,
       running past it, or ended by ``link_run_i`` (see Link streams)
     - packet dropped up to its last beat, error on the command if it named
       a live one. A Data In cut short writes only the bytes it carried
     - 0x15
   * - unknown transaction type
     - packet dropped up to its last beat, logged
     - 0x17
   * - Task Management Response or Reject of a Task Management Request
       whose slot is idle or whose sequence number is not the one in flight
     - packet dropped, LATE_COUNT incremented, nothing logged
     -
   * - AXI error on a data write or read
     - error on the command, the rest of its data and its response buffer
       write dropped (reads return zeros), for a Data Out read from when the
       engine takes the failing bytes for their segment
     - 0x20
   * - AXI error on a scatter list read
     - error on the command, its data and its response buffer write
       dropped. A segment already started is handled as after a Data Out
       read error (0x24)
     - 0x21
   * - AXI error on a descriptor read
     - queue halted (SQ_HEAD.HALTED), descriptor discarded without a
       completion, logged. Reads of the queue issued before the halt took
       effect (up to seven after the failing one) still run. Disabling the
       queue clears the halt
     - 0x22
   * - AXI error on a completion entry write
     - entry lost, tag freed, no further entries written to that CQ until it
       is disabled, logged. Entries waiting for it keep their tags and are
       written once it is enabled again
     - 0x23
   * - read error on the data of a Data Out segment
     - the rest of the grant and the command's later grants discarded. An
       error on the segment's first 16 bytes means the segment is not sent.
       After those, the segment is either not sent or completed with zero
       bytes to its declared length and logged after the read error's own
       0x20 entry, which stays the command's error code (which of the two is
       free)
     - 0x24
   * - scatter entry of length 0, or transfer bytes past the last entry
       (see Scatter list)
     - error on the command, its response buffer still written
     - 0x25

The checks are made in this order, and the first failure decides: header cut
short, unknown type (including a type byte with bit 7 or 6 set), late traffic,
data segment framing, then for Data In and RTT the direction, zero length,
offset, length, grant limit and, for an RTT, an aborting tag or one that
has lost traffic. A Response,
Query Response or Reject with a data segment of 64 KiB or more is malformed.
An answer cut short writes its response buffer padded with zeros and does not
answer the command. A Data In cut short writes the bytes of the beats it
carried and no host byte past them. It still moves the expected offset by its
full length, and the receive stream is held for at most the one AXI burst in
flight. A Data In ended by ``link_run_i`` before its first data beat carries no
bytes, so it is dropped like a header without its data segment and does not
move the expected offset. Errors are logged at the packet's last beat, in
packet order, and for a receive error that names no tag the log's tag field
holds header byte 3.

A Data In or RTT dropped by a check does not move the command's expected
offset. AXI data and scatter list errors are logged by the DMA (source 2),
descriptor read errors by the fetcher (source 0), entry write errors by
the completion writer (source 3, naming the command's tag) and the 0x24 entry
of a Data Out or Query write packet padded after a read error by the RTT
engine (source 4).

The stream is never stalled by an error, and a command with an error still
completes once it is answered.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - AXI4-Lite read and write of one register in the same cycle
     - order free: the read returns the old or the new value
   * - ERR_LOG read and a new error in the same cycle
     - the popped entry is the oldest, the new one is kept
   * - SQ_TAIL doorbell while the fetcher reads the same queue
     - no doorbell is lost, the new tail is served
   * - CQ_HEAD write while an entry is being posted to that CQ
     - the entry is posted when the CQ has room by either head
   * - two answers for one tag (Response and Reject, say)
     - the first wins, the second is late traffic
   * - Data In or RTT after the tag's answer
     - late traffic
   * - RTT while earlier grants of the tag are still being sent
     - queued, up to GRANT_LIMIT per tag
   * - Command UPIUs and Data Out waiting together
     - they alternate packet by packet, after any Task Management Request
   * - entries of several commands ready for one or several CQs
     - order free (round robin across CQs)
   * - a queue disabled while its descriptors are in the engine
     - those commands run to completion

Task management and recovery
----------------------------

The engine has eight task management slots. Slots 0 to 6 belong to software
and slot 7 to timeout escalation. Each slot holds at most one request.

Slot registers
~~~~~~~~~~~~~~

Slot s has its registers at 0x0100 + 0x10 x s. The request fields of slots 0
to 6 take writes while the slot is idle. Slot 7 takes no writes, and its
request fields read back the escalation request in progress or the last one.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - slot + 0x00
     - TM_REQ
     - RW
     - [7:0] function, [15:8] LUN byte, [20:16] SQ number
     - 0
   * - slot + 0x04
     - TM_CMD_ID
     - RW
     - [15:0] command identifier
     - 0
   * - slot + 0x08
     - TM_DOORBELL
     - WO
     - writing 1 to bit 0 starts the request, reads 0
     -
   * - slot + 0x0C
     - TM_STATUS
     - RO
     - [0] BUSY, [3:1] OUTCOME, [15:8] service response
     - 0

A doorbell for a busy slot is ignored and logged with code 0x41 (source 5,
the log's tag field holds the slot number). A slot is also busy while none
of its sequence numbers is free (see below). BUSY rises in the third cycle
after the doorbell write is accepted. OUTCOME and the service response keep the
result of the last request until the next doorbell.

.. list-table:: OUTCOME values and the response byte of the entry
   :header-rows: 1

   * - OUTCOME
     - Meaning
     - Entry response
   * - 1
     - the device answered with a Task Management Response
     - its service response
   * - 2
     - not found: no live, unanswered SCSI command matched
     - 0x84
   * - 3
     - the device rejected the request
     - 0x80
   * - 4
     - the request timed out
     - 0x85
   * - 5
     - the device was declared lost
     - 0x82
   * - 6
     - the function is not one of the five below, nothing sent
     - 0x86

Functions (our own codes, sent in header byte 4): Abort Task 0x01, Clear
Task Set 0x04, Logical Unit Reset 0x08, Target Reset 0x10, Query Task 0x80.
Service responses FUNCTION COMPLETE (0x00) and FUNCTION SUCCEEDED (0x08) are
success. Every other value is a failure.

Requests
~~~~~~~~

A doorbell makes the slot join the walk, which sweeps every tag and compares
it with the criteria of every walking slot:

- Abort Task and Query Task look for the live SCSI command with the slot's
  SQ number and command identifier. Command identifiers must be unique among
  the live commands of one SQ. A command that is not found, is already
  answered or is a Query or NOP OUT ends the request locally with outcome 2,
  and nothing is sent. A found Abort Task target is marked aborting and put
  in the slot's scope, whether or not its Command has been sent. A found
  Query Task target is put in the scope without the aborting mark.
- Logical Unit Reset and Clear Task Set scope every live, unanswered SCSI
  command with the slot's LUN byte that has been sent, and mark it aborting.
- Target Reset scopes every live, unanswered command of any kind that has been
  sent, and marks it aborting.

A command counts as sent from the cycle its first beat is offered on the
transmit stream. A walk over 256 tags ends within 300 cycles of the
doorbell, however many slots walk at once. At the ports the request's first
beat leaves by the later of 300 cycles after the doorbell and one cycle after
the end of a packet already started on the transmit stream. Then the request is sent as a Task
Management Request UPIU: header byte 2 and byte 16 the LUN byte (the target's
own for Abort Task and Query Task, 0 for Target Reset), byte 3 the slot
number in bits 2:0 and the slot's sequence number in bits 7:3, byte 4 the
function, byte 20 the target's task tag (Abort Task and Query Task), data
segment length 0. Task Management Requests go before any Command, Query
Request, NOP OUT or Data Out that has not started. From the doorbell until
the request has been handed to the transmit side, no new Command, Query
Request or NOP OUT starts. A Command, Query Request or NOP OUT may still
start in the two cycles after the doorbell write is accepted, and it is then
in the walk's scope as sent.

The transmit side drops a command that has not been sent when its tag is
aborting or answered. A tag whose dropped command, dropped RTT or discarded
grant came while it was aborting has lost traffic.

A command with data has its first scatter entries read even when its tag is
aborting or answered before that read starts, and it is dropped afterwards.
Its completion entry is written only once the read has ended. A command
allocated while FATAL is set is the exception, and its list is not read.

Results
~~~~~~~

The device answers with a Task Management Response (byte 3 the request's task
tag, byte 16 the service response) or a Reject whose byte 16 holds 0x04. An
answer whose slot is idle or whose sequence number is not that of the request
in flight is late traffic.

- Success of Abort Task, Logical Unit Reset, Clear Task Set or Target Reset
  answers every scoped tag that is not yet answered, with response 0x81
  (aborted). The first answer of a tag wins: a Response that arrives before
  this completes the command with its own status, and one after it is late
  traffic.
- A Query Task result never answers its tag and restarts no timer.
- After any other result (failure, Reject, timeout) of an Abort Task, Logical
  Unit Reset, Clear Task Set or Target Reset, a scoped tag that lost
  traffic is marked expired at once, and the other scoped tags restart their
  command timer. A dropped command or RTT, or a discarded grant, of an open
  tag whose scope has already been released also marks it expired at once.
- Each result releases the slot's scope and posts a task management entry to
  the CQ named by TM_CQ, then the slot is idle. A tag is aborting while any
  slot other than a Query Task has it in scope.

A scoped tag can't retire until its slot's result. The aborting mark does not
stop Data In, which is still written. An RTT for an aborting tag, or for one
that has lost traffic, is dropped with error 0x18 on the tag. Each grant of
an aborting or answered tag is discarded at its own next segment boundary.

Timeouts and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tick is TICK cycles. A request that has had no answer TM_TIMEOUT ticks after
it was handed to the transmit side ends with outcome 4 and logs 0x42 (source
6, the log's tag field the slot number). The timeout fires between TM_TIMEOUT
and TM_TIMEOUT + 2 ticks after the hand-over.

A request takes the slot's next sequence number (0 to 31, then 0 again)
that belongs to no timed-out request still outstanding when its doorbell is
accepted, and it keeps the number whether or not it is sent. An Abort Task or
Query Task that finds nothing (outcome 2) has therefore used its number, and
so has a request ended by a device-lost verdict after its doorbell. The
slot's next request takes the next free number after it. A doorbell that
ends at once takes no number. This is the case for an unknown function
(outcome 6) and for any doorbell while FATAL is set (outcome 5).

The answer of a timed-out request, when it comes, is dropped as late traffic
and frees its number. Clearing CTRL.ENABLE also frees every held number of a
slot that is idle.

Command timeout and escalation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While CMD_TIMEOUT is nonzero, every live, unanswered command is timed from its
allocation (or from the restart above). It expires between CMD_TIMEOUT and
CMD_TIMEOUT + 2 ticks later, records error 0x44 on the tag (the first error
wins) and logs 0x44 (source 6). With the smallest TICK the sweep of 256 tags
can add up to 8 cycles to that window. The expired mark is cleared when the tag is
answered or reallocated.

Whenever slot 7 is idle it takes an expired, live, unanswered tag and runs a
ladder for it:

1. Abort Task for the tag (skipped for a Query or NOP OUT, which start at
   step 3).
2. Logical Unit Reset of the tag's LUN byte.
3. Target Reset.
4. Device lost.

A step scopes the escalated tag itself, sent or not, besides the tags its
function scopes. After a failure, a Reject or a timeout the ladder moves to
the next step only if the escalated tag is still in scope and unanswered.
Otherwise, and after a success or a not-found, the ladder ends. Each of steps
1 to 3 posts a task management entry with slot number 7 and its own result.
Step 4 posts no entry of its own. A tag marked expired because it lost
traffic takes no 0x44 error and logs nothing, because only the timer records
and logs 0x44.

Device lost answers every live, unanswered tag with response 0x82, ends every
busy slot with outcome 5, logs 0x43 (source 6) and sets STATUS.FATAL. The
answered tags retire as their data drains. While FATAL is set, no descriptor
is fetched, a tag allocated from the prefetch buffer is answered at once with
response 0x82 and sent nothing, and doorbells of slots 0 to 6 end at once with
outcome 5. Clearing CTRL.ENABLE clears FATAL.

Task management entries
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 1
     - command identifier of the target (Abort Task, Query Task, and every
       step of slot 7), otherwise 0
   * - 2
     - SQ number of the target, as above, otherwise 0
   * - 3
     - phase (bit 0), kind 1 (bits 3:1)
   * - 4
     - slot number (bits 2:0)
   * - 6
     - function
   * - 7
     - response, as in the OUTCOME table
   * - 5, 8 to 15
     - zero

Interrupt causes
~~~~~~~~~~~~~~~~

INT_CAUSE.ERROR is set by every logged error, FATAL when the device is
declared lost, HALT when an SQ halts and TM when a slot posts its entry.
While INT_CAUSE AND INT_MASK is nonzero, the interrupt of the CQ named by
TM_CQ is raised, besides its own coalesced interrupt. Writing 1 to a bit
clears it.

Where task management meets other traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Response and a successful abort or reset result for one tag
     - the first to arrive answers the tag
   * - doorbell of a second slot while a walk runs
     - the slot joins the walk at its current position and ends after one lap
   * - a tag in the scope of two slots
     - aborting while either aborting slot holds it, retires after both
       results
   * - Task Management Request and a Data Out or Command waiting together
     - the Task Management Request goes first
   * - INT_CAUSE write of 1 and a new event for the same bit in one cycle
     - the bit stays set
   * - doorbell and the slot's own result in one cycle
     - the doorbell is ignored and logged, because the slot is still busy
   * - Command already offered on the transmit stream when a walk passes
     - it counts as sent and is in scope
