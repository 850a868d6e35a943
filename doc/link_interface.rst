Link-layer engine: interface specification
==========================================

``mo_link`` sits between the transport and a PHY adapter. It carries the
transport's UPIU packets over a lossy PHY exactly once and in order. Each
packet is cut into sequence-numbered frames, each frame is kept in a replay
buffer until the peer acknowledges it, and the peer's cumulative credit limits
what is sent. On the receive side every frame is checked, good in-order frames
are passed up as the original packets, and acknowledgments and credit are
returned. Two ``mo_link`` instances facing each other over a channel that
drops, corrupts or delays words (but keeps their order) deliver every packet
once and in order while the link stays up.

The frame format, control words and handshake are our own. No link-layer
standard is followed or claimed.

The block is usable alone. It needs the common parts of the repository (FIFO,
RAM wrappers, skid buffer) and its own package ``mo_link_pkg``, and nothing of
the transport engine.

Clock and reset
---------------

Everything runs on ``clk_i`` (600 MHz target on ASAP7). ``rst_ni`` is an
asynchronous active-low reset of the whole block, released synchronously by
the integrator. While it is low no port accepts or offers a transfer: the
upper transmit ready, upper receive valid, PHY transmit valid, every AXI4-Lite
ready and valid and ``irq_o`` are low. Words on the PHY receive port during
reset are lost. The first cycle after reset is a normal cycle in which the
register port may be used. Reset returns every register to its reset value and
the link to Down. There is no other reset domain.

A reset of one end alone is seen by the other end as a restart of its peer
(see Link states). Packets in flight at that moment are lost on both sides and
counted. A reset of the block ends both upper streams where they stand, with
no cut beat, so the upper side must treat the block's reset as the end of any
packet in progress on either stream.

The block and its upper side can be reset apart, and each tells the other
through a run signal. ``up_run_o`` is a register that the block's reset
clears and every clock edge after reset sets, so it is low in reset and high
from the first cycle after it. The upper side drives ``up_run_i`` the same
way from its own reset, and an upper side without one ties it high. Like the
block, the upper side must offer and take no beat in reset and in the first
cycle after it, so the block registers ``up_run_i`` and acts on it one cycle
late. In every cycle after a cycle with ``up_run_i`` low:

- ``up_tx_ready_o`` and ``up_rx_valid_o`` are low, and a beat on offer is
  withdrawn without waiting for ready;
- an upper transmit packet in progress is ended (see Transmit);
- an upper receive packet in progress is ended (see Delivery).

A packet is in progress on a stream from the cycle one of its beats is taken
until its last beat is taken. Neither run signal changes the link state, so
the link stays Up through a reset of the upper side alone.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``axil_req_i``, ``axil_rsp_o``
     - in, out
     - struct
     - AXI4-Lite subordinate, 32-bit data, for the register map
   * - ``irq_o``
     - out
     - 1
     - level interrupt, any enabled cause set
   * - ``up_tx_data_i``, ``up_tx_keep_i``, ``up_tx_last_i``,
       ``up_tx_valid_i``, ``up_tx_ready_o``
     - in
     - 64 + 8 + 1
     - upper transmit stream, packets from the transport
   * - ``up_rx_data_o``, ``up_rx_keep_o``, ``up_rx_last_o``,
       ``up_rx_valid_o``, ``up_rx_ready_i``
     - out
     - 64 + 8 + 1
     - upper receive stream, packets to the transport
   * - ``up_run_o``
     - out
     - 1
     - block out of reset, to the upper side's run input
   * - ``up_run_i``
     - in
     - 1
     - upper side out of reset, from its run output (tied high without one)
   * - ``phy_tx_data_o``, ``phy_tx_ctrl_o``, ``phy_tx_valid_o``,
       ``phy_tx_ready_i``
     - out
     - 64 + 1
     - PHY transmit, one word per handshake
   * - ``phy_rx_data_i``, ``phy_rx_ctrl_i``, ``phy_rx_err_i``,
       ``phy_rx_valid_i``
     - in
     - 64 + 1 + 1
     - PHY receive, one word per cycle with ``valid`` high, no ready

The AXI4-Lite request and response are structs passed as type parameters.
Their default types (``mo_link_pkg::axil_req_t`` and ``axil_rsp_t``) carry the
usual AXI4-Lite channel signals with a 12-bit address.

Upper streams
~~~~~~~~~~~~~

