-- SIZES AND RULE SWITCHES
-- Each FIX constant selects the rule the engine follows. The counterexample
-- runs clear one of them and expect the verifier to fail.
const
  NumTags: 2;
  Segments: 2;          -- Data Out segments per write, one RTT each
  GrantEntries: 2;
  HeaderBeats: 2;       -- receive header beats in this model
  TxBeats: 2;           -- transmit packet beats in this model

  -- The model runs twice: the receive and retire path without task
  -- management, and recovery with one segment per write. Escalation
  -- already walks for Abort Task, so software uses only LU reset here.
  RECOVERY: true;
  SOFT_ABORT: false;    -- software Abort Task, left out for run time

  FIX_FORWARD: true;        -- lookup sees in-flight write-backs
  FIX_RETIRING: true;       -- retiring flag and first-stage cancel
  FIX_LOST_EXPIRES: true;   -- lost traffic re-expires on failure
  FIX_STICKY_EXPIRED: true; -- expiry kept until slot 7 takes it
  FIX_ANSWER_DISCARD: true; -- answer discards queued grants
  -- A command counts as sent from its last beat (0), its first
  -- accepted beat (1) or the cycle its first beat is offered (2).
  SENT_AT: 2;
  FIX_JOIN_WALK: true;      -- a slot joins the running walk

type
  Tag: 0..NumTags-1;
  Slot: 0..1;           -- 0 is a software slot, 1 is the escalation slot
  Seg: 0..Segments-1;
  SegCount: 0..Segments;
  GrantIdx: 0..GrantEntries-1;
  GrantCount: 0..GrantEntries;
  RxBeat: 0..HeaderBeats-1;
  TxBeat: 0..TxBeats-1;
  Visits: 0..NumTags;
  RxInput: 0..3 + 4 * NumTags - 1;
  EventInput: 0..3 * NumTags + 2;

  Func: enum { FnAbort, FnLuReset };
  SlotState: enum { SlotIdle, SlotWaiting, SlotWalking, SlotQueued, SlotSent };
  RxType: enum { RxRtt, RxResponse, RxTmGood, RxTmFail };
  TxKind: enum { TxCommand, TxDataOut, TxTmReq };
  DevAnswer: enum { DevNone, DevGood, DevFail };
  Event: enum { EvNone, EvAlloc, EvExpire, EvSoftAbort, EvSoftLuReset, EvCplAck };

  TagFlags: record
    live: boolean;
    sent: boolean;
    answered: boolean;
    retiring: boolean;
    expired: boolean;
    lost: boolean;
    scope: array[Slot] of boolean;
    grants: GrantCount;
    cmd_queued: boolean;  -- transmit builder holds the command entry
    used: boolean;        -- each tag is allocated once
    reported: boolean;    -- sweeper has reported the expiry
    linked: boolean;      -- ghost, taken by the completion writer
  end;

  RxEntry: record
    valid: boolean;
    rtype: RxType;
    tag: Tag;             -- command tag or slot
    offset: SegCount;
    value: SegCount;      -- next grant offset read at lookup
  end;

  WriteBack: record
    valid: boolean;
    tag: Tag;
    value: SegCount;
  end;

  Grant: record
    tag: Tag;
    offset: Seg;
  end;

  TxPacket: record
    busy: boolean;
    kind: TxKind;
    tag: Tag;             -- command tag or slot
    offset: Seg;
    beat: TxBeat;
    after_answer: boolean;
  end;

  TmSlot: record
    state: SlotState;
    func: Func;
    target: Tag;          -- Abort target, or the LUN for a reset
    visits: Visits;
  end;

  DevTask: record
    active: boolean;
    responded: boolean;
    granted: SegCount;
    open: array[Seg] of boolean;
    received: array[Seg] of boolean;
  end;

  Pick: record
    valid: boolean;
    tag: Tag;
  end;

var
  flags: array[Tag] of TagFlags;
  rx_table: array[Tag] of SegCount;   -- next grant offset
  rx_cur: RxEntry;
  rx_beat: RxBeat;
  rx_check: RxEntry;
  rx_write: WriteBack;

  grants: array[GrantIdx] of Grant;
  grant_count: GrantCount;
  tx: TxPacket;
  tx_last_dout: boolean;              -- arbiter alternation

  slots: array[Slot] of TmSlot;
  walk_pos: Tag;

  stage1: Pick;
  stage2: Pick;
  rr_next: Tag;
  cpl: Pick;

  device: array[Tag] of DevTask;
  device_tm: array[Slot] of DevAnswer;  -- answer owed for a received request
  finished: boolean;

