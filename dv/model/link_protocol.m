-- SIZES AND RULE SWITCHES
-- Each FIX constant selects the rule the link follows. The counterexample
-- runs clear one of them and expect the verifier to fail.
const
  SeqSpace: 8;          -- frame numbers modulo this
  Window: 3;            -- frame table depth and duplicate range
  BufferFrames: 2;      -- receive buffer, in frames of one charge each
  CreditSpace: 16;      -- credit limit modulo this, over twice its rise
  NumPackets: 2;        -- packets each end takes from its upper side
  PacketFrames: 2;      -- longest packet
  ChannelDepth: 2;      -- words in flight per direction
  ReplayLimit: 1;
  ResetBudget: 1;       -- resets of either end in one run
  Senders: 1;           -- ends 0 to Senders-1 take packets
  PhaseSpace: 2;        -- Init phase numbers modulo this

  -- The bring-up run leaves the AFC refresh out and checks only that both
  -- ends come up.
  REFRESH: true;
  CHECK_DRAIN: true;    -- every taken packet is delivered or discarded

  FIX_HEARD_AFTER_INIT: true;  -- only a peer INIT after our first one counts
  FIX_QUIET_TIME: true;        -- and only once the quiet time after it ends
  FIX_PHASE_ECHO: true;        -- INIT and AFC echo the peer's Init phase
  FIX_AFC_ON_UP: true;         -- AFC on going up and for a flagged INIT in Up
  FIX_WAIT_FOR_AFC: true;      -- no data frame before an AFC of the session
  FIX_DOWN_ON_INIT: true;      -- INIT without heard in Up takes the link down
  FIX_DUPLICATE_AFC: true;     -- a duplicate is answered with an AFC
  FIX_NAC_ONCE: true;          -- one NAC per error episode
  FIX_NAC_RESEND: true;        -- outstanding NAC is sent again on its timer
  FIX_RX_FLUSH: true;          -- down discards frames of unfinished packets
  FIX_FIRST_FLAG: true;        -- tail frame without first flag is dropped
  FIX_AFC_RANGE: true;         -- AFC range starts at oldest less one
  FIX_NAC_RANGE: true;         -- NAC range ends at the next new frame
  FIX_CREDIT_CHECK: true;      -- new frames only within the credit left

type
  Side: 0..1;
  Seq: 0..SeqSpace-1;
  Credit: 0..CreditSpace-1;
  PacketId: 0..NumPackets-1;
  PacketCount: 0..NumPackets;
  Slot: 0..Window-1;
  SlotCount: 0..Window;
  BufferIdx: 0..BufferFrames-1;
  BufferCount: 0..BufferFrames;
  ChannelIdx: 0..ChannelDepth-1;
  ChannelCount: 0..ChannelDepth;
  Replays: 0..ReplayLimit;
  Phase: 0..PhaseSpace-1;

  LinkState: enum { Down, Init, Up };
  WordKind: enum { WordFrame, WordBadFrame, WordAfc, WordNac, WordInit };

  Frame: record
    packet: PacketId;   -- ghost
    first: boolean;
    last: boolean;
  end;

  Word: record
    kind: WordKind;
    seq: Seq;           -- frame, acknowledged or expected number
    frame: Frame;
    limit: Credit;
    heard: boolean;
    phase: Phase;       -- INIT, sender's phase
    echo: Phase;        -- INIT and AFC, phase of the peer heard
    opens: boolean;     -- ghost, first INIT of the sender's current phase
    stale: boolean;     -- ghost, sent before that INIT of the receiver passed
  end;

  Channel: record
    count: ChannelCount;
    word: array[ChannelIdx] of Word;
  end;

  LinkEnd: record
    state: LinkState;

    -- bring-up
    init_sent: boolean;
    quiet: boolean;       -- quiet time running
    opened: boolean;      -- ghost, our first INIT of the phase has passed
    heard: boolean;
    init_pending: boolean;
    phase: Phase;
    peer_phase: Phase;

    -- transmit
    oldest: Seq;
    table_count: SlotCount;
    sent_count: SlotCount;
    table: array[Slot] of Frame;
    taking: boolean;      -- second frame of a packet still to come
    taking_packet: PacketId;
    afc_seen: boolean;
    peer_limit: Credit;
    charged: Credit;
    replaying: boolean;
    replay_from: Seq;
    replay_next: Seq;
    no_progress: Replays;

    -- receive
    expected: Seq;
    nac_outstanding: boolean;
    nac_pending: boolean;
    afc_pending: boolean;
    unreported: boolean;  -- commit or limit rise not yet in an AFC
    limit: Credit;
    rx_count: BufferCount;
    rx: array[BufferIdx] of Frame;

    -- upper receive side
    upper_open: boolean;
    upper_packet: PacketId;
  end;

