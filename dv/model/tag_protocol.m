-- SIZES AND RULE SWITCHES
-- Each FIX constant selects the rule the engine follows. The counterexample
-- runs clear one of them and expect the verifier to fail.
const
  NumTags: 2;
  NumLuns: 2;
  NumGrants: 2;         -- grant table entries, shared by all tags
  GrantLimit: 2;        -- outstanding grants per tag
  WriteUnits: 1;        -- write length in Data Out segments
  LinkDepth: 2;         -- device messages in flight to the engine
  SqDepth: 2;

  -- The model runs three times: software requests without command timeouts,
  -- command timeouts and the ladder without software requests, and the
  -- descriptor path with no task management.
  SQ_FRONT_END: false;
  SOFTWARE_TM: true;
  ESCALATION: false;
  AllocBudget: 3;         -- commands in one run, so one tag is reused
  DoorbellBudget: 1;      -- software TM requests in one run
  READS: false;           -- reads add only Data In, which the descriptor run covers
  STRAY: false;           -- one answer of the wrong kind, descriptor run only
  CHECK_LIVENESS: false;  -- checked on the descriptor run only, for run time

  FIX_TM_REJECT: true;     -- Reject of a TM request ends its slot
  FIX_TM_TIMEOUT: true;    -- software slots time out, device lost ends every slot
  FIX_TM_SEQUENCE: true;   -- TM tag field carries a sequence bit
  FIX_SCSI_SCOPE: true;    -- LU reset, Abort and Query scope SCSI tags only
  FIX_ANSWER_KIND: true;   -- answer of the wrong kind is dropped
  FIX_RETIRE_HOLD: true;   -- retire waits for the command entry and list read
  FIX_ESC_STEP: true;      -- escalation steps up only for an unanswered tag
  FIX_SQ_HEAD: true;       -- SQ head counts descriptors arrived in order
  FIX_GRANT_DISCARD: true; -- an answer discards the tag's grants
  FIX_TX_DROP_ANSWERED: true;  -- unsent command of an answered tag is dropped

type
  Tag: 0..NumTags-1;
  Lun: scalarset(NumLuns);
  Slot: 0..1;           -- 0 is a software slot, 1 is the escalation slot
  Seq: 0..1;
  Units: 0..WriteUnits;
  Segment: 0..WriteUnits-1;
  TmOutcome: enum { TmGood, TmFail, TmReject };
  GrantIdx: 0..NumGrants-1;
  GrantCount: 0..NumGrants;
  LinkIdx: 0..LinkDepth-1;
  LinkCount: 0..LinkDepth;
  SqIdx: 0..SqDepth-1;
  SqPtr: 0..2*SqDepth-1;

  Kind: enum { KindRead, KindWrite, KindQuery };
  Func: enum { FnAbort, FnQuery, FnLuReset, FnTgtReset };
  SlotState: enum { SlotIdle, SlotQueued, SlotSent };
  Step: enum { StepAbort, StepLuReset, StepTgtReset };
  ReadState: enum { ReadNone, ReadIssued, ReadArrived };
  TaskState: enum { TaskIdle, TaskActive };

  MsgType: enum {
    MsgCommand, MsgDataOut, MsgTmReq,
    MsgDataIn, MsgRtt, MsgResponse, MsgQueryResp, MsgReject, MsgTmResp
  };

  Msg: record
    mtype: MsgType;
    tag: Tag;             -- command tag, or slot number for TM traffic
    seq: Seq;             -- TM sequence bit
    kind: Kind;
    lun: Lun;
    func: Func;
    target: Tag;
    offset: Units;
    length: Units;
    good: boolean;        -- TM result FUNCTION COMPLETE or SUCCEEDED
    rejected_tm: boolean; -- Reject names a TM request
    stray: boolean;       -- injected answer of the wrong kind
    after_answer: boolean;  -- Data Out sent after the engine saw the answer
  end;

  Link: record
    count: LinkCount;
    msg: array[LinkIdx] of Msg;
  end;

  HostTag: record
    live: boolean;
    kind: Kind;
    lun: Lun;
    sent: boolean;
    answered: boolean;
    expired: boolean;
    lost: boolean;        -- traffic dropped while aborting
    scope: array[Slot] of boolean;
    grants: GrantCount;
    next_grant: Units;
  end;

  Pending: record
    pending: boolean;
    stale: boolean;       -- belongs to an earlier allocation of the tag
  end;

  Grant: record
    tag: Tag;
    offset: Units;
    length: Units;
    done: Units;
  end;

  TmSlot: record
    state: SlotState;
    func: Func;
    seq: Seq;
    target: Tag;
    lun: Lun;
    stale: array[Seq] of boolean;  -- timed-out requests whose answer may come
    step: Step;           -- escalation slot only
    tag: Tag;             -- escalated tag
    tag_freed: boolean;   -- escalated tag has since been freed
  end;

  DevTask: record
    state: TaskState;
    kind: Kind;
    lun: Lun;
    data_in: Units;       -- Data In segments left to send
    granted: Units;
    received: array[Segment] of boolean;
    open: array[Segment] of boolean;  -- granted and not yet received
  end;

  DevTmAnswer: record
    valid: boolean;
    seq: Seq;
    outcome: TmOutcome;
  end;

  SqRead: record
    state: ReadState;
    gen: boolean;         -- entry generation when the read was issued
  end;

