const
  Positions: 4;
  MaxGaps: 2;
  Cells: 3;
  Duplicates: 1;
  ShortChannel: 2;

  -- rules that the counterexample copies turn off
  ForwardHistory: true;
  ReportOnOutput: true;
  ClearAtTail: true;

type
  channel_t: scalarset(2);
  pos_t: 0..Positions;
  msg_t: 0..Positions - 1;
  slot_t: 0..MaxGaps - 1;
  slots_t: 0..MaxGaps;
  cell_t: scalarset(Cells);
  depth_t: 0..Cells;
  queue_index_t: 0..Cells - 1;

  kind_t: enum { MESSAGE, REPORT };
  verdict_t: enum { DROP, REFUSE, DELIVER, APPEND, HOLD, CLEARED, KEPT };
  owner_t: enum { FREE, RUN, DRAIN, OUTPUT };

  gap_t: record
    lo: pos_t;
    hi: pos_t;
  end;

  -- one entry of the channel state RAM
  state_t: record
    E: pos_t;
    H: pos_t;
    draining: boolean;
    count: slots_t;
    gaps: array [slot_t] of gap_t;
  end;

  stage_t: record
    valid: boolean;
    kind: kind_t;
    channel: channel_t;
    position: pos_t;
    state: state_t;
    verdict: verdict_t;
    run_lo: pos_t;
    run_hi: pos_t;
  end;

  history_t: record
    valid: boolean;
    channel: channel_t;
    state: state_t;
  end;

  cell_state_t: record
    owner: owner_t;
    channel: channel_t;
    position: msg_t;
  end;

  drain_out_t: record
    valid: boolean;
    cell: cell_t;
  end;

  report_t: record
    valid: boolean;
    last: msg_t;
  end;

var
  -- hfh_seq
  ram: array [channel_t] of state_t;
  arbiter_E: array [channel_t] of pos_t;
  read_stage: stage_t;
  classify_stage: stage_t;
  update_stage: stage_t;
  write_stage: stage_t;
  written_last: history_t;
  written_before: history_t;

  -- hfh_buf quota and cells, hfh_gap runs and drain lists
  available: depth_t;
  cells: array [cell_t] of cell_state_t;
  run_cell: array [channel_t] of array [msg_t] of cell_t;
  drain_list: array [channel_t] of array [queue_index_t] of cell_t;
  drain_length: array [channel_t] of depth_t;
  drain_out: drain_out_t;
  reports: array [channel_t] of report_t;

  -- message sources and what the lane output showed
  limit: array [channel_t] of pos_t;
  needed: array [channel_t] of array [msg_t] of boolean;
  in_flight: array [channel_t] of array [msg_t] of boolean;
  duplicates_left: 0..Duplicates;
  sent_to: array [channel_t] of pos_t;
  rest: boolean;
  progressed: boolean;

function GapOf(s: state_t; p: pos_t): slots_t;
begin
  for i: slot_t do
    if i < s.count then
      if s.gaps[i].lo <= p & p < s.gaps[i].hi then
        return i;
      end;
    end;
  end;
  return MaxGaps;
end;

function RunEnd(s: state_t): pos_t;
begin
  if s.count > 0 then
    return s.gaps[0].lo;
  end;
  return s.H;
end;

procedure RemoveGap(var s: state_t; i: slot_t);
begin
  for j: slot_t do
    if j >= i & j + 1 < s.count then
      s.gaps[j] := s.gaps[j + 1];
    end;
  end;
  s.count := s.count - 1;
  undefine s.gaps[s.count];
end;

procedure InsertGap(var s: state_t; i: slots_t; lo: pos_t; hi: pos_t);
var j: slots_t;
begin
  j := s.count;
  while j > i do
    s.gaps[j] := s.gaps[j - 1];
    j := j - 1;
  end;
  s.gaps[i].lo := lo;
  s.gaps[i].hi := hi;
  s.count := s.count + 1;
end;