var
  ends: array[Side] of LinkEnd;
  channel: array[Side] of Channel;  -- indexed by the receiving end
  taken: array[Side] of PacketCount;
  delivered: array[Side] of array[PacketId] of boolean;  -- by receiving end
  may_lose: array[Side] of array[PacketId] of boolean;   -- discarded by a down
  resets_left: 0..ResetBudget;
  finished: boolean;

-- ARITHMETIC
function SeqAdd(s: Seq; n: 0..SeqSpace): Seq;
begin
  return (s + n) % SeqSpace;
end;

function SeqDiff(a: Seq; b: Seq): Seq;
begin
  return (a + SeqSpace - b) % SeqSpace;
end;

function CreditDiff(a: Credit; b: Credit): Credit;
begin
  return (a + CreditSpace - b) % CreditSpace;
end;

function Peer(e: Side): Side;
begin
  return 1 - e;
end;

function NextNew(e: Side): Seq;
begin
  return SeqAdd(ends[e].oldest, ends[e].sent_count);
end;

-- CHANNEL
procedure Push(dest: Side; w: Word);
begin
  assert channel[dest].count < ChannelDepth "channel overflow";
  channel[dest].word[channel[dest].count] := w;
  channel[dest].count := channel[dest].count + 1;
end;

procedure Pop(dest: Side);
begin
  for i: ChannelIdx do
    if i + 1 < channel[dest].count then
      channel[dest].word[i] := channel[dest].word[i + 1];
    endif;
  endfor;
  channel[dest].count := channel[dest].count - 1;
  undefine channel[dest].word[channel[dest].count];
end;

-- QUIET TIME
-- Two ghost flags stand for time. A word is stale when its receiver is in
-- its quiet time and the word was sent before the receiver's first INIT of
-- the phase left the channel (arrived, lost or dropped). The quiet time ends
-- only once no stale word is left in the channel towards the end, which an
-- INIT_TIMER within its bound gives the RTL.
procedure ClearQuiet(e: Side);
begin
  ends[e].quiet := false;
  ends[e].opened := false;
  for i: ChannelIdx do
    if i < channel[e].count then
      channel[e].word[i].stale := false;
    endif;
    if i < channel[Peer(e)].count then
      channel[Peer(e)].word[i].opens := false;
    endif;
  endfor;
end;

function NoStaleWord(e: Side): boolean;
begin
  return forall i: ChannelIdx do
    i >= channel[e].count | !channel[e].word[i].stale
  endforall;
end;

procedure TakeHead(dest: Side);
begin
  if channel[dest].word[0].opens then
    ends[Peer(dest)].opened := true;
  endif;
  Pop(dest);
end;

-- DELIVERY CHECKS
procedure PacketDone(e: Side; p: PacketId);
begin
  assert !delivered[e][p] "packet delivered twice";
  for q: PacketId do
    if q > p then
      assert !delivered[e][q] "packet delivered out of order";
    endif;
    if q < p then
      assert delivered[e][q] | may_lose[e][q] "packet skipped within a session";
    endif;
  endfor;
  delivered[e][p] := true;