var
  host: array[Tag] of HostTag;
  tx_cmd: array[Tag] of Pending;
  list_read: array[Tag] of Pending;
  grants: array[GrantIdx] of Grant;
  grant_count: GrantCount;
  slots: array[Slot] of TmSlot;
  fatal: boolean;
  finished: boolean;     -- toggled by the end-of-run rules
  allocs_left: 0..AllocBudget;
  doorbells_left: 0..DoorbellBudget;

  to_host: Link;

  device: array[Tag] of DevTask;
  device_tm: array[Slot] of DevTmAnswer;
  stray_used: boolean;

  sq_entry_gen: array[SqIdx] of boolean;
  sq_read: array[SqIdx] of SqRead;
  sq_tail: SqPtr;        -- software
  sq_sw_head: SqPtr;     -- head as software last saw it
  sq_fetch: SqPtr;       -- reads issued
  sq_alloc: SqPtr;       -- descriptors taken by allocation

-- LINK HELPERS
procedure Push(var link: Link; m: Msg);
begin
  assert link.count < LinkDepth "link overflow";
  link.msg[link.count] := m;
  link.count := link.count + 1;
end;

procedure Pop(var link: Link);
begin
  for i: LinkIdx do
    if i < LinkDepth - 1 & i + 1 < link.count then
      link.msg[i] := link.msg[i + 1];
    endif;
  endfor;
  link.count := link.count - 1;
  undefine link.msg[link.count];
end;

function HasRoom(link: Link): boolean;
begin
  return link.count < LinkDepth;
end;

function IsCommandTraffic(m: Msg): boolean;
begin
  return m.mtype = MsgDataIn | m.mtype = MsgRtt | m.mtype = MsgResponse
       | m.mtype = MsgQueryResp | m.mtype = MsgCommand
       | (m.mtype = MsgReject & !m.rejected_tm);
end;

function LinkNamesTag(link: Link; t: Tag): boolean;
begin
  for i: LinkIdx do
    if i < link.count then
      if IsCommandTraffic(link.msg[i]) & link.msg[i].tag = t then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- HOST HELPERS
function SlotNumber(s: Slot): Tag;
begin
  -- Slot numbers share the tag field with command tags. Slot 7 is folded
  -- onto tag 1 so that both slots collide with a live command tag.
  return s;
end;

function Scoped(t: Tag): boolean;
begin
  return host[t].scope[0] | host[t].scope[1];
end;

function Aborting(t: Tag): boolean;
begin
  if !host[t].live then
    return false;
  endif;
  return (host[t].scope[0] & slots[0].func != FnQuery)
       | (host[t].scope[1] & slots[1].func != FnQuery);
end;

function DropCommand(t: Tag): boolean;
begin
  if !host[t].live then
    return false;
  endif;
  return Aborting(t) | (host[t].answered & FIX_TX_DROP_ANSWERED);
end;

function CommandsHeld(): boolean;
begin
  return slots[0].state = SlotQueued | slots[1].state = SlotQueued;
end;

function IsScsi(k: Kind): boolean;
begin
  return k != KindQuery;
end;

function ReportedHead(): SqPtr;
var head: SqPtr;
begin
  if !FIX_SQ_HEAD then
    return sq_fetch;
  endif;
  head := sq_alloc;
  while head != sq_fetch & sq_read[head % SqDepth].state = ReadArrived do
    head := (head + 1) % (2 * SqDepth);
  endwhile;
  return head;