procedure ClearStage(var st: stage_t);
begin
  undefine st;
  st.valid := false;
end;

function FreeCount(): depth_t;
var n: depth_t;
begin
  n := 0;
  for k: cell_t do
    if cells[k].owner = FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function Done(): boolean;
begin
  return (forall c: channel_t do
            (forall p: msg_t do !needed[c][p] end)
            & drain_length[c] = 0 & !reports[c].valid & !ram[c].draining
          end)
       & !read_stage.valid & !classify_stage.valid & !update_stage.valid & !write_stage.valid
       & !drain_out.valid;
end;

-- a read during a write returns the old data, so the two write-backs after the read are forwarded too
function Forwarded(): state_t;
var c: channel_t;
begin
  c := classify_stage.channel;
  if update_stage.valid then
    if update_stage.channel = c then
      return update_stage.state;
    end;
  end;
  if write_stage.valid then
    if write_stage.channel = c then
      return write_stage.state;
    end;
  end;
  if ForwardHistory then
    if written_last.valid then
      if written_last.channel = c then
        cover "forwarded from the write one cycle back" true;
        return written_last.state;
      end;
    end;
    if written_before.valid then
      if written_before.channel = c then
        cover "forwarded from the write two cycles back" true;
        return written_before.state;
      end;
    end;
  end;
  return classify_stage.state;
end;

-- the classify stage: verdict, new state and quota
procedure Classify(var st: stage_t; var granted: boolean);
var s: state_t;
    p: pos_t;
    g: slots_t;
begin
  s := Forwarded();
  p := st.position;
  granted := false;
  st.run_lo := 0;
  st.run_hi := 0;

  if st.kind = REPORT then
    if s.draining & (!ClearAtTail | p + 1 = s.E) then
      s.draining := false;
      st.verdict := CLEARED;
      progressed := true;
      assert drain_length[st.channel] = 0 "flag cleared with items on the drain list";
      if drain_out.valid then
        assert cells[drain_out.cell].channel != st.channel "flag cleared with an item in the output register";
      end;
    else
      if s.draining then
        cover "an append crossed the empty report" true;
      end;
      st.verdict := KEPT;
    end;
    st.state := s;
    return;
  end;

  if p < s.E then
    st.verdict := DROP;
  elsif p < s.H then
    g := GapOf(s, p);
    if g = MaxGaps then
      st.verdict := DROP;
    elsif p = s.E then
      assert g = 0 "E inside a gap other than the head";
      if s.draining then
        if available = 0 then
          st.verdict := REFUSE;
        else
          granted := true;
          st.verdict := APPEND;
        end;
      else
        st.verdict := DELIVER;
      end;
      if st.verdict != REFUSE then
        s.E := p + 1;
        s.gaps[0].lo := p + 1;
        if s.gaps[0].lo = s.gaps[0].hi then
          RemoveGap(s, 0);
          st.run_lo := s.E;
          st.run_hi := RunEnd(s);
          assert st.run_lo < st.run_hi "head gap closed with no run behind it";
          s.E := st.run_hi;
          if s.draining then
            cover "a run joined a drain already in progress" true;
          end;
          s.draining := true;
        end;
      end;
    elsif available = 0 then
      st.verdict := REFUSE;
      cover "quota refused a hold" true;
    elsif s.gaps[g].lo = p & s.gaps[g].hi = p + 1 then
      granted := true;
      st.verdict := HOLD;
      RemoveGap(s, g);
    elsif s.gaps[g].lo = p then
      granted := true;
      st.verdict := HOLD;
      s.gaps[g].lo := p + 1;
    elsif s.gaps[g].hi = p + 1 then
      granted := true;
      st.verdict := HOLD;
      s.gaps[g].hi := p;
    elsif s.count < MaxGaps then
      granted := true;
      st.verdict := HOLD;
      InsertGap(s, g + 1, p + 1, s.gaps[g].hi);
      s.gaps[g].hi := p;
    else
      st.verdict := REFUSE;
    end;
  elsif p = s.E then
    if !s.draining then
      st.verdict := DELIVER;
      s.E := p + 1;
      s.H := p + 1;
    elsif available = 0 then
      st.verdict := REFUSE;
    else
      granted := true;
      st.verdict := APPEND;
      s.E := p + 1;
      s.H := p + 1;
    end;
  elsif available = 0 then
    st.verdict := REFUSE;
  elsif p = s.H then
    granted := true;
    st.verdict := HOLD;
    s.H := p + 1;
  elsif s.count < MaxGaps then
    granted := true;
    st.verdict := HOLD;
    InsertGap(s, s.count, s.H, p);
    s.H := p + 1;
    if s.count = MaxGaps then
      cover "every gap slot in use" true;
    end;
  else
    st.verdict := REFUSE;
  end;

  st.state := s;
