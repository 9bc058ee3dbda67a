const
  Last: 3;
  MaxGaps: 2;
  Contexts: 1;
  Retries: 1;
  Generations: 2;

  -- rules and assumptions that the counterexample copies turn off
  ProvisionalRule: true;
  HoldRule: true;
  RangeRule: true;
  LagRule: true;

  S0: 0;
  S1: 1;
  SX: 2;

type
  pos_t: 0..Last;
  msg_t: 0..Last-1;
  session_t: 0..2;
  feed_t: 0..2;
  line_t: scalarset(2);
  context_t: scalarset(Contexts);
  generation_t: 0..Generations-1;
  slot_t: 0..MaxGaps-1;
  slots_t: 0..MaxGaps;
  retry_t: 0..Retries;
  epoch_t: 0..1;
  mark_t: 0..2 * (Last + 1);

  tag_t: enum { NOTHING, TAG_S0, TAG_S1, TAG_BAD, TAG_RESIDUAL };
  fault_t: enum { CLEAN, BAD_SESSION, BAD_POSITION, TRUNCATED };
  gap_state_t: enum { WAITING, PENDING, REQUESTED, SNAPSHOT, LOST };
  kind_t: enum { FREE, RANGE, SNAP };
  phase_t: enum { UNSEEN, OPEN, CLOSED };

  gap_t: record
    lo: pos_t;
    hi: pos_t;
    state: gap_state_t;
    context: context_t;
  end;

  context_state_t: record
    kind: kind_t;
    generation: generation_t;
    epoch: epoch_t;
    lo: pos_t;
    hi: pos_t;
    retries: retry_t;
  end;

  request_t: record
    valid: boolean;
    kind: kind_t;
    session: session_t;
    lo: pos_t;
    hi: pos_t;
  end;

  response_t: record
    busy: boolean;
    live: boolean;
    context: context_t;
    generation: generation_t;
    session: session_t;
    position: pos_t;
    hi: pos_t;
    epoch: epoch_t;
  end;

  line_state_t: record
    feed: feed_t;
    next: pos_t;
    busy: boolean;
    session: session_t;
    position: pos_t;
    left: 0..2;
    fault: fault_t;
    provisional: array [msg_t] of boolean;
  end;

var
  -- environment
  timely: boolean;
  noisy: boolean;
  faults_left: 0..1;
  idle_beats: 0..1;
  lines: array [line_t] of line_state_t;
  server: array [context_t] of array [generation_t] of request_t;
  response: response_t;

  -- channel state in hfh_seq
  synced: boolean;
  current: session_t;
  previous: session_t;
  has_previous: boolean;
  epoch: epoch_t;
  E: pos_t;
  H: pos_t;
  gaps: array [slot_t] of gap_t;
  gap_count: slots_t;
  held: array [msg_t] of tag_t;

  -- session hold
  holding: boolean;
  pending: session_t;
  hold_line: line_t;
  hold_mark: mark_t;
  pending_held: array [msg_t] of boolean;
  pending_beat: boolean;
  pending_high: pos_t;

  -- hfh_recov
  contexts: array [context_t] of context_state_t;

  -- what subscribers saw, and what the lines showed
  phase: array [session_t] of phase_t;
  delivered_to: array [session_t] of pos_t;
  known: array [session_t] of pos_t;
  rest: boolean;

  -- lines that carried the current session since it became current
  shown: array [line_t] of boolean;

function TagOf(s: session_t): tag_t;
begin
  if s = S0 then return TAG_S0; end;
  if s = S1 then return TAG_S1; end;
  return TAG_BAD;
end;

function GapOf(p: pos_t): slots_t;
begin
  for i: slot_t do
    if i < gap_count then
      if gaps[i].lo <= p & p < gaps[i].hi then
        return i;
      end;
    end;
  end;
  return MaxGaps;
end;

function GapOfContext(c: context_t): slots_t;
begin
  for i: slot_t do
    if i < gap_count then
      if gaps[i].state = REQUESTED | gaps[i].state = SNAPSHOT then
        if gaps[i].context = c then
          return i;
        end;
      end;
    end;
  end;
  return MaxGaps;