end;

function SqUsed(): SqPtr;
begin
  return (sq_tail + 2 * SqDepth - sq_sw_head) % (2 * SqDepth);
end;

function FreeSeq(s: Slot): boolean;
begin
  if !FIX_TM_SEQUENCE then
    return true;
  endif;
  return !slots[s].stale[0] | !slots[s].stale[1];
end;

-- Without the sequence rule the bit is still kept, as a ghost that only
-- the checks read.
procedure NextSeq(s: Slot);
begin
  if FIX_TM_SEQUENCE then
    if slots[s].stale[0] then
      slots[s].seq := 1;
    elsif slots[s].stale[1] then
      slots[s].seq := 0;
    else
      slots[s].seq := 1 - slots[s].seq;
    endif;
  else
    slots[s].seq := 1 - slots[s].seq;
  endif;
end;

-- Walk of one slot over the table, done in one step at this level.
procedure Walk(s: Slot; f: Func; target: Tag; lun: Lun);
begin
  for t: Tag do
    if host[t].live & !host[t].answered then
      switch f
      case FnAbort, FnQuery:
        if t = target then
          host[t].scope[s] := true;
        endif;
      case FnLuReset:
        if host[t].sent & host[t].lun = lun
           & (IsScsi(host[t].kind) | !FIX_SCSI_SCOPE) then
          host[t].scope[s] := true;
        endif;
      case FnTgtReset:
        if host[t].sent then
          host[t].scope[s] := true;
        endif;
      endswitch;
    endif;
  endfor;
  slots[s].func := f;
  if f = FnAbort | f = FnQuery then
    slots[s].target := target;
  endif;
  if f = FnLuReset then
    slots[s].lun := lun;
  endif;
  slots[s].state := SlotQueued;
  NextSeq(s);
end;

procedure ReleaseScope(s: Slot);
begin
  for t: Tag do
    if host[t].live then
      if host[t].scope[s] then
        host[t].scope[s] := false;
        if !Aborting(t) & slots[s].func != FnQuery & !host[t].answered then
          -- lost traffic means the device waits for data that never comes
          host[t].expired := host[t].lost;
        endif;
      endif;
    endif;
  endfor;
end;

procedure AnswerScope(s: Slot);
begin
  for t: Tag do
    if host[t].live then
      if host[t].scope[s] then
        if !host[t].answered & slots[s].func != FnQuery then
          host[t].answered := true;
          host[t].expired := false;
        endif;
        host[t].scope[s] := false;
      endif;
    endif;
  endfor;
end;

procedure EndSlot(s: Slot);
begin
  slots[s].state := SlotIdle;
  undefine slots[s].func;
  undefine slots[s].target;
  undefine slots[s].lun;
  if s = 1 then
    undefine slots[s].step;
    undefine slots[s].tag;
    undefine slots[s].tag_freed;
  endif;
end;

procedure DeviceLost();
begin
  for t: Tag do
    if host[t].live then
      if !host[t].answered then
        host[t].answered := true;
      endif;
      host[t].expired := false;
      if FIX_TM_TIMEOUT then
        host[t].scope[0] := false;
        host[t].scope[1] := false;
      else
        host[t].scope[1] := false;
      endif;
    endif;
  endfor;
  if FIX_TM_TIMEOUT then
    EndSlot(0);
    slots[0].stale[0] := false;
    slots[0].stale[1] := false;
  endif;
  EndSlot(1);
  slots[1].stale[0] := false;
  slots[1].stale[1] := false;
  fatal := true;
end;

-- Escalation ladder after a failed, rejected or timed-out step. Whether the
-- escalated tag is still open is read before its scope is released.
procedure EscalationFailed();
var still_open: boolean;
var t: Tag;
var step: Step;
begin
  t := slots[1].tag;
  step := slots[1].step;
  still_open := false;
  if host[t].live then
    still_open := host[t].scope[1] & !host[t].answered;
  endif;
  ReleaseScope(1);
  if FIX_ESC_STEP & !still_open then
    EndSlot(1);
    return;
  endif;
  assert !slots[1].tag_freed & host[t].live "escalation stepped up for a freed tag";
  assert !host[t].answered "escalation stepped up for an answered tag";
  if step = StepTgtReset | !FreeSeq(1) then
    DeviceLost();
  elsif step = StepAbort & IsScsi(host[t].kind) then
    slots[1].step := StepLuReset;
    Walk(1, FnLuReset, t, host[t].lun);
  else
    slots[1].step := StepTgtReset;
    Walk(1, FnTgtReset, t, host[t].lun);
  endif;