end;

-- LINK DOWN AND SESSION START
procedure FlushTransmit(e: Side);
var p: Side;
begin
  p := Peer(e);
  for i: Slot do
    if i < ends[e].table_count then
      may_lose[p][ends[e].table[i].packet] := true;
    endif;
  endfor;
  if ends[e].taking then
    may_lose[p][ends[e].taking_packet] := true;
  endif;
  undefine ends[e].table;
  ends[e].table_count := 0;
  ends[e].sent_count := 0;
  ends[e].taking := false;
  undefine ends[e].taking_packet;
  undefine ends[e].oldest;
  ends[e].afc_seen := false;
  undefine ends[e].peer_limit;
  undefine ends[e].charged;
  ends[e].replaying := false;
  undefine ends[e].replay_from;
  undefine ends[e].replay_next;
  ends[e].no_progress := 0;
end;

procedure CutUpper(e: Side);
begin
  if ends[e].upper_open then
    may_lose[e][ends[e].upper_packet] := true;
    ends[e].upper_open := false;
    undefine ends[e].upper_packet;
  endif;
end;

procedure ClearControl(e: Side);
begin
  ClearQuiet(e);
  ends[e].init_sent := false;
  ends[e].heard := false;
  undefine ends[e].peer_phase;
  ends[e].init_pending := false;
  ends[e].nac_outstanding := false;
  ends[e].nac_pending := false;
  ends[e].afc_pending := false;
  ends[e].unreported := false;
  undefine ends[e].expected;
  undefine ends[e].limit;
end;

-- Committed frames after the last frame that ends a packet belong to a
-- packet that can't finish in this session.
procedure GoDown(e: Side);
var keep: BufferCount;
begin
  FlushTransmit(e);
  CutUpper(e);
  if FIX_RX_FLUSH then
    keep := 0;
    for i: BufferIdx do
      if i < ends[e].rx_count & ends[e].rx[i].last then
        keep := i + 1;
      endif;
    endfor;
    for i: BufferIdx do
      if i >= keep & i < ends[e].rx_count then
        may_lose[e][ends[e].rx[i].packet] := true;
        undefine ends[e].rx[i];
      endif;
    endfor;
    ends[e].rx_count := keep;
  endif;
  ClearControl(e);
  ends[e].state := Down;
end;

procedure ResetEnd(e: Side);
begin
  FlushTransmit(e);
  CutUpper(e);
  for i: BufferIdx do
    if i < ends[e].rx_count then
      may_lose[e][ends[e].rx[i].packet] := true;
    endif;
  endfor;
  undefine ends[e].rx;
  ends[e].rx_count := 0;
  ClearControl(e);
  ends[e].state := Down;
  ends[e].phase := 0;
end;

procedure StartSession(e: Side);
begin
  ends[e].state := Init;
  if FIX_PHASE_ECHO then
    ends[e].phase := (ends[e].phase + 1) % PhaseSpace;
  endif;
  ends[e].oldest := 0;
  ends[e].charged := 0;
  ends[e].expected := 0;
  ends[e].limit := BufferFrames - ends[e].rx_count;
  ends[e].init_sent := false;
  ends[e].quiet := true;
  ends[e].opened := false;
  for i: ChannelIdx do
    if i < channel[e].count then
      channel[e].word[i].stale := true;
    endif;
  endfor;
  ends[e].heard := false;
  undefine ends[e].peer_phase;
  ends[e].init_pending := true;
end;

procedure GoUp(e: Side);
begin
  ends[e].state := Up;
  ends[e].init_pending := false;
  if FIX_AFC_ON_UP then
    ends[e].afc_pending := true;
  endif;
end;

-- TRANSMIT SIDE
-- Words here are never corrupted unseen, so an end that follows the rules
-- never sees a protocol error. One is a finding, not a link down.
procedure ProtocolError(e: Side);
begin
  error "protocol error between ends that follow the rules";
end;