end;

-- hfh_gap executes the command of the update stage
procedure TakeCell(c: channel_t; p: msg_t; owner: owner_t; var cell: cell_t);
var found: boolean;
begin
  found := false;
  for k: cell_t do
    if !found & cells[k].owner = FREE then
      cell := k;
      found := true;
    end;
  end;
  assert found "quota granted a cell that the free list does not have";
  cells[cell].owner := owner;
  cells[cell].channel := c;
  cells[cell].position := p;
end;

procedure Enqueue(c: channel_t; k: cell_t);
begin
  assert drain_length[c] < Cells "drain list overflow";
  drain_list[c][drain_length[c]] := k;
  drain_length[c] := drain_length[c] + 1;
  cells[k].owner := DRAIN;
end;

procedure Execute(st: stage_t);
var c: channel_t;
    k: cell_t;
begin
  c := st.channel;
  if st.verdict = HOLD then
    TakeCell(c, st.position, RUN, k);
    assert isundefined(run_cell[c][st.position]) "position held twice";
    run_cell[c][st.position] := k;
  elsif st.verdict = APPEND then
    TakeCell(c, st.position, DRAIN, k);
    Enqueue(c, k);
  end;
  if st.run_lo < st.run_hi then
    for p: msg_t do
      if p >= st.run_lo & p < st.run_hi then
        assert !isundefined(run_cell[c][p]) "drained run is missing a cell";
        Enqueue(c, run_cell[c][p]);
        undefine run_cell[c][p];
      end;
    end;
  end;
end;

procedure Output(c: channel_t; p: msg_t);
begin
  assert p >= sent_to[c] "position sent twice on the lane output";
  assert p = sent_to[c] "lane output skipped a position";
  sent_to[c] := p + 1;
  progressed := true;
end;

-- one cycle of the lane
procedure Clock(port_valid: boolean; port_channel: channel_t; port_position: msg_t;
                drain_pick: channel_t; report_pick: channel_t; pause: boolean);
var next_classify: stage_t;
    granted: boolean;
    direct: boolean;
    arrival: stage_t;
    c: channel_t;
    k: cell_t;
    freed: depth_t;