end;

function SnapshotOutstanding(): boolean;
begin
  return exists c: context_t do contexts[c].kind = SNAP end;
end;

function AwaitingResponse(c: context_t): boolean;
begin
  return server[c][contexts[c].generation].valid
       | (response.busy & response.context = c & response.generation = contexts[c].generation);
end;

function Other(l: line_t): line_t;
begin
  for m: line_t do
    if m != l then
      return m;
    end;
  end;
  error "one line only";
end;

function Progress(l: line_t): mark_t;
begin
  return lines[l].feed * (Last + 1) + lines[l].next;
end;

-- in a timely run the hold window outlasts the skew between the lines
function CaughtUp(): boolean;
begin
  return forall l: line_t do !lines[l].busy & Progress(l) >= hold_mark end;
end;

-- a line that has not carried the current session yet may lag behind it, and starts no change
function Lagging(l: line_t): boolean;
begin
  return LagRule & !shown[l];
end;

function Done(): boolean;
begin
  return (forall l: line_t do lines[l].feed = 2 & !lines[l].busy end)
       & !response.busy
       & (forall c: context_t do
            contexts[c].kind = FREE & (forall n: generation_t do !server[c][n].valid end)
          end)
       & !holding
       & gap_count = 0;
end;

-- records on the lane output

procedure Deliver(p: pos_t; tag: tag_t);
begin
  assert synced "delivery before the channel synchronized";
  if tag = TAG_BAD then
    error "message of a corrupted frame delivered above H";
  end;
  assert tag = TagOf(current) | tag = TAG_RESIDUAL "message delivered under another session";
  assert p >= delivered_to[current] "position delivered twice";
  assert p = delivered_to[current] "positions skipped without a gap record";
  delivered_to[current] := p + 1;
end;

procedure EmitGap(lo: pos_t; hi: pos_t; closing: boolean);
begin
  assert lo < hi "empty gap record";
  assert lo = delivered_to[current] "gap record does not start at the next position";
  if timely & !noisy & !closing then
    error "gap record although every response came inside the timeout";
  end;
  delivered_to[current] := hi;
end;

procedure EmitSnapshot(lo: pos_t; q: msg_t);
begin
  assert lo = delivered_to[current] "snapshot does not start at the next position";
  assert q >= lo "snapshot replaces nothing";
  if timely & !noisy then
    error "snapshot although every response came inside the timeout";
  end;
  delivered_to[current] := q + 1;
end;

-- gap list

procedure Retire(c: context_t);
begin
  if response.busy then
    if response.context = c then
      response.live := false;
    end;
  end;
end;

procedure FreeContext(c: context_t);
begin
  Retire(c);
  contexts[c].kind := FREE;
  undefine contexts[c].epoch;
  undefine contexts[c].lo;
  undefine contexts[c].hi;
  undefine contexts[c].retries;
end;

procedure RemoveGap(i: slot_t);
begin
  if gaps[i].state = REQUESTED | gaps[i].state = SNAPSHOT then
    FreeContext(gaps[i].context);
  end;
  for j: slot_t do
    if j >= i & j + 1 < gap_count then
      gaps[j] := gaps[j + 1];
    end;
  end;
  gap_count := gap_count - 1;
  undefine gaps[gap_count];
end;

procedure InsertGap(i: slots_t; lo: pos_t; hi: pos_t; state: gap_state_t);
var j: slots_t;
begin
  assert gap_count < MaxGaps "gap list overflow";
  j := gap_count;
  while j > i do
    gaps[j] := gaps[j - 1];
    j := j - 1;
  end;
  undefine gaps[i];
  gaps[i].lo := lo;
  gaps[i].hi := hi;
  gaps[i].state := state;
  gap_count := gap_count + 1;
end;