procedure StartReplay(e: Side; from: Seq);
begin
  if ends[e].no_progress >= ReplayLimit then
    GoDown(e);
    return;
  endif;
  ends[e].no_progress := ends[e].no_progress + 1;
  ends[e].replaying := true;
  ends[e].replay_from := from;
  ends[e].replay_next := from;
end;

procedure EndReplayIfDone(e: Side);
begin
  if ends[e].replaying & ends[e].replay_next = NextNew(e) then
    ends[e].replaying := false;
    undefine ends[e].replay_from;
    undefine ends[e].replay_next;
  endif;
end;

procedure ReceiveAfc(e: Side; w: Word);
var freed: SlotCount;
var behind: Seq;
begin
  if FIX_AFC_RANGE then
    if SeqDiff(w.seq, SeqAdd(ends[e].oldest, SeqSpace - 1))
       > ends[e].sent_count then
      ProtocolError(e);
      return;
    endif;
  else
    if SeqDiff(w.seq, ends[e].oldest) >= ends[e].sent_count then
      ProtocolError(e);
      return;
    endif;
  endif;

  if ends[e].afc_seen
     & CreditDiff(w.limit, ends[e].peer_limit) >= CreditSpace / 2 then
    ProtocolError(e);
    return;
  endif;
  ends[e].afc_seen := true;
  ends[e].peer_limit := w.limit;

  -- free acknowledged frames
  freed := SeqDiff(SeqAdd(w.seq, 1), ends[e].oldest);
  if freed = 0 then
    return;
  endif;
  for i: Slot do
    if i + freed < ends[e].table_count then
      ends[e].table[i] := ends[e].table[i + freed];
    else
      undefine ends[e].table[i];
    endif;
  endfor;
  ends[e].oldest := SeqAdd(ends[e].oldest, freed);
  ends[e].table_count := ends[e].table_count - freed;
  ends[e].sent_count := ends[e].sent_count - freed;
  ends[e].no_progress := 0;

  -- replay goes on from the oldest frame left
  if ends[e].replaying then
    behind := SeqDiff(ends[e].replay_next,
                      SeqAdd(ends[e].oldest, SeqSpace - freed));
    if behind < freed then
      ends[e].replay_next := ends[e].oldest;
    endif;
    EndReplayIfDone(e);
  endif;
end;

procedure ReceiveNac(e: Side; w: Word);
var top: SlotCount;
begin
  if FIX_NAC_RANGE then
    top := ends[e].sent_count;
  elsif ends[e].sent_count = 0 then
    ProtocolError(e);
    return;
  else
    top := ends[e].sent_count - 1;
  endif;
  if SeqDiff(w.seq, ends[e].oldest) > top then
    ProtocolError(e);
    return;
  endif;

  if w.seq = NextNew(e) then
    return;
  endif;
  if ends[e].replaying & w.seq = ends[e].replay_from then
    return;
  endif;
  StartReplay(e, w.seq);
end;

-- RECEIVE SIDE
procedure FrameError(e: Side);
begin
  if !ends[e].nac_outstanding | !FIX_NAC_ONCE then
    ends[e].nac_pending := true;
    ends[e].nac_outstanding := true;
  endif;
end;

procedure ReceiveFrame(e: Side; w: Word);
var back: Seq;
begin
  if w.seq = ends[e].expected then
    assert ends[e].rx_count < BufferFrames
      "frame committed with the receive buffer full";
    ends[e].rx[ends[e].rx_count] := w.frame;
    ends[e].rx_count := ends[e].rx_count + 1;
    ends[e].expected := SeqAdd(ends[e].expected, 1);
    ends[e].nac_outstanding := false;
    ends[e].unreported := true;
    return;
  endif;

  back := SeqDiff(ends[e].expected, w.seq);
  if back >= 1 & back <= Window then
    if FIX_DUPLICATE_AFC then
      ends[e].afc_pending := true;
    endif;
    return;
  endif;
  FrameError(e);