-- HELPERS
function Lun(t: Tag): Tag;
begin
  return t;   -- tag 0 on LUN 0 and tag 1 on LUN 1
end;

function Aborting(t: Tag): boolean;
begin
  if !flags[t].live then
    return false;
  endif;
  return flags[t].scope[0] | flags[t].scope[1];
end;

function Walking(): boolean;
begin
  return slots[0].state = SlotWalking | slots[1].state = SlotWalking;
end;

function CommandsHeld(): boolean;
begin
  for s: Slot do
    if slots[s].state = SlotWaiting | slots[s].state = SlotWalking
       | slots[s].state = SlotQueued then
      return true;
    endif;
    if tx.busy then
      if tx.kind = TxTmReq & tx.tag = s then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function Ready(t: Tag): boolean;
begin
  if !flags[t].live then
    return false;
  endif;
  return flags[t].answered
       & (!flags[t].retiring | !FIX_RETIRING)
       & flags[t].grants = 0 & !Aborting(t)
       & !flags[t].cmd_queued;
end;

function Matches(s: Slot; t: Tag): boolean;
begin
  if !flags[t].live | flags[t].answered then
    return false;
  endif;
  if slots[s].func = FnAbort then
    return t = slots[s].target;
  endif;
  return flags[t].sent & Lun(t) = slots[s].target;
end;

procedure StartSlot(s: Slot; f: Func; target: Tag);
begin
  slots[s].func := f;
  slots[s].target := target;
  slots[s].visits := 0;
  if Walking() & !FIX_JOIN_WALK then
    slots[s].state := SlotWaiting;
  else
    slots[s].state := SlotWalking;
  endif;
end;

procedure PopGrant();
begin
  for i: GrantIdx do
    if i + 1 < grant_count then
      grants[i] := grants[i + 1];
    endif;
  endfor;
  grant_count := grant_count - 1;
  undefine grants[grant_count];
end;

-- CYCLE INPUTS
-- Receive input 0 is no beat, 1 the next beat of the current packet, 2 no
-- beat while the device takes a TM request it will fail, and from 3
-- the first beat of a new packet by type and tag.
function RxStart(i: RxInput): boolean;
begin
  return i >= 3;
end;

function RxTypeOf(i: RxInput): RxType;
begin
  if i = 2 then
    return RxTmFail;
  elsif i < 2 then
    return RxRtt;
  endif;
  switch (i - 3) / NumTags
  case 1: return RxResponse;
  case 2: return RxTmGood;
  case 3: return RxTmFail;
  endswitch;
  return RxRtt;
end;

function RxTagOf(i: RxInput): Tag;
begin
  if i < 3 then
    return 0;
  endif;
  return (i - 3) % NumTags;
end;

function RxAllowed(i: RxInput; tx_ready: boolean): boolean;
var t: Tag;
begin
  -- Transmit ready drops only under a Command packet, where it matters
  -- for the walk. Receive beats of one packet come back to back.
  if !tx_ready & !(tx.busy & tx.kind = TxCommand) then
    return false;
  endif;
  if i = 0 then
    return !rx_cur.valid;
  endif;
  if i = 1 then
    return rx_cur.valid;
  endif;
  if i = 2 then
    return !rx_cur.valid & tx.busy & tx_ready & tx.kind = TxTmReq
         & tx.beat = TxBeats - 1;
  endif;
  if rx_cur.valid then
    return false;
  endif;
  t := RxTagOf(i);
  switch RxTypeOf(i)
  case RxRtt:
    return device[t].active & !device[t].responded
         & device[t].granted < Segments;
  case RxResponse:
    return device[t].active & !device[t].responded;
  case RxTmGood:
    return device_tm[t] = DevGood;
  case RxTmFail:
    return device_tm[t] = DevFail;
  endswitch;
  return false;
end;

