Microarchitecture
=================

The engine is split into seven units on one clock (``clk_i``) and one
asynchronous active-low reset (``rst_ni``). Each piece of per-tag state has
exactly one owner. Other units read the owner's flip-flop vectors or send it
events, so no state has two writers.

.. code-block:: text

                 AXI4-Lite
                     |
                 +--------+  config, tails, heads        +--------+
                 | mo_regs|----------------------------->| mo_sqf |
                 +--------+<-----------------------------+--------+
                     ^  status, error events                 | checked descriptors
                     |                                   +--------+   context reads
                 +--------+   retire picks  +-------+    | mo_tag |<-----------+
     irq_o <-----| mo_cpl |<----------------| mo_tm |    +--------+            |
                 +--------+                 +-------+        | allocation      |
                     | entry writes     flags ^  ^ events    v broadcast       |
                 +---------------------------------------------------+   +-------+
   AXI4 <------->|                     mo_dma                        |-->| mo_tx |--> link tx
                 +---------------------------------------------------+   +-------+
                     ^ Data In, answers      | Data Out bytes               ^ Data Out
                 +--------+   grants     +--------+-------------------------+
   link rx ----->| mo_rx  |------------->| mo_rtt |
                 +--------+              +--------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Owns
   * - Registers and doorbells
     - ``mo_regs``
     - register file, SQ tails, CQ heads, error log and counters
   * - Completion writer
     - ``mo_cpl``
     - completion record (status, response, residual) per tag, per-CQ pending
       lists, CQ tails and phases, coalescing, interrupts
   * - Submission fetcher
     - ``mo_sqf``
     - WRR arbiter, fetch heads, stored heads, descriptor reads, prefetch
       buffer, descriptor checks
   * - Tag allocator
     - ``mo_tag``
     - free tag FIFO, tag limit, context SRAM
   * - Transmit builder
     - ``mo_tx``
     - command queue, Command, Query, NOP OUT and Data Out packet units,
       packet arbiter
   * - Receive parser
     - ``mo_rx``
     - header decode, receive table, outstanding grant counts, routing
   * - Scatter-gather DMA
     - ``mo_dma``
     - AXI manager and its ID tables, cursor table, list reads, Data In write
       path, Data Out read path, response buffer and completion entry writes,
       per-tag busy counts
   * - RTT write engine
     - ``mo_rtt``
     - grant table, Data Out buffer, segment splitting
   * - Task management and recovery
     - ``mo_tm``
     - per-tag lifecycle flags, walk fields, retire picker

Channels between units
----------------------

Every channel with a ready follows the AXI rule: the payload is held stable
and valid stays asserted until ready is seen. A channel without a ready is an
event, and its receiver must take it in the cycle it is offered. All payload
types are in ``mo_pkg``.

.. list-table::
   :header-rows: 1

   * - Channel
     - From, to
     - Handshake
     - Rule
   * - ``desc_rd_req``
     - sqf, dma
     - valid, ready
     - One descriptor (four AXI beats) at a 64-byte aligned address, into a
       prefetch slot the fetcher has reserved.
   * - ``desc_rd_rsp``
     - dma, sqf
     - event
     - Exactly four beats per request, each tagged with slot and beat index.
       Beats of different requests may interleave. ``err`` on any beat fails
       the descriptor.
   * - ``sqe``
     - sqf, tag
     - valid, ready
     - A checked descriptor with its SQ number and check result.
   * - ``alloc``
     - tag, rx, dma, tm
     - valid, ready
     - The top level ANDs the three readies and gives each receiver the fired
       handshake as its valid, so a receiver's ready must not depend on its
       valid. A nonzero ``error`` means the descriptor failed its checks and
       the tag never reaches the link.
   * - ``ctx_rd``, ``ctx_rsp``
     - tx, tag
     - valid, ready, then event
     - Context SRAM read by tag. Responses come back in request order, at
       most two outstanding.
   * - ``cmd_go``
     - dma, tx
     - valid, ready
     - The tag's Command, Query Request or NOP OUT may be sent. For a tag
       with data, the first list entries are cached. Never sent for a tag
       whose allocation carried an error.
   * - ``cmd_sent``, ``cmd_done``
     - tx, tm
     - event
     - ``cmd_sent`` on the first accepted beat of the tag's packet.
       ``cmd_done`` when the builder no longer holds an entry for the tag,
       after the last beat or when the command is dropped because the tag is
       aborting (``dropped`` set, no ``cmd_sent``).
   * - ``grant``
     - rx, rtt
     - valid, ready
     - A checked RTT, in arrival order. The receive parser raises the tag's
       outstanding grant count when it issues the grant.
   * - ``grant_done``
     - rtt, rx
     - event
     - Exactly once per grant, when its last Data Out beat has been taken by
       the transmit builder or the grant has been discarded.
   * - ``dout_rd``, ``dout_data``
     - rtt, dma
     - valid, ready, then event
     - A read of ``length`` bytes at a transfer offset of one tag. Requests of
       one tag are contiguous and in increasing offset order. Data returns in
       request order as packed 16-byte beats (the last one shorter), so the
       engine must have reserved buffer space for the whole request. Beats
       with ``err`` carry zeros.
   * - ``dout_seg``, ``dout_beat``
     - rtt, tx
     - valid, ready
     - A Data Out segment, offered once its first data is buffered, then
       exactly ceil(length / 8) beats of it, ``last`` on the final one.
   * - ``din_hdr``, ``din_beat``
     - rx, dma
     - valid, ready
     - A Data In payload (``DinData``) or a whole answer UPIU for the response
       buffer (``DinRespBuf``, header included), then exactly
       ceil(length / 8) beats. The ``din_hdr`` handshake raises the tag's busy
       count, which the DMA lowers once every write of that packet is
       acknowledged. Data In offsets of one tag are contiguous.
   * - ``answer``
     - rx, tm and cpl
     - event
     - After the last beat of a Response, Reject, NOP IN or Query Response for
       a live, unanswered tag of the matching kind. Any response buffer
       hand-over of that packet happened earlier. At most one answer every four
       cycles. The completion writer stores the record in a way that a retire
       pick of the same tag in a later cycle reads it.
   * - ``tag_err``
     - rx, dma, rtt to tm
     - event
     - An error on one tag. Recovery keeps the first code.
   * - ``retire``
     - tm, cpl
     - valid, ready
     - A tag ready to complete, with its SQ number, command identifier, answer
       source and error code.
   * - ``cpl_wr``, ``cpl_ack``
     - cpl, dma
     - valid, ready, then event
     - A 16-byte completion entry write. Acknowledgements return in request
       order.
   * - ``free``
     - cpl, tag and tm
     - event
     - The tag's entry write has been acknowledged and the tag goes back to
       the free FIFO.
   * - ``err``
     - every unit, regs
     - event
     - An error log event.