end;

-- Slot result: good is FUNCTION COMPLETE or SUCCEEDED.
procedure SlotResult(s: Slot; good: boolean);
begin
  if good & slots[s].func != FnQuery then
    AnswerScope(s);
    EndSlot(s);
  elsif s = 1 & !good then
    EscalationFailed();
  else
    ReleaseScope(s);
    EndSlot(s);
  endif;
end;

procedure FreeTag(t: Tag);
begin
  if tx_cmd[t].pending then
    tx_cmd[t].stale := true;
  endif;
  if list_read[t].pending then
    list_read[t].stale := true;
  endif;
  if slots[1].state != SlotIdle then
    if slots[1].tag = t then
      slots[1].tag_freed := true;
    endif;
  endif;
  undefine host[t];
  host[t].live := false;
end;

-- DEVICE HELPERS
procedure DeviceAbort(t: Tag);
begin
  undefine device[t];
  device[t].state := TaskIdle;
end;

-- The engine's messages reach the device at once. Delaying them adds no
-- behaviour, because the device acts on nothing it has not yet received and
-- the engine sees nothing the device does until it arrives on the link.
procedure DeviceTakes(m: Msg; outcome: TmOutcome; lose: boolean);
var t: Tag;
var s: Slot;
begin
  switch m.mtype
  case MsgCommand:
    t := m.tag;
    assert device[t].state = TaskIdle "command for a tag the device still runs";
    device[t].state := TaskActive;
    device[t].kind := m.kind;
    device[t].lun := m.lun;
    if m.kind = KindRead then
      device[t].data_in := 1;
    elsif m.kind = KindWrite then
      device[t].granted := 0;
      for u: Segment do
        device[t].received[u] := false;
        device[t].open[u] := false;
      endfor;
    endif;
  case MsgDataOut:
    t := m.tag;
    if device[t].state = TaskIdle then
      -- crossed the task's final answer on the link
      assert !m.after_answer "Data Out sent after the engine saw the answer";
    else
      assert device[t].kind = KindWrite "Data Out for a read";
      assert device[t].open[m.offset] "Data Out outside a grant or sent twice";
      device[t].open[m.offset] := false;
      device[t].received[m.offset] := true;
    endif;
  case MsgTmReq:
    -- A request takes effect when the device takes it, and its answer
    -- follows later. A device with an answer still owed on this slot, or
    -- one that loses the request, never answers it.
    s := m.tag;
    if lose | device_tm[s].valid then
      return;
    endif;
    device_tm[s].valid := true;
    device_tm[s].seq := m.seq;
    device_tm[s].outcome := outcome;
    if outcome = TmGood then
      switch m.func
      case FnAbort:
        if device[m.target].state = TaskActive then
          if IsScsi(device[m.target].kind) then
            DeviceAbort(m.target);
          endif;
        endif;
      case FnLuReset:
        for d: Tag do
          if device[d].state = TaskActive then
            if IsScsi(device[d].kind) & device[d].lun = m.lun then
              DeviceAbort(d);
            endif;
          endif;
        endfor;
      case FnTgtReset:
        for d: Tag do
          DeviceAbort(d);
        endfor;
      case FnQuery:
      endswitch;
    endif;
  else
    error "device received a device message";
  endswitch;
end;

function DeviceRoom(): boolean;
begin
  return HasRoom(to_host);
end;

-- START STATE
startstate
begin
  for t: Tag do
    undefine host[t];
    host[t].live := false;
    tx_cmd[t].pending := false;
    tx_cmd[t].stale := false;
    list_read[t].pending := false;
    list_read[t].stale := false;
    undefine device[t];
    device[t].state := TaskIdle;
  endfor;
  for s: Slot do
    undefine device_tm[s];
    device_tm[s].valid := false;
  endfor;
  undefine grants;
  grant_count := 0;
  for s: Slot do
    undefine slots[s];
    slots[s].state := SlotIdle;
    slots[s].seq := 0;
    slots[s].stale[0] := false;
    slots[s].stale[1] := false;
  endfor;
  fatal := false;
  finished := false;
  allocs_left := AllocBudget;
  doorbells_left := DoorbellBudget;
  undefine to_host;
  to_host.count := 0;
  stray_used := false;
  for i: SqIdx do
    sq_entry_gen[i] := false;
    undefine sq_read[i];
    sq_read[i].state := ReadNone;
  endfor;
  sq_tail := 0;
  sq_sw_head := 0;
  sq_fetch := 0;
  sq_alloc := 0;