-- open the positions from H up to p, extending a tail gap that still waits for recovery
procedure OpenAbove(p: pos_t; var ok: boolean);
begin
  ok := true;
  if gap_count > 0 then
    if gaps[gap_count - 1].hi = H
       & (gaps[gap_count - 1].state = WAITING
          | gaps[gap_count - 1].state = PENDING
          | gaps[gap_count - 1].state = REQUESTED) then
      if gaps[gap_count - 1].state = REQUESTED then
        cover "a requested gap grew" true;
      end;
      gaps[gap_count - 1].hi := p;
      return;
    end;
  end;
  if gap_count < MaxGaps then
    InsertGap(gap_count, H, p, WAITING);
  else
    ok := false;
  end;
end;

-- deliver from E, report a lost head gap, and at a session close report every gap
procedure Settle(closing: boolean);
var done: boolean;
begin
  done := false;
  while !done & E < H do
    if held[E] != NOTHING then
      Deliver(E, held[E]);
      held[E] := NOTHING;
      E := E + 1;
    else
      assert gap_count > 0 & gaps[0].lo = E "position between E and H neither held nor inside a gap";
      if gaps[0].state = LOST & !closing then
        cover "a lost gap reached the head" true;
      end;
      if gaps[0].state = LOST | closing then
        EmitGap(gaps[0].lo, gaps[0].hi, closing);
        E := gaps[0].hi;
        RemoveGap(0);
      else
        done := true;
      end;
    end;
  end;
end;

-- classify a message of the current session whose effects may apply now
procedure Place(p: msg_t; tag: tag_t);
var g: slots_t;
    state: gap_state_t;
    ok: boolean;
    t: tag_t;
begin
  t := tag;
  if t = TAG_BAD & (p < H | p = E) then
    t := TAG_RESIDUAL;
    cover "a corrupted position was taken cut-through" true;
  end;

  if p < E then
    return;
  end;

  if p < H then
    g := GapOf(p);
    if g = MaxGaps then
      return;
    end;
    if gaps[g].lo = p & gaps[g].hi = p + 1 then
      held[p] := t;
      RemoveGap(g);
    elsif gaps[g].lo = p then
      held[p] := t;
      gaps[g].lo := p + 1;
    elsif gaps[g].hi = p + 1 then
      held[p] := t;
      gaps[g].hi := p;
    elsif gap_count < MaxGaps then
      state := gaps[g].state;
      if state = REQUESTED | state = SNAPSHOT then
        state := PENDING;
      end;
      cover "a message split a gap" true;
      InsertGap(g + 1, p + 1, gaps[g].hi, state);
      gaps[g].hi := p;
      held[p] := t;
    end;
    return;
  end;

  if p > H then
    OpenAbove(p, ok);
    if !ok then
      return;
    end;
  end;
  held[p] := t;
  H := p + 1;
end;

procedure Beat(p: pos_t);
var ok: boolean;
begin
  if p > H then
    cover "a heartbeat opened a gap" true;
    OpenAbove(p, ok);
    if ok then
      H := p;
    end;
  end;
end;

-- hfh_recov

procedure Issue(c: context_t; kind: kind_t; g: slot_t; stored: boolean);
var n: generation_t;
    lo: pos_t;
    hi: pos_t;
begin
  if stored then
    lo := contexts[c].lo;
    hi := contexts[c].hi;
  else
    lo := gaps[g].lo;
    hi := gaps[g].hi;
  end;
  Retire(c);
  n := (contexts[c].generation + 1) % Generations;
  contexts[c].generation := n;
  contexts[c].kind := kind;
  contexts[c].epoch := epoch;
  contexts[c].lo := lo;
  contexts[c].hi := hi;
  server[c][n].valid := true;
  server[c][n].kind := kind;
  server[c][n].session := current;
  server[c][n].lo := lo;
  server[c][n].hi := hi;
  gaps[g].context := c;
  if kind = RANGE then
    gaps[g].state := REQUESTED;
  else
    gaps[g].state := SNAPSHOT;
  end;
end;