Both upper streams carry one packet per ``last`` with valid-ready handshakes,
as the transport's link streams do. Byte 0 of a packet is in ``data[7:0]`` of
its first beat. ``keep`` is all ones on every beat but the last. On the last
beat it is a mask of the low bytes, from ``0x01`` to ``0xFF``, and the packet's
length is 8 times the number of earlier beats plus the number of bytes in the
mask (the position of its highest set bit plus one). ``keep`` is ignored on
beats other than the last, and a last beat with ``keep`` zero is carried as
eight bytes. Packets may be from 1 byte to any length, 32 KiB in the tests.
The transmitter of a stream holds its data stable while valid is high and
ready is low, and may drop valid between beats.

The upper receive stream delivers the packets that the peer's upper transmit
stream took, byte for byte, with ``keep`` as above. A packet that the link
going down cuts short is ended by one extra beat with ``data`` and ``keep``
zero and ``last`` set, after any beat already offered (see Link down). The
transport treats a packet whose ``last`` comes before its header's length as
cut short.

PHY ports
~~~~~~~~~

Every PHY word is 64 bits with a control flag (``ctrl``). The PHY sends its own
idle while ``phy_tx_valid_o`` is low, and may hold ``phy_tx_ready_i`` low for
any time. Once ``phy_tx_valid_o`` is high it stays high, with
``phy_tx_data_o`` and ``phy_tx_ctrl_o`` held, until ready takes the word. On the receive side the block takes every word with
``phy_rx_valid_i`` high. ``phy_rx_err_i`` marks a word that the PHY received
with a symbol error, and it is only looked at with valid.

Frames and control words
------------------------

Word formats
~~~~~~~~~~~~

A control word has ``ctrl`` set and carries its type in bits 63:56. Reserved
bits are sent as zero and ignored on receipt.

.. list-table::
   :header-rows: 1

   * - Word
     - Type
     - Fields
   * - Start
     - ``0x07``
     - 55:48 sequence number, 47:40 byte count less one (1 to 256 bytes),
       39 first frame of a packet, 38 last frame of a packet
   * - End
     - ``0x38``
     - 31:0 CRC-32 of the frame
   * - AFC
     - ``0xC1``
     - 55:48 acknowledged sequence number, 47:32 credit limit, 23:16 peer
       phase echoed, 15:0 CRC-16
   * - NAC
     - ``0xE6``
     - 55:48 expected sequence number, 15:0 CRC-16
   * - INIT
     - ``0x9A``
     - 55:40 receive buffer size in words, 39 heard flag, 31:24 own phase,
       23:16 peer phase echoed (zero without the heard flag), 15:0 CRC-16

Any two type codes differ in at least three bits. Any other type is unknown.

A payload word has ``ctrl`` clear and holds eight packet bytes, byte 0 of the
word in bits 7:0. The last word of a frame whose byte count is not a multiple
of 8 is padded with zero bytes. Padding is ignored on receipt, apart from the
CRC.

CRCs
~~~~

Both CRCs are computed without bit reflection and without a final inversion,
taking each word from bit 63 down to bit 0.

- CRC-32 uses the generator 0x04C11DB7 and starts at 0xFFFFFFFF. It runs over
  the start word (all 64 bits) and then every payload word of the frame, and
  the end word carries the result.
- CRC-16 uses the generator 0x1021 and starts at 0xFFFF. It runs over bits
  63:16 of the control word, and bits 15:0 carry the result.

Data frames
~~~~~~~~~~~

A data frame is a start word, 1 to 32 payload words and an end word, sent
back to back with no other word between them. The number of payload words is
the byte count rounded up to whole words. A packet is cut into frames of
``MAX_PAYLOAD`` bytes, and its last frame holds the rest, so only the last
frame of a packet can be shorter. A one-frame packet has both the first and
the last flag.

Frames are numbered from 0 in each session, modulo 256. Each new frame takes
the next number. A replayed frame keeps its number and contents.

Credit
~~~~~~

Credit counts in words of the receive buffer, modulo 2^16. A frame costs the
larger of its payload words and 8 (the charge). The minimum charge keeps the
number of frames held in a 512-word buffer at 64.

The receiver advertises a cumulative credit limit. It is set at the start of
each session to the free space of its receive buffer, and it rises by the
charge of every frame that leaves the buffer (delivered or discarded).
Frames discarded at a link down hold their space until delivery passes them.
With the buffer empty at the start of the session this is the words delivered so
far plus the buffer size. The limit never falls within a session.