end;

-- SOFTWARE AND FETCHER
rule "software writes a descriptor"
  SQ_FRONT_END & SqUsed() < SqDepth
==>
begin
  sq_entry_gen[sq_tail % SqDepth] := !sq_entry_gen[sq_tail % SqDepth];
  sq_tail := (sq_tail + 1) % (2 * SqDepth);
end;

rule "fetcher issues a descriptor read"
  !fatal & sq_fetch != sq_tail & sq_read[sq_fetch % SqDepth].state = ReadNone
==>
begin
  sq_read[sq_fetch % SqDepth].state := ReadIssued;
  sq_read[sq_fetch % SqDepth].gen := sq_entry_gen[sq_fetch % SqDepth];
  sq_fetch := (sq_fetch + 1) % (2 * SqDepth);
end;

ruleset i: SqIdx do
  rule "descriptor read returns"
    sq_read[i].state = ReadIssued
  ==>
  begin
    assert sq_read[i].gen = sq_entry_gen[i]
      "descriptor overwritten by software before its read returned";
    sq_read[i].state := ReadArrived;
    undefine sq_read[i].gen;
  endrule;
endruleset;

-- ALLOCATION
ruleset t: Tag; k: Kind; l: Lun do
  rule "allocate tag"
    !fatal & !host[t].live & (k != KindRead | READS) & allocs_left > 0
    & (!SQ_FRONT_END | (sq_alloc != sq_fetch
                         & sq_read[sq_alloc % SqDepth].state = ReadArrived))
  ==>
  begin
    assert device[t].state = TaskIdle & !LinkNamesTag(to_host, t)
      "tag reused while the device may still send for it";
    assert !tx_cmd[t].pending & !list_read[t].pending
      "tag reused while the transmit builder or a list read still holds it";
    if SQ_FRONT_END then
      sq_read[sq_alloc % SqDepth].state := ReadNone;
      sq_alloc := (sq_alloc + 1) % (2 * SqDepth);
    endif;
    allocs_left := allocs_left - 1;

    host[t].live := true;
    host[t].kind := k;
    host[t].lun := l;
    host[t].sent := false;
    host[t].answered := false;
    host[t].expired := false;
    host[t].lost := false;
    host[t].scope[0] := false;
    host[t].scope[1] := false;
    host[t].grants := 0;
    host[t].next_grant := 0;
    if k = KindQuery then
      tx_cmd[t].pending := true;
    else
      list_read[t].pending := true;
    endif;
  endrule;
endruleset;

-- DMA
ruleset t: Tag do
  rule "list read returns"
    list_read[t].pending
  ==>
  begin
    assert !list_read[t].stale "list read returned into a reused tag";
    list_read[t].pending := false;
    tx_cmd[t].pending := true;
  endrule;

endruleset;

-- TRANSMIT BUILDER
ruleset t: Tag do
  rule "send Command"
    tx_cmd[t].pending & !fatal & !CommandsHeld()
    & !DropCommand(t)
  ==>
  var m: Msg;
  begin
    assert !tx_cmd[t].stale "command of a freed tag sent for its new owner";
    assert !host[t].answered "command sent for an answered tag";
    undefine m;
    m.mtype := MsgCommand;
    m.tag := t;
    m.kind := host[t].kind;
    m.lun := host[t].lun;
    DeviceTakes(m, TmGood, false);
    host[t].sent := true;
    tx_cmd[t].pending := false;
  endrule;

  rule "drop unsent Command"
    tx_cmd[t].pending & (fatal | DropCommand(t))
  ==>
  begin
    if host[t].live & !tx_cmd[t].stale & Aborting(t) then
      host[t].lost := true;
    endif;
    tx_cmd[t].pending := false;
    tx_cmd[t].stale := false;
  endrule;
endruleset;