procedure GiveUp(c: context_t; g: slot_t);
begin
  gaps[g].state := LOST;
  undefine gaps[g].context;
  FreeContext(c);
end;

-- after a response or a timeout, read the gap's current range and ask again for what is missing
procedure Recheck(c: context_t; timeout: boolean);
var g: slots_t;
    r: retry_t;
begin
  g := GapOfContext(c);
  if g = MaxGaps then
    error "active context without a gap";
  end;
  r := contexts[c].retries;

  if contexts[c].kind = RANGE then
    if RangeRule & (gaps[g].lo != contexts[c].lo | gaps[g].hi != contexts[c].hi) then
      cover "a request was reissued for the current range" true;
      Issue(c, RANGE, g, false);
      contexts[c].retries := Retries;
    elsif !timeout then
      if RangeRule then
        error "response ended and left its gap unchanged";
      end;
    elsif r > 0 then
      Issue(c, RANGE, g, !RangeRule);
      contexts[c].retries := r - 1;
    elsif SnapshotOutstanding() then
      GiveUp(c, g);
    else
      Issue(c, SNAP, g, false);
      contexts[c].retries := Retries;
    end;
  else
    if !timeout then
      error "snapshot context saw a range response";
    end;
    if r > 0 then
      Issue(c, SNAP, g, false);
      contexts[c].retries := r - 1;
    else
      GiveUp(c, g);
    end;
  end;

  Settle(false);
end;

function Accepts(c: context_t; n: generation_t): boolean;
begin
  return contexts[c].kind = server[c][n].kind
       & contexts[c].generation = n
       & synced
       & server[c][n].session = current;
end;

procedure ApplySnapshot(c: context_t; q: msg_t);
var i: slots_t;
begin
  if GapOfContext(c) = MaxGaps then
    error "snapshot for a context without a gap";
  end;
  assert q >= E "snapshot below E";
  cover "a snapshot replaced a range" true;
  EmitSnapshot(E, q);
  for p: msg_t do
    if p <= q then
      held[p] := NOTHING;
    end;
  end;
  i := 0;
  while i < gap_count do
    if gaps[i].hi <= q + 1 then
      RemoveGap(i);
    else
      if gaps[i].lo <= q then
        gaps[i].lo := q + 1;
      end;
      i := i + 1;
    end;
  end;
  assert contexts[c].kind = FREE "snapshot context still active";
  E := q + 1;
  if H < E then
    H := E;
  end;
  Settle(false);
end;

-- sessions

procedure Sync(s: session_t; p: pos_t);
begin
  synced := true;
  current := s;
  has_previous := false;
  E := p;
  H := p;
  phase[s] := OPEN;
  delivered_to[s] := p;
  known[s] := p;
end;

procedure CloseSession();
begin
  if exists c: context_t do contexts[c].kind != FREE end then
    cover "the session changed with a request outstanding" true;
  end;
  Settle(true);
  assert E = H & gap_count = 0 "old session not closed in order";
  assert delivered_to[current] >= known[current]
    "position shown in the old session was neither delivered nor named by a gap record";
  phase[current] := CLOSED;
end;

procedure OpenSession(s: session_t);
begin
  assert phase[s] != CLOSED "closed session opened again";
  previous := current;
  has_previous := true;
  current := s;
  epoch := 1 - epoch;
  E := 0;
  H := 0;
  phase[s] := OPEN;
  delivered_to[s] := 0;
end;

procedure EndHold();
begin
  CloseSession();
  OpenSession(pending);
  for m: line_t do
    shown[m] := (m = hold_line);
  end;
  for p: msg_t do
    if pending_held[p] then
      Place(p, TagOf(current));
      pending_held[p] := false;
    end;
  end;
  if pending_beat then
    Beat(pending_high);
  end;
  holding := false;
  undefine pending;
  undefine hold_line;
  undefine hold_mark;
  pending_beat := false;
  undefine pending_high;
  Settle(false);
end;