end;

procedure ReceiveInit(e: Side; w: Word);
begin
  if ends[e].state = Up then
    if !w.heard
       | (FIX_PHASE_ECHO & w.phase != ends[e].peer_phase) then
      if FIX_DOWN_ON_INIT then
        GoDown(e);
      endif;
    elsif !FIX_PHASE_ECHO | w.echo = ends[e].phase then
      if FIX_AFC_ON_UP then
        ends[e].afc_pending := true;
      endif;
    endif;
    return;
  endif;

  if ends[e].quiet & FIX_HEARD_AFTER_INIT then
    return;
  endif;
  if !ends[e].heard
     | (FIX_PHASE_ECHO & w.phase != ends[e].peer_phase) then
    ends[e].heard := true;
    ends[e].init_pending := true;
    if FIX_PHASE_ECHO then
      ends[e].peer_phase := w.phase;
    endif;
  endif;
  -- Without the wait for an AFC the first limit would be the buffer size
  -- that the peer's INIT carries.
  if w.heard & (!FIX_PHASE_ECHO | w.echo = ends[e].phase) then
    GoUp(e);
    if !FIX_WAIT_FOR_AFC then
      ends[e].afc_seen := true;
      ends[e].peer_limit := BufferFrames;
    endif;
  endif;
end;

procedure Receive(e: Side; w: Word);
begin
  switch ends[e].state
  case Down:
    return;

  case Init:
    if w.kind = WordInit then
      ReceiveInit(e, w);
    elsif w.kind = WordAfc & ends[e].heard
          & (!FIX_PHASE_ECHO | w.echo = ends[e].phase) then
      GoUp(e);
      ReceiveAfc(e, w);
    endif;

  case Up:
    switch w.kind
    case WordFrame:
      ReceiveFrame(e, w);
    case WordBadFrame:
      FrameError(e);
    case WordAfc:
      ReceiveAfc(e, w);
    case WordNac:
      ReceiveNac(e, w);
    case WordInit:
      ReceiveInit(e, w);
    endswitch;
  endswitch;
end;

-- START STATE
startstate
begin
  for e: Side do
    undefine channel[e];
    channel[e].count := 0;
  endfor;
  for e: Side do
    undefine ends[e];
    ends[e].state := Down;
    ends[e].table_count := 0;
    ends[e].sent_count := 0;
    ends[e].taking := false;
    ends[e].afc_seen := false;
    ends[e].replaying := false;
    ends[e].no_progress := 0;
    ends[e].rx_count := 0;
    ends[e].upper_open := false;
    ends[e].phase := 0;
    ClearControl(e);
    StartSession(e);

    taken[e] := 0;
    for p: PacketId do
      delivered[e][p] := false;
      may_lose[e][p] := false;
    endfor;
  endfor;
  resets_left := ResetBudget;
  finished := false;
end;

-- UPPER SIDES
ruleset e: Side; frames: 1..PacketFrames do
  rule "take a packet"
    e < Senders & ends[e].state = Up & !ends[e].taking
    & taken[e] < NumPackets
    & ends[e].table_count < Window
  ==>
  begin
    ends[e].table[ends[e].table_count].packet := taken[e];
    ends[e].table[ends[e].table_count].first := true;
    ends[e].table[ends[e].table_count].last := frames = 1;
    ends[e].table_count := ends[e].table_count + 1;
    if frames > 1 then
      ends[e].taking := true;
      ends[e].taking_packet := taken[e];
    endif;
    taken[e] := taken[e] + 1;
  endrule;
endruleset;

