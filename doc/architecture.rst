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
     - ``cmd_sent`` in the first cycle the first beat of the tag's packet is
       offered on the link, whether or not it is accepted.
       ``cmd_done`` when the builder no longer holds an entry for the tag,
       after the last beat or when the command is dropped because the tag is
       aborting or answered (``dropped`` set, no ``cmd_sent``).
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