procedure StartHold(l: line_t; s: session_t);
begin
  holding := true;
  pending := s;
  hold_line := l;
  hold_mark := Progress(l);
  if hold_mark < Progress(Other(l)) then
    hold_mark := Progress(Other(l));
  end;
  pending_beat := false;
end;

procedure HoldMessage(l: line_t; p: msg_t);
begin
  if ProvisionalRule then
    lines[l].provisional[p] := true;
  else
    pending_held[p] := true;
  end;
end;

procedure CurrentMessage(l: line_t; p: msg_t; tag: tag_t);
begin
  if ProvisionalRule & p >= H & p != E then
    lines[l].provisional[p] := true;
  else
    Place(p, tag);
    Settle(false);
  end;
end;

-- a message from line A or B as it is released by hfh_frame
procedure LineMessage(l: line_t; s: session_t; p: msg_t; tag: tag_t; intact: boolean);
begin
  if timely & intact then
    if phase[s] = CLOSED & p >= delivered_to[s] then
      error "intact message of a closed session was neither delivered nor named";
    end;
  end;

  if !synced then
    if ProvisionalRule then
      lines[l].provisional[p] := true;
    else
      Sync(s, p);
      Place(p, tag);
      Settle(false);
    end;
    return;
  end;

  if holding then
    if s = current then
      CurrentMessage(l, p, tag);
    elsif s = pending then
      if l != hold_line then
        cover "the other line ended the session hold" true;
        EndHold();
        CurrentMessage(l, p, tag);
      else
        HoldMessage(l, p);
      end;
    end;
    return;
  end;

  if s = current then
    CurrentMessage(l, p, tag);
  elsif has_previous & s = previous then
    cover "a lagging line message of the previous session was dropped" true;
    return;
  elsif ProvisionalRule then
    lines[l].provisional[p] := true;
  elsif Lagging(l) then
    return;
  elsif HoldRule then
    StartHold(l, s);
    pending_held[p] := true;
  else
    CloseSession();
    OpenSession(s);
    CurrentMessage(l, p, tag);
  end;
end;

-- a packet that closes without error applies its provisional effects
procedure CommitPacket(l: line_t);
var s: session_t;
    first: pos_t;
    found: boolean;
begin
  s := lines[l].session;

  if !synced then
    found := false;
    for p: msg_t do
      if !found & lines[l].provisional[p] then
        first := p;
        found := true;
      end;
    end;
    assert found "unsynchronized packet with nothing held";
    cover "a packet close synchronized the channel" true;
    Sync(s, first);
    for m: line_t do
      shown[m] := (m = l);
    end;
  end;

  if holding & s = pending then
    for p: msg_t do
      if lines[l].provisional[p] then
        pending_held[p] := true;
      end;
    end;
  elsif s = current then
    shown[l] := true;
    for p: msg_t do
      if lines[l].provisional[p] then
        Place(p, TagOf(s));
      end;
    end;
  elsif holding | (has_previous & s = previous) then
    -- stale
  elsif Lagging(l) then
    cover "a lagging line's packet of another session was dropped" true;
  elsif HoldRule then
    StartHold(l, s);
    for p: msg_t do
      if lines[l].provisional[p] then
        pending_held[p] := true;
      end;
    end;
  else
    CloseSession();
    OpenSession(s);
    for p: msg_t do
      if lines[l].provisional[p] then
        Place(p, TagOf(s));
      end;
    end;
  end;

  for p: msg_t do
    lines[l].provisional[p] := false;
  end;
  Settle(false);

  if phase[s] = OPEN | (holding & s = pending) then
    if known[s] < lines[l].position then
      known[s] := lines[l].position;
    end;
  end;
end;

procedure AbortPacket(l: line_t);
begin
  if exists p: msg_t do lines[l].provisional[p] end then
    cover "an aborted packet discarded provisional messages" true;
  end;
  for p: msg_t do
    lines[l].provisional[p] := false;
  end;
end;