begin
  progressed := false;

  -- classify
  next_classify := classify_stage;
  granted := false;
  if classify_stage.valid then
    Classify(next_classify, granted);
    c := next_classify.channel;
    if next_classify.kind = MESSAGE then
      in_flight[c][next_classify.position] := false;
      if next_classify.verdict = DELIVER | next_classify.verdict = APPEND | next_classify.verdict = HOLD then
        needed[c][next_classify.position] := false;
        progressed := true;
      end;
    end;
  end;

  -- hfh_gap command and direct output
  direct := false;
  if update_stage.valid then
    Execute(update_stage);
    if update_stage.verdict = DELIVER then
      Output(update_stage.channel, update_stage.position);
      direct := true;
    end;
  end;

  -- drain engine in cycles the pipeline leaves free
  freed := 0;
  if drain_out.valid & !direct & pause then
    cover "a drain paused for a backlogged ring" true;
  end;
  if drain_out.valid & !direct & !pause then
    k := drain_out.cell;
    c := cells[k].channel;
    Output(c, cells[k].position);
    if ReportOnOutput & drain_length[c] = 0 then
      if reports[c].valid then
        cover "a newer empty report replaced a waiting one" true;
      end;
      reports[c].valid := true;
      reports[c].last := cells[k].position;
    end;
    undefine cells[k];
    cells[k].owner := FREE;
    freed := 1;
    drain_out.valid := false;
    undefine drain_out.cell;
  end;
  if !drain_out.valid & drain_length[drain_pick] > 0 then
    k := drain_list[drain_pick][0];
    for i: queue_index_t do
      if i + 1 < drain_length[drain_pick] then
        drain_list[drain_pick][i] := drain_list[drain_pick][i + 1];
      end;
    end;
    drain_length[drain_pick] := drain_length[drain_pick] - 1;
    undefine drain_list[drain_pick][drain_length[drain_pick]];
    cells[k].owner := OUTPUT;
    drain_out.valid := true;
    drain_out.cell := k;
    if !ReportOnOutput & drain_length[drain_pick] = 0 then
      reports[drain_pick].valid := true;
      reports[drain_pick].last := cells[k].position;
    end;
  end;

  -- arbitration, ports first
  undefine arrival;
  arrival.valid := false;
  if port_valid then
    if port_position < arbiter_E[port_channel] then
      cover "arbiter dropped a duplicate" true;
    else
      arrival.valid := true;
      arrival.kind := MESSAGE;
      arrival.channel := port_channel;
      arrival.position := port_position;
      arrival.state := ram[port_channel];
      if needed[port_channel][port_position] then
        in_flight[port_channel][port_position] := true;
      end;
    end;
  end;
  if !arrival.valid & reports[report_pick].valid then
    arrival.valid := true;
    arrival.kind := REPORT;
    arrival.channel := report_pick;
    arrival.position := reports[report_pick].last;
    arrival.state := ram[report_pick];
    reports[report_pick].valid := false;
    undefine reports[report_pick].last;
  end;

  -- write back
  written_before := written_last;
  if write_stage.valid then
    ram[write_stage.channel] := write_stage.state;
    arbiter_E[write_stage.channel] := write_stage.state.E;
    written_last.valid := true;
    written_last.channel := write_stage.channel;
    written_last.state := write_stage.state;
  else
    undefine written_last;
    written_last.valid := false;
  end;

  -- quota settles after the cycle
  if granted then
    available := available - 1;
  end;
  available := available + freed;

  -- advance
  write_stage := update_stage;
  update_stage := next_classify;
  classify_stage := read_stage;
  read_stage := arrival;
end;

function Short(): channel_t;
var last: channel_t;
begin
  for c: channel_t do
    last := c;
  end;
  return last;
end;

startstate "idle"
begin
  for c: channel_t do
    ram[c].E := 0;
    ram[c].H := 0;
    ram[c].draining := false;
    ram[c].count := 0;
    undefine ram[c].gaps;
    arbiter_E[c] := 0;
    undefine run_cell[c];
    undefine drain_list[c];
    drain_length[c] := 0;
    reports[c].valid := false;
    undefine reports[c].last;
    sent_to[c] := 0;
  end;

  -- one channel sends all positions, the other only the first few
  for c: channel_t do
    limit[c] := (c = Short() ? ShortChannel : Positions);
    for p: msg_t do
      needed[c][p] := p < limit[c];
      in_flight[c][p] := false;
    end;
  end;
  ClearStage(read_stage);
  ClearStage(classify_stage);
  ClearStage(update_stage);
  ClearStage(write_stage);
  undefine written_last;
  written_last.valid := false;
  undefine written_before;
  written_before.valid := false;
  available := Cells;
  for k: cell_t do
    undefine cells[k];
    cells[k].owner := FREE;
  end;
  drain_out.valid := false;
  undefine drain_out.cell;
  duplicates_left := Duplicates;
  rest := false;
  progressed := false;
