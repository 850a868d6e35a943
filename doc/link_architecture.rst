Link-layer engine: microarchitecture
====================================

``mo_link`` is built from six units and two buffers on one clock (``clk_i``)
and one asynchronous active-low reset (``rst_ni``). The transmit side stores
each frame in the replay buffer and sends it from there. The receive side
writes each frame into the receive buffer as it arrives and makes it visible
to delivery only once its end word has been checked. The control unit holds
the link state and decides which control words are due. The sender and the
receiver only carry them.

.. code-block:: text

                             AXI4-Lite      irq_o
                                 |            ^
                            +-------------------+
                            |   mo_link_regs    |<------ events, status
                            +-------------------+
                                 | cfg, restart
                                 v
                            +-------------------+  state, session, down
                            |    mo_link_ctl    |-----------------------> all units
                            +-------------------+
                      ctrl_req ^ | *_sent     ^ rx_ctrl, commit, frame_bad,
                               | v            | duplicate, credit limit
   up_tx  +---------+  push  +---------+      |
   ------>| framer  |------->| sender  |------+--------------------------> phy_tx
          +---------+<-------+---------+      |
               | write  free    ^ read        |
               v                |             |
          +------------------------+          |
          |     replay buffer      |          |
          +------------------------+          |
                                              |
   up_rx  +---------+ commit +----------+     |
   <------| deliver |<-------| receiver |<----+--------------------------- phy_rx
          +---------+------->+----------+
               ^ read  free       | write
               |                  v
          +------------------------+
          |     receive buffer     |
          +------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Owns
   * - Registers
     - ``mo_link_regs``
     - AXI4-Lite port, settings, CTRL, interrupt causes and enables, the 16
       event counters
   * - Link control
     - ``mo_link_ctl``
     - link state, INIT handshake, down causes, peer buffer size, AFC, NAC and
       INIT scheduling and their timers
   * - Framer
     - ``mo_link_framer``
     - upper transmit stream, replay buffer writes, words in use, frame
       descriptors
   * - Sender
     - ``mo_link_sender``
     - frame table, PHY transmit port, word choice, CRC-32 generation, credit,
       window, acknowledgment, replay and its timer, replay limit, protocol
       errors
   * - Receiver
     - ``mo_link_receiver``
     - PHY receive port, framing, CRC checks, sequence check, speculative
       receive buffer writes, commit and rewind, received control words
   * - Delivery
     - ``mo_link_deliver``
     - receive frame FIFO, upper receive stream, packet reassembly, credit
       limit

Signals between units
---------------------

The control unit drives the common signals from flip-flops. ``state`` is
Down, Init or Up. ``session_start`` is a one-cycle pulse in the first cycle of
Init, and every unit resets its per-session state on it. ``link_down`` is a
one-cycle pulse in the first cycle of Down after Init or Up, and every unit
flushes on it. ``session_afc`` is high in Up, and in Init once the peer has
been heard. An AFC received while it is high belongs to the session when it
echoes our phase.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Rule
   * - ``push``
     - framer, sender
     - Valid and ready. One closed frame (first payload word address, byte
       count, first and last flags) in frame order.
   * - replay ``free``
     - sender, framer
     - Event. The words of one acknowledged frame, oldest first.
   * - ``ctrl_req``
     - ctl, sender
     - Levels ``init``, ``nac`` and ``afc`` with the word contents. The
       sender pulses ``init_sent``, ``nac_sent`` or ``afc_sent`` in the cycle
       it loads a word, and the request drops in the next cycle.
   * - ``tx_busy``
     - sender, ctl
     - High from a frame's start word to its end word on the PHY.
   * - ``protocol_error``, ``replay_limit``
     - sender, ctl
     - Events that take the link down.
   * - ``rx_ctrl``
     - receiver, ctl and sender
     - Event. One good AFC, NAC or INIT between frames, in Init or Up. The
       sender sees an AFC only when ctl finds our phase in its echo.
   * - ``commit``
     - receiver, deliver and ctl
     - Event. One good in-order frame with its byte count and packet flags,
       no earlier than the cycle after its last payload word was written.
   * - ``frame_bad``, ``duplicate``
     - receiver, ctl
     - Events in Up only. A frame in error or a stray run, and a duplicate.
   * - ``tail_frames``
     - receiver, deliver
     - Committed frames of the packet whose last frame is not yet committed.
       Delivery samples it at ``link_down``.
   * - receive ``free``
     - deliver, receiver
     - Event. The charge of one frame that has left the receive buffer.
   * - ``credit_limit``, ``credit_rise``
     - deliver, ctl
     - The limit to advertise, and a pulse when it rises.
   * - ``events``
     - every unit, regs
     - Each unit drives only its own fields, and the top ORs them.
   * - ``run``
     - top, framer and deliver
     - ``up_run_i`` through one flip-flop that reset clears. Low means the
       upper side is in reset or has just left it. ``up_run_o`` comes from
       another flip-flop that reset clears and every later edge sets.