ruleset s: Slot; outcome: TmOutcome; lose: boolean do
  rule "send TM request"
    slots[s].state = SlotQueued & (outcome = TmGood | !lose)
  ==>
  var m: Msg;
  begin
    undefine m;
    m.mtype := MsgTmReq;
    m.tag := SlotNumber(s);
    m.seq := slots[s].seq;
    m.func := slots[s].func;
    if slots[s].func = FnAbort | slots[s].func = FnQuery then
      m.target := slots[s].target;
    endif;
    if slots[s].func = FnLuReset then
      m.lun := slots[s].lun;
    endif;
    DeviceTakes(m, outcome, lose);
    slots[s].state := SlotSent;
  endrule;
endruleset;

rule "send Data Out segment"
  grant_count > 0 & !fatal
  & !Aborting(grants[0].tag)
  & (!host[grants[0].tag].answered | !FIX_GRANT_DISCARD)
==>
var m: Msg;
var t: Tag;
begin
  t := grants[0].tag;
  undefine m;
  m.mtype := MsgDataOut;
  m.tag := t;
  m.offset := grants[0].offset + grants[0].done;
  m.after_answer := host[t].answered;
  DeviceTakes(m, TmGood, false);
  grants[0].done := grants[0].done + 1;
  if grants[0].done = grants[0].length then
    host[t].grants := host[t].grants - 1;
    for i: GrantIdx do
      if i + 1 < grant_count then
        grants[i] := grants[i + 1];
      endif;
    endfor;
    grant_count := grant_count - 1;
    undefine grants[grant_count];
  endif;
end;

rule "discard grant"
  grant_count > 0
  & (fatal | Aborting(grants[0].tag)
     | (host[grants[0].tag].answered & FIX_GRANT_DISCARD))
==>
var t: Tag;
begin
  t := grants[0].tag;
  if Aborting(t) then
    host[t].lost := true;
  endif;
  host[t].grants := host[t].grants - 1;
  for i: GrantIdx do
    if i + 1 < grant_count then
      grants[i] := grants[i + 1];
    endif;
  endfor;
  grant_count := grant_count - 1;
  undefine grants[grant_count];
end;

-- RECEIVE PARSER
-- Traffic for a tag that is not live or already answered is late. With a
-- correct device it can only follow a device-lost verdict.
procedure Late(m: Msg);
begin
  if fatal then
    return;
  endif;
  if !isundefined(m.stray) then
    return;
  endif;
  error "device traffic for a tag that is not live or already answered";
end;

function TmMatches(m: Msg; s: Slot): boolean;
begin
  if slots[s].state != SlotSent then
    return false;
  endif;
  return !FIX_TM_SEQUENCE | m.seq = slots[s].seq;
end;

procedure TmAnswer(m: Msg; good: boolean);
var s: Slot;
begin
  s := m.tag;
  if fatal then
    return;
  endif;
  if TmMatches(m, s) then
    assert m.seq = slots[s].seq "TM answer applied to a later request on its slot";
    SlotResult(s, good);
  elsif FIX_TM_SEQUENCE & slots[s].stale[m.seq] then
    slots[s].stale[m.seq] := false;
  elsif !FIX_TM_SEQUENCE & slots[s].state != SlotSent then
    -- dropped as late, the request it answers has timed out
  else
    error "TM answer for a slot that has no such request";
  endif;
end;

procedure CommandAnswer(m: Msg; t: Tag);
begin
  if !host[t].live then
    Late(m);
  elsif host[t].answered then
    Late(m);
  else
    host[t].answered := true;
    host[t].expired := false;
  endif;
end;

rule "receive"
  to_host.count > 0
  & (to_host.msg[0].mtype != MsgRtt | grant_count < NumGrants)