procedure Heartbeat(l: line_t; s: session_t; p: pos_t);
begin
  if timely & phase[s] = CLOSED & p > delivered_to[s] then
    error "heartbeat of a closed session showed positions that were never delivered nor named";
  end;

  if !synced then
    Sync(s, p);
    for m: line_t do
      shown[m] := (m = l);
    end;
  elsif holding then
    if s = current then
      shown[l] := true;
      Beat(p);
    elsif s = pending then
      if l != hold_line then
        EndHold();
        shown[l] := true;
        Beat(p);
      else
        pending_beat := true;
        pending_high := p;
      end;
    end;
  elsif s = current then
    shown[l] := true;
    Beat(p);
  elsif has_previous & s = previous then
    -- stale
  elsif Lagging(l) then
    -- stale
  elsif HoldRule then
    StartHold(l, s);
    pending_beat := true;
    pending_high := p;
  else
    CloseSession();
    OpenSession(s);
    Beat(p);
  end;
  Settle(false);

  if phase[s] = OPEN | (holding & s = pending) then
    if known[s] < p then
      known[s] := p;
    end;
  end;
end;

-- a message of a recovery response, after hfh_recov accepted its header
procedure ResponseMessage(p: msg_t; tag: tag_t; e: epoch_t);
begin
  if !synced | e != epoch then
    cover "a response message of an older epoch was dropped" true;
    return;
  end;
  assert p < H "recovery message above H";
  Place(p, tag);
  Settle(false);
end;

-- hfh_frame releases the next message of the line's open packet
procedure Release(l: line_t);
var tag: tag_t;
begin
  if lines[l].fault = BAD_POSITION | lines[l].fault = BAD_SESSION then
    tag := TAG_BAD;
  else
    tag := TagOf(lines[l].session);
  end;
  LineMessage(l, lines[l].session, lines[l].position, tag, lines[l].fault = CLEAN);
  lines[l].position := lines[l].position + 1;
  lines[l].left := lines[l].left - 1;
  if lines[l].left = 0 & lines[l].fault = CLEAN then
    CommitPacket(l);
    lines[l].busy := false;
    undefine lines[l].session;
    undefine lines[l].position;
    undefine lines[l].left;
    undefine lines[l].fault;
  end;
end;

-- the next message of the response on line R
procedure Respond();
var c: context_t;
begin
  ResponseMessage(response.position, TagOf(response.session), response.epoch);
  response.position := response.position + 1;
  if response.position = response.hi then
    c := response.context;
    if response.live then
      assert contexts[c].kind = RANGE & contexts[c].generation = response.generation
             & contexts[c].epoch = response.epoch "live response with a stale header";
      Recheck(c, false);
    end;
    response.busy := false;
    undefine response.live;
    undefine response.context;
    undefine response.generation;
    undefine response.session;
    undefine response.position;
    undefine response.hi;
    undefine response.epoch;
  end;
end;

ruleset t: boolean do
ruleset n: boolean do
startstate "start"
begin
  timely := t;
  noisy := t & n;
  faults_left := (t & n ? 1 : 0);
  idle_beats := (t ? 1 : 0);
  rest := false;
  for l: line_t do
    shown[l] := false;
    lines[l].feed := 0;
    lines[l].next := 0;
    lines[l].busy := false;
    undefine lines[l].session;
    undefine lines[l].position;
    undefine lines[l].left;
    undefine lines[l].fault;
    for p: msg_t do
      lines[l].provisional[p] := false;
    end;
  end;
  for c: context_t do
    contexts[c].kind := FREE;
    contexts[c].generation := 0;
    undefine contexts[c].epoch;
    undefine contexts[c].lo;
    undefine contexts[c].hi;
    undefine contexts[c].retries;
    for n: generation_t do
      server[c][n].valid := false;
      undefine server[c][n].kind;
      undefine server[c][n].session;
      undefine server[c][n].lo;
      undefine server[c][n].hi;
    end;
  end;
  response.busy := false;
  undefine response.live;
  undefine response.context;
  undefine response.generation;
  undefine response.session;
  undefine response.position;
  undefine response.hi;
  undefine response.epoch;

  synced := false;
  undefine current;
  undefine previous;
  has_previous := false;
  epoch := 0;
  E := 0;
  H := 0;
  undefine gaps;
  gap_count := 0;
  for p: msg_t do
    held[p] := NOTHING;
    pending_held[p] := false;
  end;
  holding := false;
  undefine pending;
  undefine hold_line;
  undefine hold_mark;
  pending_beat := false;
  undefine pending_high;

  for s: session_t do
    phase[s] := UNSEEN;
    delivered_to[s] := 0;
    known[s] := 0;
  end;