The sender keeps the cumulative charge of frames sent for the first time in
the session. A new frame is sent only while its charge fits in the credit
left, the limit less the charge so far, modulo 2^16. A replayed frame is not
charged again. A lost AFC loses no credit, because a later one carries the
same limit or a higher one.

Transmit
--------

Packets from the upper transmit stream are stored whole, frame by frame, in
the replay buffer (512 words) before they are sent. A frame is closed when it
reaches ``MAX_PAYLOAD`` bytes or the packet ends, and it is then numbered and
entered in the frame table (64 frames). ``up_tx_ready_o`` is low while the
replay buffer has no room for a word or the frame table has no room for a
frame, at the first beat of a packet while the link is not Up, and while the
upper side is in reset (see Clock and reset). The frame table holds frames
not yet sent and frames sent and not yet acknowledged.

When the upper side is reset inside a packet, the packet is ended where it
stands:

- its frames already closed are numbered and sent as usual;
- the words of its open frame are taken back from the replay buffer and never
  sent;
- the packet is counted once in TX_DISCARDS with the DISCARD cause, also when
  its open frame holds no word yet;
- the next beat taken starts a packet.

The peer therefore receives the first frames of the packet without its last
frame, and ends the packet with a cut beat when the next first frame arrives
(see Delivery). A packet that is being taken to its last beat after link down
(see Link down) is not taken further and is not counted again.

Word choice
~~~~~~~~~~~

The sender owns the PHY transmit port. A frame, once the sender has taken its
start word for sending, is sent to its end word with no other word between.
The sender takes words up to four ahead of the port, so while the PHY holds
ready low this can be the frame on the port and the one behind it. FRAMES_SENT
and FRAMES_REPLAYED count a frame when the sender takes its start word. At every frame
boundary the sender picks, in this order:

1. a pending INIT or NAC (they never wait together, because INIT is sent only
   in Init and NAC only in Up);
2. a pending AFC;
3. the next frame of a running replay;
4. the next new frame, while the link is Up, an AFC of the session has been
   received, and the frame's charge fits the credit left.

Every control word carries the values (the acknowledged number, credit
limit, expected number and heard flag) of the cycle in which the sender takes
it for sending. It then waits at most behind the words already taken, of
which there are at most four, while the PHY holds ready low.

Acknowledgment and window
~~~~~~~~~~~~~~~~~~~~~~~~~

The oldest unacknowledged frame and the newest frame sent bound the window.
At most 64 frames are unacknowledged, which is below half the number space,
so the receiver can tell a duplicate from a new frame.

An AFC with number ``a`` acknowledges every frame up to ``a``. It is accepted
when ``a`` lies from the oldest unacknowledged frame less one to the newest
frame sent, and it then frees the frames up to ``a`` and their replay buffer
space. A NAC with number ``n`` is accepted when ``n`` lies from the oldest
unacknowledged frame to the next new frame. A NAC does not acknowledge. A NAC
naming the next new frame asks for nothing and is only counted.

An AFC carries a credit limit. The first AFC of a session sets the limit. A
later limit ``L'`` with ``(L' - L) mod 2^16`` at or above 2^15 has moved back,
which is a protocol error.

Replay
~~~~~~

- A NAC naming frame ``n`` replays from ``n`` to the newest frame sent.
- When the replay timer runs out, the sender replays from the oldest
  unacknowledged frame, also while a replay runs. The timer starts when a
  frame becomes unacknowledged with none before it, runs while any frame is
  unacknowledged, and starts again at every AFC that frees a frame and at
  every replay start.
- A NAC that arrives during a replay starts the replay again from its own
  number once the current frame ends. A NAC naming the frame that the running
  replay started from is ignored.
- A replay skips frames that an AFC freed while it ran.
- New frames wait until the replay has sent the newest frame.
- The first word of a replay is offered within 48 cycles of the NAC's last
  cycle on the PHY receive port, including the end of a 256-byte frame in
  progress, while the PHY keeps ready high.

A replay is a replay without progress when no AFC has freed a frame since the
previous replay started. When a replay is due and ``REPLAY_LIMIT`` replays
have started without progress, no replay starts and the link goes down
(cause replay limit). With ``REPLAY_LIMIT`` at 1, one replay is allowed and
a second one without progress takes the link down.