-- Event input 0 is none, then allocation, expiry report and software Abort
-- Task by tag, then a software LU reset and the completion write response.
function EventOf(i: EventInput): Event;
begin
  if i = 0 then
    return EvNone;
  elsif i = 3 * NumTags + 1 then
    return EvSoftLuReset;
  elsif i = 3 * NumTags + 2 then
    return EvCplAck;
  endif;
  switch (i + NumTags - 1) / NumTags
  case 1: return EvAlloc;
  case 2: return EvExpire;
  endswitch;
  return EvSoftAbort;
end;


function EventTagOf(i: EventInput): Tag;
begin
  if i = 0 | i > 3 * NumTags then
    return 0;
  endif;
  return (i + NumTags - 1) % NumTags;
end;

function EventAllowed(i: EventInput): boolean;
var t: Tag;
begin
  t := EventTagOf(i);
  switch EventOf(i)
  case EvNone:
    return true;
  case EvAlloc:
    return !flags[t].live & !flags[t].used;
  case EvExpire:
    return RECOVERY & flags[t].live & !flags[t].answered & !flags[t].reported;
  case EvSoftAbort:
    return RECOVERY & SOFT_ABORT & slots[0].state = SlotIdle & flags[t].live;
  case EvSoftLuReset:
    return RECOVERY & slots[0].state = SlotIdle;
  case EvCplAck:
    return cpl.valid;
  endswitch;
  return false;
end;

-- START STATE
startstate
begin
  for t: Tag do
    undefine flags[t];
    flags[t].live := false;
    flags[t].used := false;
    rx_table[t] := 0;
    undefine device[t];
    device[t].active := false;
  endfor;
  undefine rx_cur;
  rx_cur.valid := false;
  rx_beat := 0;
  undefine rx_check;
  rx_check.valid := false;
  undefine rx_write;
  rx_write.valid := false;
  undefine grants;
  grant_count := 0;
  undefine tx;
  tx.busy := false;
  tx_last_dout := false;
  for s: Slot do
    undefine slots[s];
    slots[s].state := SlotIdle;
    device_tm[s] := DevNone;
  endfor;
  walk_pos := 0;
  undefine stage1;
  stage1.valid := false;
  undefine stage2;
  stage2.valid := false;
  rr_next := 0;
  undefine cpl;
  cpl.valid := false;
  finished := false;
end;

-- ONE CLOCK CYCLE
-- The parameters are the inputs of the cycle: whether the device starts or
-- continues a receive packet, transmit ready, and one event from software,
-- the timer sweeper, allocation or the completion write response.
ruleset rx_in: RxInput; tx_ready: boolean; ev_in: EventInput do
rule "clock"
  RxAllowed(rx_in, tx_ready) & EventAllowed(ev_in)