Transmit
--------

The framer writes every accepted upper beat to the replay buffer at the next
address and counts the words in use. It closes a frame at ``MAX_PAYLOAD``
bytes or at the packet's last beat and offers its descriptor to the sender.
After ``link_down`` it takes the rest of a cut packet at full rate and writes
nothing.

While ``run`` is low the framer takes no beat, and a packet open at that
point is ended. The write pointer goes back to the open frame's first address
and the words in use drop by the words already in that frame. Frames closed
before it keep their place in the buffer and their descriptors. Because no
beat is taken in that cycle, the words-in-use update is a subtract or an
increment, never both, ahead of the usual subtract for a freed frame.

The sender holds the frame table in flip-flops, indexed by the low bits of
the sequence number. Its word path has three parts:

- The choice is made at a frame boundary in the spec's order. The entry to
  send next is looked up a cycle ahead, and a pick uses it only while its
  pointer still matches.
- Stage B holds the chosen word or waits for the replay buffer's read data.
  Stage C holds the word with its CRC-32 data terms.
- A 4-entry output queue (the common FIFO) drives the PHY. A read is issued
  only when its word has a place in the queue, whatever the PHY ready does.

``tx_busy`` counts frames between the pick and the end word leaving the
queue. Received AFCs and NACs are registered first and checked one per cycle
against registered pointers.

Receive
-------

The receiver registers the PHY inputs, decodes each word in the next stage
(type, CRC-16, byte count, charge and the CRC-32 data terms), and then runs
the framing. A frame is written only if its start word carries the expected
number and its charge fits the free space. The charge is reserved at the
first payload write, so the next frame sees it before the commit. The end
word's CRC is compared in a stage of its own, and the sequence sort uses a
difference taken when the end word arrived. A frame cut by a control word or
by the flush gives its reservation back at once.

Delivery keeps one slot per committed frame (address, words, last-word
bytes and packet flags) in a ring of ``Cfg.RxFrames`` slots. A reader walks
the slots ahead of the free pointer and issues one buffer read per cycle into
a 3-beat output buffer, so reads run at full rate without the upper ready in
their path. A slot is freed once its last beat is taken upstream or it is
dropped. The credit limit is the charge freed so far plus the buffer size,
less the charge held when the session started, built with one add per stage.

Delivery ends a packet early in two ways:

- A first frame met by the reader while it is inside a packet sets the same
  pending flag that the flush uses for its cut beat, so the empty beat goes
  into the output buffer behind the packet's last read beat, and the frame
  starts once it is in.
- When ``run`` is low while the upper side holds an open packet, its beats
  in the output buffer and the read in flight, up to its last beat, are
  marked. ``up_rx_valid_o`` is low for a marked beat, and one marked beat
  leaves the head per cycle as if taken, so its frame is freed on the usual
  path. If the last beat was not among them, the reader leaves its frame
  (which is then freed at once), and the frames the packet has left are
  skipped as done rather than dropped, so they are not counted one by one.
  The skip ends after the packet's last frame or at the next first frame.

In both cases the packet leaves the open set before its beats are out. Each
slot keeps a bit that is set when the reader reaches it, and the open flags
of slots already reached are cleared, so a later flush cannot drop a frame
whose beat is still waiting in the output buffer. The beat that a flush keeps
at the head leaves the open set the same way, so a second flush adds no
second cut beat.