==>
var m: Msg;
var t: Tag;
var g: Grant;
begin
  m := to_host.msg[0];
  Pop(to_host);
  t := m.tag;
  switch m.mtype
  case MsgDataIn:
    if !host[t].live then
      Late(m);
    elsif host[t].answered then
      Late(m);
    else
      assert host[t].kind = KindRead "unexpected Data In";
    endif;
  case MsgRtt:
    if !host[t].live then
      Late(m);
    elsif host[t].answered then
      Late(m);
    elsif Aborting(t) | host[t].lost then
      -- after one dropped grant the offsets no longer line up
      host[t].lost := true;
    else
      assert host[t].kind = KindWrite & m.offset = host[t].next_grant
             & host[t].grants < GrantLimit
        "unexpected RTT";
      host[t].next_grant := m.offset + m.length;
      host[t].grants := host[t].grants + 1;
      g.tag := t;
      g.offset := m.offset;
      g.length := m.length;
      g.done := 0;
      grants[grant_count] := g;
      grant_count := grant_count + 1;
    endif;
  case MsgResponse:
    if host[t].live & FIX_ANSWER_KIND then
      if host[t].kind = KindQuery then
        return;
      endif;
    endif;
    CommandAnswer(m, t);
  case MsgQueryResp:
    if host[t].live & FIX_ANSWER_KIND then
      if host[t].kind != KindQuery then
        return;
      endif;
    endif;
    CommandAnswer(m, t);
  case MsgReject:
    if m.rejected_tm & FIX_TM_REJECT then
      TmAnswer(m, false);
    else
      CommandAnswer(m, t);
    endif;
  case MsgTmResp:
    TmAnswer(m, m.good);
  else
    error "host received a host message";
  endswitch;
end;

-- RETIRE AND COMPLETION
ruleset t: Tag do
  rule "retire and complete"
    host[t].live & host[t].answered & host[t].grants = 0
    & !Scoped(t)
    & (!FIX_RETIRE_HOLD | (!tx_cmd[t].pending & !list_read[t].pending))
  ==>
  begin
    if SQ_FRONT_END then
      sq_sw_head := ReportedHead();
    endif;
    FreeTag(t);
  endrule;
endruleset;

-- TIMEOUTS AND ESCALATION
ruleset t: Tag do
  rule "command timeout"
    ESCALATION & host[t].live & !host[t].answered & !host[t].expired & !fatal
  ==>
  begin
    host[t].expired := true;
  endrule;

  rule "escalation picks an expired tag"
    slots[1].state = SlotIdle & !fatal & host[t].live & host[t].expired
    & !host[t].answered
  ==>
  begin
    if !FreeSeq(1) then
      DeviceLost();
      return;
    endif;
    slots[1].tag := t;
    slots[1].tag_freed := false;
    host[t].expired := false;
    if IsScsi(host[t].kind) | !FIX_SCSI_SCOPE then
      slots[1].step := StepAbort;
      Walk(1, FnAbort, t, host[t].lun);
    else
      slots[1].step := StepTgtReset;
      Walk(1, FnTgtReset, t, host[t].lun);
    endif;
  endrule;
endruleset;

ruleset s: Slot do
  rule "TM request timeout"
    slots[s].state = SlotSent & !fatal & (s = 1 | FIX_TM_TIMEOUT)
  ==>
  begin
    if FIX_TM_SEQUENCE then
      slots[s].stale[slots[s].seq] := true;
    endif;
    SlotResult(s, false);
  endrule;
endruleset;

-- SOFTWARE TASK MANAGEMENT (slot 0)
ruleset t: Tag; f: Func do
  rule "software TM doorbell on a tag"
    SOFTWARE_TM & slots[0].state = SlotIdle & !fatal & FreeSeq(0)
    & doorbells_left > 0
    & (f = FnAbort | f = FnQuery)
    & host[t].live & !host[t].answered
    & (IsScsi(host[t].kind) | !FIX_SCSI_SCOPE)
  ==>
  begin
    doorbells_left := doorbells_left - 1;
    Walk(0, f, t, host[t].lun);
  endrule;
endruleset;

ruleset l: Lun do
  rule "software LU reset doorbell"
    SOFTWARE_TM & slots[0].state = SlotIdle & !fatal & FreeSeq(0)
    & doorbells_left > 0
  ==>
  var any: Tag;
  begin
    any := 0;
    doorbells_left := doorbells_left - 1;
    Walk(0, FnLuReset, any, l);
  endrule;
endruleset;

-- DEVICE
ruleset s: Slot do
  rule "device answers a TM request"
    device_tm[s].valid & DeviceRoom()
  ==>
  var a: Msg;
  begin
    undefine a;
    a.tag := SlotNumber(s);
    a.seq := device_tm[s].seq;
    if device_tm[s].outcome = TmReject then
      a.mtype := MsgReject;
      a.rejected_tm := true;
    else
      a.mtype := MsgTmResp;
      a.good := device_tm[s].outcome = TmGood;
    endif;
    Push(to_host, a);
    undefine device_tm[s];
    device_tm[s].valid := false;
  endrule;
endruleset;