end;
end;
end;

-- lines A and B

-- losses are folded into the next packet a line sends
ruleset l: line_t do

  ruleset skip: 0..Last - 1 do

    ruleset k: 1..2 do
      rule "line sends a packet"
        !lines[l].busy & lines[l].feed < 2 & lines[l].next + skip + k <= Last
      ==>
      begin
        lines[l].busy := true;
        lines[l].session := lines[l].feed;
        lines[l].position := lines[l].next + skip;
        lines[l].left := k;
        lines[l].fault := CLEAN;
        lines[l].next := lines[l].next + skip + k;
        Release(l);
      end;
    end;

    ruleset fault: fault_t do
      ruleset f: msg_t do
        rule "line sends a damaged packet"
          !lines[l].busy & lines[l].feed < 2 & lines[l].next + skip + 2 <= Last
          & faults_left > 0 & fault != CLEAN
          & (fault = BAD_POSITION -> f != lines[l].next + skip)
          & (fault != BAD_POSITION -> f = 0)
        ==>
        begin
          lines[l].busy := true;
          lines[l].session := (fault = BAD_SESSION) ? SX : lines[l].feed;
          lines[l].position := (fault = BAD_POSITION) ? f : lines[l].next + skip;
          lines[l].left := 1;
          lines[l].fault := fault;
          lines[l].next := lines[l].next + skip + 2;
          faults_left := 0;
          Release(l);
        end;
      end;
    end;

  end;

  ruleset skip: 0..Last - 1 do
    rule "line sends a heartbeat"
      !lines[l].busy & lines[l].feed < 2 & lines[l].next + skip < Last & idle_beats > 0
    ==>
    begin
      idle_beats := 0;
      lines[l].next := lines[l].next + skip;
      Heartbeat(l, lines[l].feed, lines[l].next);
    end;
  end;

  rule "line releases a message"
    lines[l].busy & lines[l].left > 0
  ==>
  begin
    Release(l);
  end;

  rule "line aborts its packet"
    lines[l].busy & lines[l].left = 0
  ==>
  begin
    assert lines[l].fault != CLEAN "clean packet left open";
    AbortPacket(l);
    lines[l].busy := false;
    undefine lines[l].session;
    undefine lines[l].position;
    undefine lines[l].left;
    undefine lines[l].fault;
  end;

  rule "line sends a heartbeat and moves to the next session"
    !lines[l].busy & lines[l].feed < 2
  ==>
  begin
    Heartbeat(l, lines[l].feed, Last);
    lines[l].feed := lines[l].feed + 1;
    lines[l].next := 0;
  end;

  rule "line moves to the next session without a heartbeat"
    !lines[l].busy & lines[l].feed < 2
  ==>
  begin
    lines[l].feed := lines[l].feed + 1;
    lines[l].next := 0;
  end;

end;

-- gap windows and request contexts

ruleset g: slot_t do

  rule "gap window expires"
    g < gap_count & gaps[g].state = WAITING
  ==>
  var found: boolean;
  begin
    gaps[g].state := PENDING;
    found := false;
    for c: context_t do
      if !found & contexts[c].kind = FREE then
        Issue(c, RANGE, g, false);
        contexts[c].retries := Retries;
        found := true;
      end;
    end;
  end;

  ruleset c: context_t do
    rule "context is allocated"
      g < gap_count & gaps[g].state = PENDING & contexts[c].kind = FREE
    ==>
    begin
      Issue(c, RANGE, g, false);
      contexts[c].retries := Retries;
    end;
  end;