end;

-- copies from the other line arrive while the first copy's channel is still in the pipeline
function Busy(c: channel_t): boolean;
begin
  return (read_stage.valid & read_stage.channel = c)
       | (classify_stage.valid & classify_stage.channel = c)
       | (update_stage.valid & update_stage.channel = c)
       | (write_stage.valid & write_stage.channel = c);
end;

-- the choices of hfh_gap are only free among channels that have work
function PicksWork(drain_pick: channel_t; report_pick: channel_t): boolean;
begin
  return ((exists c: channel_t do drain_length[c] > 0 end) -> drain_length[drain_pick] > 0)
       & ((exists c: channel_t do reports[c].valid end) -> reports[report_pick].valid);
end;

-- a drain may pause in any free cycle while a subscribed ring is backlogged
ruleset pause: boolean do
ruleset drain_pick: channel_t do
  ruleset report_pick: channel_t do

    rule "idle port cycle"
      !Done() & PicksWork(drain_pick, report_pick) & (pause -> drain_out.valid)
    ==>
    begin
      Clock(false, drain_pick, 0, drain_pick, report_pick, pause);
    end;

    ruleset c: channel_t do
      ruleset p: msg_t do
        rule "port delivers a message"
          PicksWork(drain_pick, report_pick) & (pause -> drain_out.valid)
          & p < limit[c]
          & ((needed[c][p] & !in_flight[c][p]) | (!needed[c][p] & duplicates_left > 0 & Busy(c)))
        ==>
        begin
          if !needed[c][p] then
            duplicates_left := duplicates_left - 1;
          end;
          Clock(true, c, p, drain_pick, report_pick, pause);
        end;
      end;
    end;

  end;
end;
end;

rule "finished"
  Done()
==>
begin
  rest := !rest;
end;

invariant "every cell has exactly one owner"
  forall k: cell_t do
    (cells[k].owner = FREE
       -> ((forall c: channel_t do
              (forall p: msg_t do isundefined(run_cell[c][p]) | run_cell[c][p] != k end)
              & (forall i: queue_index_t do i >= drain_length[c] | drain_list[c][i] != k end)
            end)
           & (!drain_out.valid | drain_out.cell != k)))
    & (cells[k].owner = RUN
       -> (!isundefined(run_cell[cells[k].channel][cells[k].position])
           & run_cell[cells[k].channel][cells[k].position] = k))
    & (cells[k].owner = DRAIN
       -> exists i: queue_index_t do
            i < drain_length[cells[k].channel] & drain_list[cells[k].channel][i] = k
          end)
    & (cells[k].owner = OUTPUT -> (drain_out.valid & drain_out.cell = k))
  end;

invariant "run and drain entries point at cells they own"
  forall c: channel_t do
    (forall p: msg_t do
       isundefined(run_cell[c][p])
       | (cells[run_cell[c][p]].owner = RUN & cells[run_cell[c][p]].channel = c
          & cells[run_cell[c][p]].position = p)
     end)
    & (forall i: queue_index_t do
         i >= drain_length[c]
         | (cells[drain_list[c][i]].owner = DRAIN & cells[drain_list[c][i]].channel = c
            & (i > 0 -> cells[drain_list[c][i - 1]].position < cells[drain_list[c][i]].position))
       end)
  end;

invariant "free cells match the quota"
  available + ((update_stage.valid & (update_stage.verdict = HOLD | update_stage.verdict = APPEND)) ? 1 : 0)
    = FreeCount();

invariant "a channel that is not draining has nothing on its drain list"
  forall c: channel_t do
    !ram[c].draining & !(write_stage.valid & write_stage.channel = c)
    & !(update_stage.valid & update_stage.channel = c)
    -> drain_length[c] = 0
  end;

liveness "every state can make progress"
  Done() | progressed;