Receive
-------

The parser takes every PHY word. Words between frames must be control words.

Frame checks
~~~~~~~~~~~~

Only a frame whose start word carries the expected number and whose charge
fits in the free space of the receive buffer is written, at the buffer's write
pointer. The end word then decides. A frame is in error when any of these
holds:

- its CRC-32 is wrong;
- any of its words has the symbol error flag (its start word included, which
  makes it a CRC error);
- a control word other than its end word arrives inside it, which ends the
  frame there (a start word then opens the next frame, another control word
  is then taken as a word between frames, and the payload and end words that
  follow are one stray run);
- the number of payload words is not the byte count rounded up to words;
- it carries the expected number, passes the other checks and does not fit
  (no room).

A frame in error is not written, or is rewound if it was being written. A run
of payload or end words between frames is also a frame in error, counted once
per run, and the run ends at the next word that is not a payload or end word.

A frame without error is then sorted by its number ``s`` against the expected
number ``e``:

- ``s = e``: the frame is committed. Its words and packet flags become visible
  to delivery, ``e`` advances by one, and an outstanding NAC is cleared.
- ``s`` from ``e - 64`` to ``e - 1``: a duplicate, dropped, counted and
  answered with an AFC.
- any other ``s``: a sequence error, handled as a frame in error.

When a frame is in error (or a sequence error) and no NAC is outstanding, one
NAC naming ``e`` is sent and the NAC becomes outstanding. A commit before that
NAC has left drops it. Later errors send no
further NAC until ``e`` arrives. While a NAC is outstanding it is sent again
whenever ``NAC_TIMER`` cycles pass since it was last sent. This goes on until
frame ``e`` arrives, also on an idle link where the peer has nothing to
send (a NAC naming its next new frame asks it for nothing).

Control word checks
~~~~~~~~~~~~~~~~~~~

A control word between frames with a wrong CRC-16, an unknown type or the
symbol error flag is dropped and counted, and no NAC is sent. A good AFC, NAC
or INIT is counted and acted on as described under Transmit and Link states.
In Down every received word is dropped (frames in Down are counted as
discarded). In Init, data frames are dropped and counted as discarded, AFCs
count toward bring-up once the peer has been heard, and NACs are ignored. Good
AFC and NAC words received in Init and Up are counted in AFCS_RECEIVED and
NACS_RECEIVED whether or not they are acted on. Bad control words in Init are
counted as in Up. Whether bad control words in Down are counted is free.
Stray runs in Down and Init are dropped and not counted.

Delivery
~~~~~~~~

Committed words are read in order and sent on the upper receive stream, with
``last`` and ``keep`` taken from the frame flags and byte counts. Delivery
starts on the first committed frame of a packet and does not wait for the
rest of it. A frame that would start a packet without the first-frame flag is
dropped and counted as discarded, so the tail of a cut packet never reaches
the upper side as a packet of its own.

A committed frame with the first flag that reaches delivery while a packet is
open there (its last frame never came, because the peer's upper side was
reset) first ends the open packet. One extra beat with ``data`` and ``keep``
zero and ``last`` set is sent after every beat of the packet's committed
frames, the packet is counted once in RX_DISCARDS with the DISCARD cause, and
the frame then starts its own packet.

When the upper side is reset inside a packet, the packet is ended and counted
once in RX_DISCARDS with the DISCARD cause. The beat on offer is withdrawn
(see Clock and reset). The rest of the packet is dropped without being
offered, through the end of its last frame or up to the next frame with the
first flag, whichever comes first, and no cut beat is sent for it. Its
frames dropped this way are not counted one by one. A packet of which no beat
had been taken is kept and offered whole. When a reset of the upper side
ends a packet that a first frame or the link going down has already cut,
both are counted as they would be alone.

Acknowledgment and credit return
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An AFC carries the last number accepted in order (``e - 1``) and the current
credit limit. It is sent:

- when ``AFC_FRAMES`` frames have been committed since the last AFC;
- when ``AFC_TIMER`` cycles have passed since the oldest commit or rise of
  the limit that no AFC has reported yet;
- after a duplicate;
- when ``AFC_REFRESH`` cycles have passed in Up since the last AFC;
- on going up, and for every INIT with the heard flag received in Up.

Several reasons at once give one AFC. The refresh is needed because an AFC
that raises the credit can be lost while the peer has nothing
unacknowledged, and a peer without credit would otherwise wait for ever.