end;

rule "session hold window expires"
  holding & (!timely | CaughtUp())
==>
begin
  cover "the session hold window expired" true;
  EndHold();
end;

-- recovery server and line R

ruleset c: context_t do

  rule "request times out"
    contexts[c].kind != FREE & (!timely | !AwaitingResponse(c))
  ==>
  begin
    Recheck(c, true);
  end;

  ruleset n: generation_t do

    rule "server starts a response"
      server[c][n].valid & server[c][n].kind = RANGE & !response.busy
    ==>
    begin
      if !Accepts(c, n) & contexts[c].kind != FREE then
        cover "a late response met its context in use again" true;
      end;
      if Accepts(c, n) then
        response.busy := true;
        response.live := true;
        response.context := c;
        response.generation := n;
        response.session := server[c][n].session;
        response.position := server[c][n].lo;
        response.hi := server[c][n].hi;
        response.epoch := contexts[c].epoch;
      end;
      server[c][n].valid := false;
      undefine server[c][n].kind;
      undefine server[c][n].session;
      undefine server[c][n].lo;
      undefine server[c][n].hi;
      if response.busy then
        Respond();
      end;
    end;

    ruleset q: msg_t do
      rule "server sends a snapshot"
        server[c][n].valid & server[c][n].kind = SNAP & !response.busy & q + 1 >= server[c][n].hi
      ==>
      begin
        if Accepts(c, n) then
          ApplySnapshot(c, q);
        end;
        server[c][n].valid := false;
        undefine server[c][n].kind;
        undefine server[c][n].session;
        undefine server[c][n].lo;
        undefine server[c][n].hi;
      end;
    end;

  end;

end;

rule "response message"
  response.busy
==>
begin
  Respond();
end;

rule "finished"
  Done()
==>
begin
  rest := !rest;
end;

-- properties

invariant "E never passes H"
  E <= H;

invariant "between E and H every position is held or inside a gap"
  forall p: msg_t do
    (p >= E & p < H -> (held[p] != NOTHING) != (GapOf(p) != MaxGaps))
    & (p < E | p >= H -> held[p] = NOTHING)
  end;

invariant "a settled channel has a gap at E"
  E < H -> (gap_count > 0 & gaps[0].lo = E & gaps[0].state != LOST);

invariant "gaps are sorted, disjoint and inside [E, H)"
  forall i: slot_t do
    i < gap_count ->
      (gaps[i].lo < gaps[i].hi & gaps[i].lo >= E & gaps[i].hi <= H
       & (i > 0 -> gaps[i - 1].hi <= gaps[i].lo))
  end;

invariant "a requested gap owns exactly one live context of the current epoch"
  forall i: slot_t do
    i < gap_count & (gaps[i].state = REQUESTED | gaps[i].state = SNAPSHOT) ->
      (contexts[gaps[i].context].kind = (gaps[i].state = REQUESTED ? RANGE : SNAP)
       & contexts[gaps[i].context].epoch = epoch
       & forall j: slot_t do
           (j < gap_count & j != i & (gaps[j].state = REQUESTED | gaps[j].state = SNAPSHOT))
             -> gaps[j].context != gaps[i].context
         end)
  end;

invariant "every live context belongs to a gap"
  forall c: context_t do
    contexts[c].kind != FREE -> GapOfContext(c) != MaxGaps
  end;

invariant "at most one snapshot per channel"
  forall c: context_t do
    forall d: context_t do
      (contexts[c].kind = SNAP & contexts[d].kind = SNAP) -> c = d
    end
  end;

invariant "a corrupted session never becomes current"
  synced -> current != SX;

invariant "provisional messages belong to an open packet"
  forall l: line_t do
    !lines[l].busy -> forall p: msg_t do !lines[l].provisional[p] end
  end;

invariant "a settled run shows every position it was shown"
  (Done() & synced) -> delivered_to[current] >= known[current];

liveness "every state can settle"
  Done();