Link control
------------

The state register moves Down to Init when a start is wanted and the sender
is idle, Init to Up on the handshake, and Init or Up to Down on a down cause.
An 8-bit phase register steps at every entry to Init, and the phase of the
last peer INIT heard is kept beside it. Both are compared with the fields of
the received word in parallel, one 8-bit compare each, so an INIT or AFC left
over from an earlier phase can neither take the link up nor reach the sender.
A start is wanted when ``CTRL.ENABLE`` rises, on a restart pulse in Down, and
at every change to Down while ``CTRL.AUTO_RESTART`` is set. We never enter
Init in the cycle after ``link_down``, because ``tx_busy`` only shows the
flush from then on.

Each control word has a pending flag that the sender clears by taking the
word. Reasons that arrive while a word is pending merge into it. The
timers are 16-bit down counters loaded with their setting and compared with
one, so a stage holds one decrement and one compare against a constant.

- INIT is pending at the start of Init, when its timer runs out after the
  last INIT was taken, and when the peer is first heard or heard in a new
  phase. Our first INIT of the phase always carries the flag clear.
- A peer INIT counts as heard only after the quiet time. A second 16-bit
  counter is loaded with ``INIT_TIMER`` when the PHY accepts our first INIT of
  the phase, past any INIT of an earlier phase still queued. When it reaches
  one, a listen flag is set three cycles later, which is the receiver's depth
  from its port to ``rx_ctrl``. Only a peer INIT that arrives while the flag
  is set is heard, so the rule holds at the PHY ports.
- NAC is pending on a frame in error while no NAC is outstanding, and again
  when ``NAC_TIMER`` runs out after the last NAC was taken. A commit clears
  the outstanding NAC, its timer and a NAC still pending.
- AFC is pending on going up, on a duplicate, on a flagged INIT in Up, when
  ``AFC_FRAMES`` commits have gathered, when ``AFC_TIMER`` has run out from
  the oldest unreported commit or credit rise, and when ``AFC_REFRESH`` has
  run out since the last AFC. No AFC reason counts outside Up.

A commit or credit rise in the cycle an AFC is taken stays unreported,
because its new values may not be in that word yet. At worst this sends one
extra AFC.

Registers
---------

Reads and writes run independently, one of each at a time. An address is
registered when it is taken and decoded in the next cycle, and the response
comes from a register, so no path runs from a request to a response. A write
merges its strobed bytes into the current value and then applies the field
limits (``MAX_PAYLOAD`` rounded down to a multiple of 8 and held within 8 to
256, ``AFC_FRAMES`` held within 1 to 16, a timer or ``REPLAY_LIMIT`` of 0
stored as 1). The stored value is what reads back.

Events are registered before they reach the counters and the causes, so a
counter stage holds only its 32-bit add. Counters and causes therefore lag
their events by two cycles, and ``irq_o`` by three.

Timing
------

Every unit is built for 600 MHz on ASAP7, with at most one 16- or 32-bit add or
compare per stage:

- The sender keeps the credit left in a register and compares it with the
  head frame's charge. The CRC-32 data terms of a word are formed a stage
  ahead, so the feedback holds only the state terms.
- The receiver registers the PHY inputs first and compares the end word's
  CRC in a stage of its own.
- Sequence window checks are 8-bit compares against registered bounds.
- The control unit's timers compare with a constant, and its word contents
  come straight from the receiver's expected number and delivery's limit,
  which the sender samples when it loads the word.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Array
     - Size at the default configuration
     - Ports
   * - Replay buffer
     - 512 x 64 bits (``Cfg.BufWords``)
     - one write (framer), one read (sender)
   * - Receive buffer
     - 512 x 64 bits (``Cfg.BufWords``)
     - one write (receiver), one read (delivery)
   * - Frame table
     - 64 entries (``Cfg.TableDepth``), flip-flops
     - sender only
   * - Receive frame FIFO
     - 64 entries (``Cfg.RxFrames``), flip-flops
     - delivery only

Both buffers use the common 1R1W RAM wrapper, which tiles them from register
file macros because they are above 4096 bits. Read data arrives one cycle
after the request.