Timer bounds
~~~~~~~~~~~~

``NAC_TIMER`` and ``REPLAY_TIMER`` must both be at least twice the channel's
one-way latency plus 128 cycles (256 with a 64-cycle channel). Below that a
second NAC can reach the sender while the replay of its frame is still on its
way back, and the replay limit counts replays that were not needed. With a
64-cycle channel, ``AFC_FRAMES`` above about 10 fills the replay buffer
before the acknowledgment returns unless ``AFC_TIMER`` is short.

``INIT_TIMER`` must be at least twice the channel's one-way latency plus 40
cycles (168 with a 64-cycle channel). The latency runs from a word's
acceptance at one end's PHY transmit port to its cycle at the other end's PHY
receive port, and it includes any time the PHY holds ready low. The peer
passes an INIT from its PHY receive port to its link control in 3 cycles, and
its sender then needs at most 36 cycles to hand the PHY the end word of a
256-byte frame taken in that cycle, so every word that the peer sent before it
took in the block's first INIT arrives within twice the latency plus 39
cycles of that INIT's acceptance, inside the quiet time.

Link states
-----------

The link is in one of three states: Down (0), Init (1) and Up (2).

Bring-up
~~~~~~~~

- Down to Init: when ``CTRL.ENABLE`` is set from clear, when ``CTRL.RESTART``
  is written with ``CTRL.ENABLE`` set, or by itself after going down when
  ``CTRL.AUTO_RESTART`` is set. Init starts once every frame whose start word
  the sender had taken (see Word choice) has been sent.
- Every entry to Init steps the block's 8-bit phase number by one (modulo
  256). It is 0 after reset, so the first Init phase after reset is phase 1.
- In Init the block sends INIT at once, again ``INIT_TIMER`` cycles after the
  sender took the last one, and at once when it first hears the peer or hears
  a new peer phase. INIT
  carries the receive buffer size, the block's phase, the heard flag and,
  with the flag, the peer phase it heard. The first INIT of every Init phase
  has the flag clear.
- The quiet time of an Init phase starts in the cycle in which the PHY
  transmit port accepts the phase's first INIT and lasts ``INIT_TIMER``
  cycles. The peer counts as heard on the first INIT from it that reaches the
  PHY receive port after the quiet time, so ``INIT_TIMER`` or more cycles
  after that acceptance. Its phase is kept as the peer phase. A later INIT in
  Init with another phase replaces the kept one.
- INIT and AFC words that arrive before the quiet time ends are counted and
  recorded as usual (``AFCS_RECEIVED``, ``PEER``), but they neither make the
  peer heard nor take the link up.
- Init to Up: once the peer has been heard, an INIT with the heard flag that
  echoes the block's own phase, or a good AFC that echoes it, takes the link
  up (the INIT that makes the peer heard, or one that replaces the kept peer
  phase, can do so too, and no INIT is then sent for it). The block sends an
  AFC as it goes up. An AFC that takes the link up is also the first AFC of
  the session.
- An INIT or AFC that the peer sent before it heard the block's current INIT
  echoes an older phase, or none, so words left in the channel from an earlier
  phase can neither bring an end up nor be taken as the peer's answer. After
  a reset of both ends the phases start again at 1, and a word from before
  the reset can echo the current phase. Such a word was sent before the peer
  took in the block's first INIT of the phase, so with ``INIT_TIMER`` within
  its bound (see Timer bounds) it arrives during the quiet time.
- Both ends start each session at sequence number 0, with an empty frame
  table, an empty replay buffer and the receive credit limit at the free space
  of the receive buffer.
- In Up the block sends no INIT. Every INIT with the heard flag, the kept
  peer phase and an echo of the block's phase is answered with an AFC, so a
  peer that lost the last INIT comes up within a round trip. A flagged INIT
  with the kept phase and another echo is ignored. An AFC that does not echo
  the block's phase is counted and ignored before any window or credit check,
  so it is never a protocol error. No data frame is sent
  until an AFC of the session has been received.

Link down
~~~~~~~~~

The link goes from Init or Up to Down:

- on an INIT received in Up without the heard flag, or with a phase other than
  the kept peer phase (the peer restarted);
- when a replay is due at the replay limit;
- on a protocol error: in Up, an AFC or NAC naming a frame outside the
  window, or a credit limit that moves back;