ruleset e: Side do
  rule "take the last frame of a packet"
    ends[e].taking & ends[e].table_count < Window
  ==>
  begin
    ends[e].table[ends[e].table_count].packet := ends[e].taking_packet;
    ends[e].table[ends[e].table_count].first := false;
    ends[e].table[ends[e].table_count].last := true;
    ends[e].table_count := ends[e].table_count + 1;
    ends[e].taking := false;
    undefine ends[e].taking_packet;
  endrule;

  rule "deliver a committed frame"
    ends[e].rx_count > 0
  ==>
  var f: Frame;
  begin
    f := ends[e].rx[0];
    for i: BufferIdx do
      if i + 1 < ends[e].rx_count then
        ends[e].rx[i] := ends[e].rx[i + 1];
      endif;
    endfor;
    ends[e].rx_count := ends[e].rx_count - 1;
    undefine ends[e].rx[ends[e].rx_count];
    if ends[e].state != Down then
      ends[e].limit := (ends[e].limit + 1) % CreditSpace;
      if ends[e].state = Up then
        ends[e].unreported := true;
      endif;
    endif;

    if !ends[e].upper_open then
      if !f.first then
        assert FIX_FIRST_FLAG "packet delivered without its first frame";
        may_lose[e][f.packet] := true;
      elsif f.last then
        PacketDone(e, f.packet);
      else
        ends[e].upper_open := true;
        ends[e].upper_packet := f.packet;
      endif;
    else
      assert !f.first & f.packet = ends[e].upper_packet "mixed packet";
      if f.last then
        PacketDone(e, f.packet);
        ends[e].upper_open := false;
        undefine ends[e].upper_packet;
      endif;
    endif;
  endrule;
endruleset;

-- SENDER
-- One word per firing, picked in the order of the word choice. Not firing
-- stands for the PHY holding ready low.
ruleset e: Side do
  rule "send a word"
    channel[Peer(e)].count < ChannelDepth
    & (ends[e].init_pending | ends[e].nac_pending | ends[e].afc_pending
       | ends[e].replaying
       | (ends[e].state = Up & ends[e].afc_seen
          & ends[e].sent_count < ends[e].table_count
          & (!FIX_CREDIT_CHECK
             | CreditDiff(ends[e].peer_limit, ends[e].charged) > 0)))
  ==>
  var w: Word;
  var slot: Slot;
  begin
    undefine w;
    w.opens := false;
    w.stale := ends[Peer(e)].quiet & !ends[Peer(e)].opened;
    if ends[e].init_pending then
      w.kind := WordInit;
      w.opens := !ends[e].init_sent;
      w.heard := ends[e].heard;
      if FIX_PHASE_ECHO then
        w.phase := ends[e].phase;
        if ends[e].heard then
          w.echo := ends[e].peer_phase;
        endif;
      endif;
      ends[e].init_sent := true;
      ends[e].init_pending := false;
    elsif ends[e].nac_pending then
      w.kind := WordNac;
      w.seq := ends[e].expected;
      ends[e].nac_pending := false;
    elsif ends[e].afc_pending then
      w.kind := WordAfc;
      w.seq := SeqAdd(ends[e].expected, SeqSpace - 1);
      w.limit := ends[e].limit;
      if FIX_PHASE_ECHO then
        w.echo := ends[e].peer_phase;
      endif;
      ends[e].afc_pending := false;
      ends[e].unreported := false;
    elsif ends[e].replaying then
      w.kind := WordFrame;
      w.seq := ends[e].replay_next;
      slot := SeqDiff(ends[e].replay_next, ends[e].oldest);
      w.frame := ends[e].table[slot];
      ends[e].replay_next := SeqAdd(ends[e].replay_next, 1);
      EndReplayIfDone(e);
    else
      w.kind := WordFrame;
      w.seq := NextNew(e);
      w.frame := ends[e].table[ends[e].sent_count];
      ends[e].sent_count := ends[e].sent_count + 1;
      ends[e].charged := (ends[e].charged + 1) % CreditSpace;
    endif;
    Push(Peer(e), w);
  endrule;
endruleset;

-- TIMERS AND AFC REASONS
-- Timers that only set the pace are events that may fire whenever they are
-- running. INIT, NAC and refresh timers fire only once the words sent
-- before have left the channel, to keep the state count down. A resend then
-- reaches the peer right after them, as it would with a shorter timer.
function Drained(e: Side): boolean;
begin
  return channel[Peer(e)].count = 0;