==>
var next: array[Tag] of TagFlags;
var answer_tag: Pick;
var tm_result: RxEntry;
var new_grant: boolean;
var free_tag: Pick;
var candidate: Pick;
var moving: Pick;
var t: Tag;
var g: Grant;
var command_ready: boolean;
var rx_start: boolean;
var rx_valid: boolean;
var rx_type: RxType;
var rx_tag: Tag;
var ev: Event;
var ev_tag: Tag;
begin
  rx_start := RxStart(rx_in);
  rx_valid := rx_in = 1 | rx_in >= 3;
  rx_type := RxTypeOf(rx_in);
  rx_tag := RxTagOf(rx_in);
  ev := EventOf(ev_in);
  ev_tag := EventTagOf(ev_in);
  next := flags;
  undefine answer_tag;
  answer_tag.valid := false;
  undefine tm_result;
  tm_result.valid := false;
  new_grant := false;
  undefine free_tag;
  free_tag.valid := false;

  -- RECEIVE WRITE-BACK
  if rx_write.valid then
    rx_table[rx_write.tag] := rx_write.value;
    if FIX_FORWARD & rx_cur.valid then
      if rx_cur.rtype = RxRtt & rx_cur.tag = rx_write.tag then
        rx_cur.value := rx_write.value;
      endif;
    endif;
    undefine rx_write;
    rx_write.valid := false;
  endif;

  -- RECEIVE CHECK STAGE
  -- Flags are read here rather than at lookup, so a TM answer applied in
  -- the cycle after its last beat is seen by the next header.
  if rx_check.valid then
    t := rx_check.tag;
    switch rx_check.rtype
    case RxRtt:
      if !flags[t].live | flags[t].answered then
        error "RTT for a tag that is not live or already answered";
      elsif Aborting(t) | flags[t].lost then
        next[t].lost := true;
      else
        assert rx_check.offset = rx_check.value
          "healthy RTT dropped as an offset error";
        g.tag := t;
        g.offset := rx_check.offset;
        grants[grant_count] := g;
        grant_count := grant_count + 1;
        next[t].grants := next[t].grants + 1;
        rx_write.valid := true;
        rx_write.tag := t;
        rx_write.value := rx_check.offset + 1;
        if FIX_FORWARD & rx_cur.valid then
          if rx_cur.rtype = RxRtt & rx_cur.tag = t then
            rx_cur.value := rx_check.offset + 1;
          endif;
        endif;
      endif;
    case RxResponse:
      if flags[t].live & !flags[t].answered then
        answer_tag.valid := true;
        answer_tag.tag := t;
      endif;
    case RxTmGood, RxTmFail:
      tm_result := rx_check;
    endswitch;
    undefine rx_check;
    rx_check.valid := false;
  endif;

  -- RECEIVE STREAM
  -- An RTT's last beat waits for a free grant entry.
  if rx_valid then
    if rx_start then
      rx_cur.valid := true;
      rx_cur.rtype := rx_type;
      rx_cur.tag := rx_tag;
      if rx_type = RxRtt then
        rx_cur.offset := device[rx_tag].granted;
        rx_cur.value := rx_table[rx_tag];
        if FIX_FORWARD & rx_write.valid then
          if rx_write.tag = rx_tag then
            rx_cur.value := rx_write.value;
          endif;
        endif;
        device[rx_tag].open[device[rx_tag].granted] := true;
        device[rx_tag].granted := device[rx_tag].granted + 1;
      elsif rx_type = RxResponse then
        device[rx_tag].responded := true;
      else
        device_tm[rx_tag] := DevNone;
      endif;
      rx_beat := 1;
    elsif rx_beat = HeaderBeats - 1 then
      if rx_cur.rtype != RxRtt | grant_count < GrantEntries then
        rx_check := rx_cur;
        undefine rx_cur;
        rx_cur.valid := false;
        rx_beat := 0;
      endif;
    else
      rx_beat := rx_beat + 1;
    endif;
  endif;

  -- TASK MANAGEMENT ANSWER
  if tm_result.valid then
    if tm_result.rtype = RxTmGood then
      for d: Tag do
        if !next[d].live then
        elsif next[d].scope[tm_result.tag] then
          next[d].scope[tm_result.tag] := false;
          if !next[d].answered then
            next[d].answered := true;
            next[d].expired := false;
          endif;
        endif;
      endfor;
    else
      for d: Tag do
        if !next[d].live then
        elsif next[d].scope[tm_result.tag] then
          next[d].scope[tm_result.tag] := false;
          if !next[d].scope[1 - tm_result.tag] & !next[d].answered then
            -- the others restart their timer
            next[d].expired := next[d].lost & FIX_LOST_EXPIRES;
            next[d].reported := next[d].expired;
          endif;
        endif;
      endfor;
    endif;
    undefine slots[tm_result.tag];
    slots[tm_result.tag].state := SlotIdle;
  endif;

  -- COMMAND ANSWER
  if answer_tag.valid then
    next[answer_tag.tag].answered := true;
    next[answer_tag.tag].expired := false;
  endif;

  -- TRANSMIT
  if tx.busy & tx_ready then
    if tx.beat = 0 & tx.kind = TxCommand & SENT_AT = 1 then
      next[tx.tag].sent := true;
    endif;
    if tx.beat = TxBeats - 1 then
      switch tx.kind
      case TxCommand:
        next[tx.tag].sent := true;
        next[tx.tag].cmd_queued := false;
        device[tx.tag].active := true;
        device[tx.tag].responded := false;
        device[tx.tag].granted := 0;
        for u: Seg do
          device[tx.tag].open[u] := false;
          device[tx.tag].received[u] := false;
        endfor;
      case TxDataOut:
        next[tx.tag].grants := next[tx.tag].grants - 1;
        if device[tx.tag].responded then
          assert !tx.after_answer "Data Out sent after the engine saw the answer";
        else
          assert device[tx.tag].open[tx.offset] "Data Out outside a grant";
          device[tx.tag].open[tx.offset] := false;
          device[tx.tag].received[tx.offset] := true;
        endif;
      case TxTmReq:
        slots[tx.tag].state := SlotSent;
        if rx_in = 2 then
          device_tm[tx.tag] := DevFail;
        else
          device_tm[tx.tag] := DevGood;
          -- the device aborts what the request names when it takes it
          for d: Tag do
            if device[d].active & !device[d].responded then
              if (slots[tx.tag].func = FnAbort & d = slots[tx.tag].target)
                 | (slots[tx.tag].func = FnLuReset
                    & Lun(d) = slots[tx.tag].target) then
                assert flags[d].scope[tx.tag]
                  "device aborted a command the walk left out of scope";
                device[d].responded := true;
              endif;
            endif;
          endfor;
        endif;
      endswitch;
      undefine tx;
      tx.busy := false;
    else
      tx.beat := tx.beat + 1;
    endif;
  endif;

  -- Discard grants of an aborting or answered tag at a segment boundary
  if !tx.busy & grant_count > 0 then
    t := grants[0].tag;
    if Aborting(t) | (flags[t].answered & FIX_ANSWER_DISCARD) then
      if Aborting(t) then
        next[t].lost := true;
      endif;
      next[t].grants := next[t].grants - 1;
      PopGrant();
    endif;
  endif;

  -- Drop an unsent command of an aborting or answered tag
  for d: Tag do
    if flags[d].live & flags[d].cmd_queued
       & (Aborting(d) | flags[d].answered) then
      if !tx.busy | tx.tag != d | tx.kind != TxCommand then
        next[d].cmd_queued := false;
        if Aborting(d) then
          next[d].lost := true;
        endif;
      endif;
    endif;
  endfor;

  -- Packet arbiter: TM requests first, then Data Out and commands alternate
  if !tx.busy then
    for s: Slot do
      if !tx.busy & slots[s].state = SlotQueued then
        tx.busy := true;
        tx.kind := TxTmReq;
        tx.tag := s;
        tx.beat := 0;
      endif;
    endfor;
    command_ready := false;
    if !CommandsHeld() then
      for d: Tag do
        if flags[d].live & flags[d].cmd_queued & !flags[d].sent
           & !Aborting(d) & !flags[d].answered then
          command_ready := true;
        endif;
      endfor;
    endif;
    if !tx.busy & grant_count > 0 & (!tx_last_dout | !command_ready) then
      t := grants[0].tag;
      if !Aborting(t) & !(flags[t].answered & FIX_ANSWER_DISCARD) then
        tx.busy := true;
        tx.kind := TxDataOut;
        tx.tag := t;
        tx.offset := grants[0].offset;
        tx.beat := 0;
        tx.after_answer := flags[t].answered;
        PopGrant();
        tx_last_dout := true;
      endif;
    endif;
    if !tx.busy & !CommandsHeld() then
      for d: Tag do
        if !tx.busy & flags[d].live & flags[d].cmd_queued & !flags[d].sent
           & !Aborting(d) & !flags[d].answered then
          tx.busy := true;
          tx.kind := TxCommand;
          tx.tag := d;
          tx.beat := 0;
          tx_last_dout := false;
          -- an offered beat can't be withdrawn
          if SENT_AT = 2 then
            next[d].sent := true;
          endif;
        endif;
      endfor;
    endif;
    if !tx.busy then
      tx_last_dout := false;
    endif;
  endif;

  -- WALK
  -- One position per cycle. Every walking slot compares the tag under the
  -- pointer and leaves after one full lap.
  if Walking() then
    for s: Slot do
      if slots[s].state = SlotWalking then
        if Matches(s, walk_pos) then
          next[walk_pos].scope[s] := true;
        endif;
        slots[s].visits := slots[s].visits + 1;
        if slots[s].visits = NumTags then
          slots[s].state := SlotQueued;
        endif;
      endif;
    endfor;
    walk_pos := (walk_pos + 1) % NumTags;
  elsif !FIX_JOIN_WALK then
    for s: Slot do
      if slots[s].state = SlotWaiting then
        error "walk waited for another slot's lap";
      endif;
    endfor;
  endif;

  -- ESCALATION PICKER
  if slots[1].state = SlotIdle then
    for d: Tag do
      if slots[1].state = SlotIdle & flags[d].live & flags[d].expired
         & !flags[d].answered then
        next[d].expired := false;
        StartSlot(1, FnAbort, d);
      endif;
    endfor;
  endif;

  -- RETIRE PICKER
  -- Stage 2 hands its pick to the completion writer. Stage 1 picks round
  -- robin from the ready vector and drops a candidate equal to the pick
  -- moving into stage 2 this cycle.
  undefine moving;
  moving.valid := false;
  if stage2.valid & !cpl.valid then
    assert !flags[stage2.tag].linked "tag linked for completion twice";
    cpl := stage2;
    next[stage2.tag].linked := true;
    undefine stage2;
    stage2.valid := false;
  endif;
  if stage1.valid & !stage2.valid then
    stage2 := stage1;
    moving := stage1;
    next[stage1.tag].retiring := true;
    undefine stage1;
    stage1.valid := false;
  endif;
  if !stage1.valid then
    undefine candidate;
    candidate.valid := false;
    for i: Tag do
      t := (rr_next + i) % NumTags;
      if !candidate.valid & Ready(t) then
        candidate.valid := true;
        candidate.tag := t;
      endif;
    endfor;
    if candidate.valid & FIX_RETIRING then
      if moving.valid then
        if moving.tag = candidate.tag then
          candidate.valid := false;
        endif;
      endif;
      if stage2.valid then
        if stage2.tag = candidate.tag then
          candidate.valid := false;
        endif;
      endif;
    endif;
    if candidate.valid then
      stage1 := candidate;
      rr_next := (candidate.tag + 1) % NumTags;
    endif;
  endif;

  -- EVENTS
  switch ev
  case EvAlloc:
    next[ev_tag].live := true;
    next[ev_tag].used := true;
    next[ev_tag].sent := false;
    next[ev_tag].answered := false;
    next[ev_tag].retiring := false;
    next[ev_tag].expired := false;
    next[ev_tag].lost := false;
    next[ev_tag].scope[0] := false;
    next[ev_tag].scope[1] := false;
    next[ev_tag].grants := 0;
    next[ev_tag].cmd_queued := true;
    next[ev_tag].reported := false;
    next[ev_tag].linked := false;
    rx_table[ev_tag] := 0;
  case EvExpire:
    next[ev_tag].reported := true;
    if FIX_STICKY_EXPIRED | slots[1].state = SlotIdle then
      next[ev_tag].expired := true;
    endif;
  case EvSoftAbort:
    StartSlot(0, FnAbort, ev_tag);
  case EvSoftLuReset:
    StartSlot(0, FnLuReset, 0);
  case EvCplAck:
    free_tag := cpl;
    undefine cpl;
    cpl.valid := false;
  endswitch;

  -- FREE
  if free_tag.valid then
    t := free_tag.tag;
    assert next[t].grants = 0 & !next[t].cmd_queued
      "tag freed while the transmit side still holds it";
    undefine next[t];
    next[t].live := false;
    next[t].used := true;
    next[t].linked := true;
  endif;

  flags := next;
end;
endruleset;

-- Each tag is allocated once, so every run ends. The end state toggles a
-- bit so that the deadlock check does not take it for a stall.
rule "all commands done"
  forall t: Tag do flags[t].used & !flags[t].live endforall
  & slots[0].state = SlotIdle & slots[1].state = SlotIdle
==>
begin
  finished := !finished;
end;

-- PROPERTIES
invariant "expiry report never lost"
  forall t: Tag do
    (flags[t].live & flags[t].reported & !flags[t].answered)
    -> (flags[t].expired | Aborting(t)
        | (slots[1].state != SlotIdle & slots[1].target = t))
  endforall;

invariant "tag that lost traffic is expired, aborting or answered"
  forall t: Tag do
    (flags[t].live & flags[t].lost & !flags[t].answered)
    -> (flags[t].expired | Aborting(t)
        | (slots[1].state != SlotIdle & slots[1].target = t)
        | (slots[0].state != SlotIdle & slots[0].state != SlotSent))
  endforall;

function GrantsHeld(t: Tag): GrantCount;
begin
  if flags[t].live then
    return flags[t].grants;
  endif;
  return 0;
end;

invariant "grant entries never exceed the grants held"
  grant_count <= GrantsHeld(0) + GrantsHeld(1);