- when software clears ``CTRL.ENABLE``.

On going down:

- the frame table and the replay buffer are emptied, and their frames counted
  as discarded (a frame closed and still waiting to enter the table counts
  as one of them). Frames whose start word the sender had taken are still
  sent to their end word, and no other frame starts;
- a packet partly taken from the upper transmit stream is taken to its last
  beat and discarded (counted as one discarded frame), and ready stays low
  for new packets until the link is Up;
- a frame being received is dropped and counted;
- committed frames of a packet whose last frame was never committed are
  discarded and counted, and whole committed packets are still delivered,
  also one whose delivery has begun;
- a packet partly sent on the upper receive stream whose last frame was never
  committed is ended at once by one extra beat with ``data`` and ``keep`` zero
  and ``last`` set, sent after the beat offered at that moment if there is one.
  A packet that delivery has already ended because a first frame arrived (see
  Delivery) still gets the beats it has read and its own cut beat, and its
  frames are not counted;
- AFC and NAC words not yet taken for sending are dropped, and every timer
  stops. Words already taken are sent after the frame in progress.

A frame that ends because the link goes down is counted in RX_DISCARDS only.

Every state change sets an interrupt cause, and the cause of the last change
to Down is kept in ``STATUS.DOWN_CAUSE``.

Register map
------------

Registers are 32 bits wide at byte offsets from 0x000. The AXI4-Lite port
takes one read and one write at a time, and the two run independently. Byte
strobes are honoured. Every access gets an OKAY response. Unmapped addresses
read as 0 and ignore writes. The configuration registers (0x00C to 0x028)
ignore writes while ``CTRL.ENABLE`` is set. A write with some byte strobes
clear is merged with the register's value, bits outside a register's field
are ignored, and the range of the field is then applied. Counters, ``INT_CAUSE`` and the status registers follow the port
cycle that causes their event (for a received word, its cycle on the PHY
receive port) within 8 cycles, and ``irq_o`` follows ``INT_CAUSE`` and
``INT_ENABLE`` within one more cycle.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - 0x000
     - ID
     - RO
     - 0x4D4F4C4B
     - 0x4D4F4C4B
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - 0x00010000
   * - 0x008
     - CTRL
     - RW
     - 0 ENABLE, 1 AUTO_RESTART, 2 RESTART (write 1, reads 0)
     - 0
   * - 0x00C
     - MAX_PAYLOAD
     - RW
     - 8:0 bytes per frame, 8 to 256, rounded down to a multiple of 8 and
       held within the range on write
     - 256
   * - 0x010
     - AFC_FRAMES
     - RW
     - 4:0 frames per AFC, 1 to 16, held within the range on write
     - 4
   * - 0x014
     - AFC_TIMER
     - RW
     - 15:0 cycles, 0 written as 1
     - 64
   * - 0x018
     - AFC_REFRESH
     - RW
     - 15:0 cycles, 0 written as 1
     - 2048
   * - 0x01C
     - NAC_TIMER
     - RW
     - 15:0 cycles, 0 written as 1
     - 512
   * - 0x020
     - REPLAY_TIMER
     - RW
     - 15:0 cycles, 0 written as 1
     - 1024
   * - 0x024
     - INIT_TIMER
     - RW
     - 15:0 cycles between INITs and of the quiet time, 0 written as 1
     - 1024
   * - 0x028
     - REPLAY_LIMIT
     - RW
     - 3:0 replays without progress, 1 to 15, 0 written as 1
     - 4
   * - 0x030
     - STATUS
     - RO
     - 1:0 STATE (0 Down, 1 Init, 2 Up), 6:4 DOWN_CAUSE (0 none, 1 disabled,
       2 peer restart, 3 replay limit, 4 protocol error), 15:8 frames
       unacknowledged (0 to 64), 23:16 frames held for replay, pushed and not
       acknowledged (0 to 64),
       27:24 replays started since the last AFC that freed a frame
     - 0
   * - 0x034
     - CREDIT
     - RO
     - 15:0 peer credit left (0 in each session until its first AFC), 31:16
       credit limit advertised (0 until the first session). Both hold their
       last values in Down.
     - 0
   * - 0x038
     - SEQ
     - RO
     - 7:0 next new frame, 15:8 oldest unacknowledged frame, 23:16 expected
       receive number
     - 0
   * - 0x03C
     - PEER
     - RO
     - 15:0 receive buffer size from the last INIT received
     - 0
   * - 0x040
     - INT_CAUSE
     - W1C
     - causes, below
     - 0
   * - 0x044
     - INT_ENABLE
     - RW
     - one bit per cause
     - 0
   * - 0x080 to 0x0BC
     - counters
     - RO
     - 16 counters, below
     - 0