end;

ruleset e: Side do
  rule "INIT timer"
    ends[e].state = Init & ends[e].init_sent & !ends[e].init_pending
    & Drained(e)
  ==>
  begin
    ends[e].init_pending := true;
  endrule;

  rule "NAC timer"
    FIX_NAC_RESEND & ends[e].state = Up & ends[e].nac_outstanding
    & !ends[e].nac_pending & Drained(e)
  ==>
  begin
    ends[e].nac_pending := true;
  endrule;

  rule "replay timer"
    ends[e].state = Up & ends[e].sent_count > 0
  ==>
  begin
    StartReplay(e, ends[e].oldest);
  endrule;

  rule "AFC for committed frames or a raised limit"
    ends[e].state = Up & ends[e].unreported & !ends[e].afc_pending
  ==>
  begin
    ends[e].afc_pending := true;
  endrule;

  rule "AFC refresh"
    REFRESH & ends[e].state = Up & !ends[e].afc_pending & Drained(e)
  ==>
  begin
    ends[e].afc_pending := true;
  endrule;
endruleset;

-- LINK CONTROL
ruleset e: Side do
  rule "quiet time ends"
    ends[e].state = Init & ends[e].quiet & ends[e].init_sent
    & (!FIX_QUIET_TIME | (ends[e].opened & NoStaleWord(e)))
  ==>
  begin
    ClearQuiet(e);
  endrule;

  rule "restart"
    ends[e].state = Down
  ==>
  begin
    StartSession(e);
  endrule;

  rule "reset"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    ResetEnd(e);
  endrule;
endruleset;

-- CHANNEL
-- Losing a word anywhere in a FIFO channel looks the same to the receiver
-- as losing it at the head. A corrupted control word is dropped like a lost
-- one, and a frame with any bad or lost word is a frame in error.
ruleset e: Side do
  rule "word arrives"
    channel[e].count > 0
  ==>
  var w: Word;
  begin
    w := channel[e].word[0];
    TakeHead(e);
    Receive(e, w);
  endrule;

  rule "word lost"
    channel[e].count > 0
  ==>
  begin
    TakeHead(e);
  endrule;

  rule "frame arrives in error"
    channel[e].count > 0 & channel[e].word[0].kind = WordFrame
  ==>
  var w: Word;
  begin
    undefine w;
    w.kind := WordBadFrame;
    TakeHead(e);
    Receive(e, w);
  endrule;
endruleset;

-- QUIET END
function AllAccounted(e: Side): boolean;
begin
  return forall p: PacketId do
    p >= taken[Peer(e)] | delivered[e][p] | may_lose[e][p]
  endforall;
end;

function Quiet(): boolean;
begin
  return forall e: Side do
    ends[e].state = Up & (taken[e] = NumPackets | e >= Senders)
    & !ends[e].taking
    & ends[e].table_count = 0 & ends[e].rx_count = 0
    & channel[e].count = 0 & AllAccounted(e)
  endforall;
end;

-- The bring-up run has no refresh, so a link that is up may have nothing
-- left to do.
rule "run finished"
  Quiet() | (!CHECK_DRAIN & forall e: Side do ends[e].state = Up endforall)
==>
begin
  finished := !finished;
end;

-- PROPERTIES
invariant "window within the frame table"
  forall e: Side do
    ends[e].sent_count <= ends[e].table_count
  endforall;

invariant "credit left within the receive buffer"
  forall e: Side do
    !ends[e].afc_seen | ends[e].state != Up
    | CreditDiff(ends[e].peer_limit, ends[e].charged) <= BufferFrames
  endforall;

liveness "both ends come up"
  forall e: Side do ends[e].state = Up endforall;

liveness "every taken packet is delivered or discarded"
  !CHECK_DRAIN | Quiet();