ruleset t: Tag do
  rule "device sends Data In"
    device[t].state = TaskActive & DeviceRoom()
    & device[t].kind = KindRead & device[t].data_in > 0
  ==>
  var a: Msg;
  begin
    undefine a;
    a.mtype := MsgDataIn;
    a.tag := t;
    Push(to_host, a);
    device[t].data_in := 0;
  endrule;

  rule "device sends an RTT for one segment"
    device[t].state = TaskActive & DeviceRoom()
    & device[t].kind = KindWrite & device[t].granted < WriteUnits
  ==>
  var a: Msg;
  begin
    undefine a;
    a.mtype := MsgRtt;
    a.tag := t;
    a.offset := device[t].granted;
    a.length := 1;
    Push(to_host, a);
    device[t].open[device[t].granted] := true;
    device[t].granted := device[t].granted + 1;
  endrule;

  rule "device sends an RTT for the whole write"
    device[t].state = TaskActive & DeviceRoom() & WriteUnits > 1
    & device[t].kind = KindWrite & device[t].granted = 0
  ==>
  var a: Msg;
  begin
    undefine a;
    a.mtype := MsgRtt;
    a.tag := t;
    a.offset := 0;
    a.length := WriteUnits;
    Push(to_host, a);
    for u: Segment do
      device[t].open[u] := true;
    endfor;
    device[t].granted := WriteUnits;
  endrule;

  rule "device sends the final Response"
    device[t].state = TaskActive & DeviceRoom()
    & ((device[t].kind = KindRead & device[t].data_in = 0)
       | (device[t].kind = KindWrite
          & forall u: Segment do device[t].received[u] endforall)
       | device[t].kind = KindQuery)
  ==>
  var a: Msg;
  begin
    undefine a;
    a.tag := t;
    if device[t].kind = KindQuery then
      a.mtype := MsgQueryResp;
    else
      a.mtype := MsgResponse;
    endif;
    Push(to_host, a);
    DeviceAbort(t);
  endrule;

  rule "device answers early with CHECK CONDITION"
    device[t].state = TaskActive & DeviceRoom()
    & device[t].kind != KindQuery
  ==>
  var a: Msg;
  begin
    undefine a;
    a.mtype := MsgResponse;
    a.tag := t;
    Push(to_host, a);
    DeviceAbort(t);
  endrule;

  rule "device sends one answer of the wrong kind"
    device[t].state = TaskActive & DeviceRoom() & !stray_used & STRAY
  ==>
  var a: Msg;
  begin
    undefine a;
    a.tag := t;
    a.stray := true;
    if device[t].kind = KindQuery then
      a.mtype := MsgResponse;
    else
      a.mtype := MsgQueryResp;
    endif;
    Push(to_host, a);
    stray_used := true;
  endrule;
endruleset;

-- After a device-lost verdict the engine stays halted until software
-- clears and sets enable, which the model does not cover.
rule "engine halted"
  fatal & forall t: Tag do !host[t].live endforall
==>
begin
  finished := !finished;
end;

-- Every run ends once its budgets are spent, and a run must end with
-- every tag retired and every slot idle.
rule "run finished"
  allocs_left = 0 & forall t: Tag do !host[t].live endforall
  & slots[0].state = SlotIdle & slots[1].state = SlotIdle
==>
begin
  finished := !finished;
end;

-- Without command timeouts an unanswered tag can only wait. The escalation
-- run checks that path, so here a run may also end with such tags, but never
-- with an answered tag left behind.
rule "run left to escalation"
  !ESCALATION
  & slots[0].state = SlotIdle & slots[1].state = SlotIdle
  & forall t: Tag do !host[t].live | !host[t].answered endforall
  & exists t: Tag do host[t].live endexists
==>
begin
  finished := !finished;
end;

-- PROPERTIES
function GrantsHeld(t: Tag): GrantCount;
begin
  if host[t].live then
    return host[t].grants;
  endif;
  return 0;
end;

invariant "grant table count matches per-tag counts"
  grant_count = GrantsHeld(0) + GrantsHeld(1);

invariant "busy slot has a defined function"
  forall s: Slot do
    slots[s].state = SlotIdle | !isundefined(slots[s].func)
  endforall;

liveness "every accepted command and TM request can finish"
  !CHECK_LIVENESS
  | (forall t: Tag do !host[t].live endforall
     & slots[0].state = SlotIdle & slots[1].state = SlotIdle);