Interrupt causes
~~~~~~~~~~~~~~~~

``irq_o`` is high while any cause is set with its enable bit. A cause is
cleared by writing 1 to it, and an event in the same cycle as the write
leaves it set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - INIT
     - the link enters Init
   * - 1
     - UP
     - the link enters Up
   * - 2
     - DOWN
     - the link enters Down from Init or Up
   * - 3
     - RX_ERROR
     - a frame in error, a sequence error or a stray run is received
   * - 4
     - CTRL_ERROR
     - a bad control word is dropped
   * - 5
     - REPLAY
     - a replay starts
   * - 6
     - PROTOCOL
     - a protocol error is seen
   * - 7
     - DISCARD
     - a frame or packet is discarded at either side

Counters
~~~~~~~~

Each counter is 32 bits, counts up by one per event, wraps, and is cleared
only by reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x080
     - FRAMES_SENT
     - new frames sent (first sending only)
   * - 0x084
     - FRAMES_REPLAYED
     - frames sent again by a replay
   * - 0x088
     - REPLAYS
     - replays started
   * - 0x08C
     - FRAMES_RECEIVED
     - frames committed
   * - 0x090
     - CRC_ERRORS
     - frames with a wrong CRC-32 or a symbol error
   * - 0x094
     - FRAME_ERRORS
     - other frames in error (control word inside a frame, wrong length, no
       room) and stray runs
   * - 0x098
     - SEQ_ERRORS
     - good frames with an unexpected number that are not duplicates
   * - 0x09C
     - DUPLICATES
     - duplicate frames
   * - 0x0A0
     - CTRL_ERRORS
     - bad control words between frames
   * - 0x0A4
     - NACS_SENT
     - NAC words sent
   * - 0x0A8
     - NACS_RECEIVED
     - good NAC words received
   * - 0x0AC
     - AFCS_SENT
     - AFC words sent
   * - 0x0B0
     - AFCS_RECEIVED
     - good AFC words received
   * - 0x0B4
     - PROTOCOL_ERRORS
     - protocol errors
   * - 0x0B8
     - TX_DISCARDS
     - frames emptied from the frame table at link down, packets partly
       taken from the upper transmit stream and discarded, and packets ended
       by a reset of the upper side
   * - 0x0BC
     - RX_DISCARDS
     - frames dropped at link down, frames dropped for a missing first flag,
       data frames received outside Up, and packets ended by a first frame or
       by a reset of the upper side

A frame in error is counted once, under CRC_ERRORS if its CRC is wrong or it
has a symbol error, and under FRAME_ERRORS otherwise.

Where requests meet
-------------------

- PHY transmit: the word order at frame boundaries is fixed above. A control
  word becomes pending while a frame is being sent and waits for its end.
- An AFC that frees frames while a replay runs: the frame being sent (or
  already chosen to be sent next) is finished, and the replay goes on from the oldest frame still unacknowledged
  if that is later.
- A NAC and the replay timer in the same cycle give one replay, from the
  NAC's number.
- The replay buffer and the receive buffer each take one write and one read
  per cycle, with no interaction.
- Several AFC reasons in one cycle, or while an AFC waits, give one AFC.
- ``CTRL.RESTART`` written while the link is in Init or Up is ignored.
  ``CTRL.ENABLE`` cleared together with ``RESTART`` set leaves the link Down.
- An interrupt cause written with 1 in the cycle it is set stays set.
- Whether a frame committed in the cycle the link goes down counts as
  committed before the flush is free. Either way it is delivered only if its
  packet is whole.
- Whether the frame being delivered when the link goes down is counted in
  RX_DISCARDS is free.

Configuration
-------------

``mo_link_cfg_t`` sets the sizes. The defaults are a 512-word replay buffer,
a 512-word receive buffer and a 64-frame table. The buffers may hold any
multiple of 64 words from 64 to 4,096, the frame table 4 to 64 frames, and
the receive frame FIFO must hold at least the buffer size over 8 frames. The replay and receive buffers
are tiled from register file macros with one read and one write port, behind
the common RAM wrapper.