Vectors of one bit per tag pass between owners and readers: ``live``,
``answered`` and ``aborting`` from recovery, ``busy`` from the DMA, and
``grant_held`` from the receive parser.

Retire rule
-----------

Recovery offers a tag to the retire picker when it is live, answered, not
already retiring, its DMA busy bit is clear (no write unacknowledged and no
list read outstanding), it holds no grant, the transmit builder holds no
command entry for it, and no task management slot has it in scope. The pick
sets the retiring flag, and the free clears it along with live.

Write latency budget
--------------------

The first Data Out beat of a grant must leave within the memory latency plus 24
cycles of the RTT's last beat. We count the engine's own part in two pieces:
from the RTT's last beat on the link to the AR handshake of the read that holds
the grant's first byte, and from that read's first R beat to the first header
beat of the Data Out UPIU on the link. Each stage below is one register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Cycles
   * - Receive checks and grant
     - receive parser
     - 3
   * - Grant loaded into the cursor (an idle engine skips the grant queue)
     - RTT engine
     - 1
   * - Segment opened and read request registered
     - RTT engine
     - 1
   * - Cursor table read
     - DMA
     - 1
   * - Cursor loaded
     - DMA
     - 1
   * - Scatter entry read, when the cursor sits at an entry end
     - DMA
     - 2
   * - Chunk registered
     - DMA
     - 1
   * - AR registered
     - DMA
     - 1
   * - **RTT to AR**
     -
     - **11**
   * - R beat registered
     - DMA
     - 1
   * - Row picked from the landing beat, bypassing the read buffer
     - DMA
     - 1
   * - Packer hold register (one more when the read starts inside a beat)
     - DMA
     - 1 or 2
   * - Packed beat registered
     - DMA
     - 1
   * - Segment offered on its first beat
     - RTT engine
     - 1
   * - Packet pick, first header beat registered on the link
     - transmit builder
     - 1
   * - **R to header**
     -
     - **6 or 7**
   * - **Total, against 24**
     -
     - **17 or 18**

The budget leaves 6 cycles of margin. The entry read is always needed for the
first grant of a tag and whenever the previous grant ended on an entry end, so
it is counted.

We removed stages rather than shortening them:

- A grant that finds the RTT engine idle and its queue empty loads the cursor
  directly, and the first read request leaves in the next cycle.
- A segment is offered to the transmit builder when its first packed beat
  arrives from the DMA. The header takes four link beats, so the rest of the
  data is buffered before it is needed, and a stall inside the packet is legal.
- The read beat that the row pick is waiting for goes straight into the packer
  instead of through the read buffer.
- The segment offset and remainder of a grant are kept one segment ahead, so no
  32-bit add or compare sits between the grant and the read request.

Descriptor, list and completion traffic must not delay a Data Out read:

- Data Out reads win the AR port over descriptor and list reads.
- Ten of the 16 read IDs belong to Data Out reads, so a full set of descriptor
  and list reads never blocks one.
- After the first read of a Data Out request, AR stays idle for three cycles.
  Read data of different IDs may interleave beat by beat, and the gap lets the
  first beats of that read return before a later read is due.

Read data can still wait behind older reads that the memory returns first, and
a segment waits for a packet that the transmit builder has already started.
Neither wait is part of the budget above.

The top-level tests measure the RTT's last beat to the header's first beat
against the memory latency seen at the AXI port (151 cycles) plus 24, seed 1
out of order and seed 2 in order:

.. list-table::
   :header-rows: 1

   * - Test
     - Out of order
     - In order
     - Target
   * - ``perf_write_latency_q1``
     - 173
     - 170
     - 175
   * - ``perf_write_latency_q32``
     - 172
     - 173
     - 175
   * - ``perf_write_latency_busy``
     - 268
     - 200
     - 175

The typical RTT takes 169 cycles, 18 of them in the engine. In the busy test
the longest cases come from the receive stream being held for up to about 100
cycles before the RTT is decided, while the grant to header part stays within
166 to 180 cycles.
