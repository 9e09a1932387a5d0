const
  WAYS: 1;
  LINES: 2;
  MSHRS: 2;
  EB_ENTRIES: 2;
  TARGETS: 2;
  QUEUE_DEPTH: 2;
  QUOTA_0: 1;
  REQUESTS: 3;
  ENGINE_OPS: 1;
  RMW_WRITE_AFTER: 2;
  VICTIM_AFTER: 3;

type
  port_t: 0..1;
  line_t: scalarset(LINES);
  way_t: 0..WAYS-1;
  rank_t: 0..WAYS-1;
  mshr_t: scalarset(MSHRS);
  entry_t: scalarset(EB_ENTRIES);
  age_t: 0..EB_ENTRIES-1;
  lane_t: 0..1;
  bit_t: 0..1;
  data_t: array [lane_t] of bit_t;
  strobe_t: array [lane_t] of boolean;
  slot_t: 0..QUEUE_DEPTH-1;
  depth_t: 0..QUEUE_DEPTH;
  target_index_t: 0..TARGETS-1;
  target_count_t: 0..TARGETS;
  token_count_t: 0..MSHRS * TARGETS + 1;
  delay_t: 0..3;

  request_kind_t: enum { REQ_READ, REQ_WRITE };
  request_t: record
    kind: request_kind_t;
    line: line_t;
    strobe: strobe_t;
    value: bit_t;
  end;

  block_t: enum { BLOCK_NONE, BLOCK_MSHR_FULL, BLOCK_QUOTA, BLOCK_LINE, BLOCK_EB };

  queue_t: record
    request: array [slot_t] of request_t;
    count: depth_t;
    issued: depth_t;
    block: block_t;
    block_line: line_t;
  end;

  engine_kind_t: enum { ENG_CLEAN, ENG_PRELOAD };
  engine_t: record
    valid: boolean;
    kind: engine_kind_t;
    line: line_t;
    issued: boolean;
    decided: boolean;
    block: block_t;
    block_line: line_t;
  end;

  tag_entry_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
  end;
  row_t: record
    tag: array [way_t] of tag_entry_t;
    rank: array [way_t] of rank_t;
  end;

  source_t: enum { SRC_PORT, SRC_PASS, SRC_ENGINE };
  stage_t: record
    valid: boolean;
    source: source_t;
    port: port_t;
    position: slot_t;
    mshr: mshr_t;
    row: row_t;
    matched: boolean;
    match: mshr_t;
  end;

  last_action_t: enum { LAST_NONE, LAST_ALLOCATE, LAST_INSTALL };
  last_d_t: record
    action: last_action_t;
    mshr: mshr_t;
    line: line_t;
  end;

  data_write_t: record
    valid: boolean;
    delay: delay_t;
    way: way_t;
    data: data_t;
  end;

  victim_state_t: enum { VR_EMPTY, VR_COMING, VR_FULL };
  victim_register_t: record
    state: victim_state_t;
    delay: delay_t;
    entry: entry_t;
    data: data_t;
  end;

  mshr_state_t: enum { M_FREE, M_WAIT_R, M_WAIT_FORWARD, M_READY, M_PASS, M_RESPOND };
  target_kind_t: enum { TARGET_READ, TARGET_WRITE };
  target_t: record
    kind: target_kind_t;
    port: port_t;
  end;
  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    partition: port_t;
    data: data_t;
    written: strobe_t;
    entry: entry_t;
    count: target_count_t;
    target: array [target_index_t] of target_t;
    has_read: boolean;
    expect: data_t;
    pass_blocked: boolean;
  end;

  free_map_t: array [mshr_t] of boolean;
  used_map_t: array [port_t] of 0..MSHRS;

  issue_kind_t: enum { ISSUE_NONE, ISSUE_PORT_NEW, ISSUE_PORT_AGAIN, ISSUE_PASS, ISSUE_ENGINE_NEW, ISSUE_ENGINE_AGAIN };
  issue_t: record
    kind: issue_kind_t;
    port: port_t;
    mshr: mshr_t;
    request: request_t;
    line: line_t;
    engine_kind: engine_kind_t;
  end;

  eb_state_t: enum { E_FREE, E_RESERVED, E_VALID, E_DONE };
  eb_entry_t: record
    state: eb_state_t;
    line: line_t;
    data: data_t;
    age: age_t;
  end;

var
  queue: array [port_t] of queue_t;
  engine: engine_t;
  t_stage: stage_t;
  c_stage: stage_t;
  d_stage: stage_t;
  last_d: last_d_t;
  tags: row_t;
  data_ram: array [way_t] of data_t;
  merge_write: data_write_t;
  m_write: data_write_t;
  victim_register: victim_register_t;
  mshr: array [mshr_t] of mshr_entry_t;
  eb: array [entry_t] of eb_entry_t;
  memory: array [line_t] of data_t;
  reference: array [line_t] of data_t;
  outstanding: array [port_t] of token_count_t;
  requests_left: 0..REQUESTS;
  engine_left: 0..ENGINE_OPS;
  -- downstream inputs for the coming clock edge
  fill_return: boolean;
  fill_mshr: mshr_t;
  write_back: boolean;
  write_back_entry: entry_t;
  eb_grant: boolean;
  forward_grant: boolean;
  forward_mshr: mshr_t;

-- lookups

function row_hit(r: row_t; l: line_t): boolean;
begin
  return exists w: way_t do r.tag[w].valid & r.tag[w].line = l end;
end;

function row_way(r: row_t; l: line_t): way_t;
begin
  for w: way_t do
    if r.tag[w].valid & r.tag[w].line = l then return w; end;
  end;
  error "model: row_way without a hit";
end;

-- every way is in the mask here, as locks and masks are left to the message model
function row_victim(r: row_t): way_t;
var best: way_t;
begin
  for w: way_t do
    if !r.tag[w].valid then return w; end;
  end;
  best := 0;
  for w: way_t do
    if r.rank[w] > r.rank[best] then best := w; end;
  end;
  return best;
end;

function active(m: mshr_t): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].state != M_RESPOND;
end;

function line_held(l: line_t): boolean;
begin
  return exists m: mshr_t do active(m) & mshr[m].line = l end;
end;

function held_by(l: line_t): mshr_t;
begin
  for m: mshr_t do
    if active(m) & mshr[m].line = l then return m; end;
  end;
  error "model: held_by without a holder";
end;

function used(partition: port_t): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].state != M_FREE & mshr[m].partition = partition then n := n + 1; end;
  end;
  return n;
end;

function quota(partition: port_t): 0..MSHRS;
begin
  if partition = 0 then return QUOTA_0; else return MSHRS; end;
end;

function eb_available(): boolean;
begin
  return victim_register.state = VR_EMPTY & exists e: entry_t do eb[e].state = E_FREE end;
end;

function free_entry(): entry_t;
begin
  for e: entry_t do
    if eb[e].state = E_FREE then return e; end;
  end;
  error "model: free_entry without a free entry";
end;

function eb_match(l: line_t): boolean;
begin
  return exists e: entry_t do eb[e].state != E_FREE & eb[e].line = l end;
end;

function newest_entry(l: line_t): entry_t;
var best: entry_t;
    found: boolean;
begin
  found := false;
  undefine best;
  for e: entry_t do
    if eb[e].state != E_FREE & eb[e].line = l then
      if !found then
        best := e;
        found := true;
      elsif eb[e].age < eb[best].age then
        best := e;
      end;
    end;
  end;
  if !found then error "model: newest_entry without a match"; end;
  return best;
end;

function forward_waiters(e: entry_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_WAIT_FORWARD & mshr[m].entry = e end;
end;

function older_pending(e: entry_t): boolean;
begin
  return exists o: entry_t do
    o != e & (eb[o].state = E_RESERVED | eb[o].state = E_VALID)
    & eb[o].line = eb[e].line & eb[o].age > eb[e].age
  end;
end;

function full_strobe(s: strobe_t): boolean;
begin
  return forall i: lane_t do s[i] end;
end;

function blocked(why: block_t; l: line_t; partition: port_t): boolean;
begin
  switch why
  case BLOCK_NONE:
    return false;
  case BLOCK_MSHR_FULL:
    return !exists m: mshr_t do mshr[m].state = M_FREE end;
  case BLOCK_QUOTA:
    return used(partition) >= quota(partition);
  case BLOCK_LINE:
    -- early wake: the pass that releases the line is already ahead in the pipeline
    return line_held(l) & mshr[held_by(l)].state != M_PASS;
  case BLOCK_EB:
    return !eb_available();
  end;
  error "model: unknown block reason";
end;

function pass_eligible(m: mshr_t): boolean;
begin
  return mshr[m].state = M_READY & (!mshr[m].pass_blocked | eb_available());
end;

function any_pass_eligible(): boolean;
begin
  return exists m: mshr_t do pass_eligible(m) end;
end;

-- the data a way holds once its booked writes are done
function holds_reference(w: way_t): boolean;
begin
  if merge_write.valid & merge_write.way = w then return merge_write.data = reference[tags.tag[w].line]; end;
  if m_write.valid & m_write.way = w then return m_write.data = reference[tags.tag[w].line]; end;
  return data_ram[w] = reference[tags.tag[w].line];
end;

function tokens(p: port_t): token_count_t;
var n: token_count_t;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].state != M_FREE then
      for t: target_index_t do
        if t < mshr[m].count then
          if mshr[m].target[t].port = p then n := n + 1; end;
        end;
      end;
    end;
  end;
  return n;
end;

function pipeline_empty(): boolean;
begin
  return !t_stage.valid & !c_stage.valid & !d_stage.valid
       & !merge_write.valid & !m_write.valid & victim_register.state = VR_EMPTY;
end;

function quiescent(): boolean;
begin
  return (forall p: port_t do queue[p].count = 0 & outstanding[p] = 0 end)
       & !engine.valid & pipeline_empty()
       & (forall m: mshr_t do mshr[m].state = M_FREE end)
       & (forall e: entry_t do eb[e].state = E_FREE end);
end;

-- state updates

procedure touch(var r: row_t; w: way_t);
begin
  for v: way_t do
    if r.rank[v] < r.rank[w] then r.rank[v] := r.rank[v] + 1; end;
  end;
  r.rank[w] := 0;
end;

-- the new ranks are computed from the row that D holds and written whole into the state RAM
procedure update_ranks(w: way_t);
var r: row_t;
begin
  r := d_stage.row;
  touch(r, w);
  tags.rank := r.rank;
end;

function entry_changed(old: tag_entry_t; w: way_t): boolean;
begin
  if old.valid != tags.tag[w].valid then return true; end;
  if !old.valid then return false; end;
  return old.line != tags.tag[w].line | old.dirty != tags.tag[w].dirty;
end;

-- a younger request in T or C takes the tag entry and ranks written at D in this cycle
procedure forward_row(var s: stage_t; old: row_t);
begin
  if s.valid then
    for w: way_t do
      if entry_changed(old.tag[w], w) then s.row.tag[w] := tags.tag[w]; end;
    end;
    if old.rank != tags.rank then s.row.rank := tags.rank; end;
  end;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

procedure free_eb(e: entry_t);
begin
  for o: entry_t do
    if eb[o].state != E_FREE & eb[o].age > eb[e].age then eb[o].age := eb[o].age - 1; end;
  end;
  undefine eb[e];
  eb[e].state := E_FREE;
end;

-- the entry, its address and the victim register are reserved at D, and the data follows from E
procedure reserve_eb(l: line_t; d: data_t);
var e: entry_t;
begin
  e := free_entry();
  for o: entry_t do
    if eb[o].state != E_FREE then eb[o].age := eb[o].age + 1; end;
  end;
  eb[e].state := E_RESERVED;
  eb[e].line := l;
  undefine eb[e].data;
  eb[e].age := 0;
  victim_register.state := VR_COMING;
  victim_register.delay := VICTIM_AFTER;
  victim_register.entry := e;
  victim_register.data := d;
end;

procedure respond(p: port_t);
begin
  assert outstanding[p] > 0 "lost: response to a port without an outstanding request";
  outstanding[p] := outstanding[p] - 1;
end;

procedure add_target(m: mshr_t; kind: target_kind_t; p: port_t);
begin
  mshr[m].target[mshr[m].count].kind := kind;
  mshr[m].target[mshr[m].count].port := p;
  mshr[m].count := mshr[m].count + 1;
end;

procedure write_reference(r: request_t);
begin
  for i: lane_t do
    if r.strobe[i] then reference[r.line][i] := r.value; end;
  end;
end;

procedure fill_lanes(m: mshr_t; d: data_t);
begin
  for i: lane_t do
    if !mshr[m].written[i] then mshr[m].data[i] := d[i]; end;
  end;
end;

procedure kill(var s: stage_t; source: source_t; p: port_t);
begin
  if s.valid & s.source = source then
    if source != SRC_PORT | s.port = p then clear_stage(s); end;
  end;
end;

-- a reject kills the younger requests of its source in T and C, rewinds the queue and blocks it on a level
procedure reject(source: source_t; p: port_t; why: block_t; l: line_t);
begin
  kill(t_stage, source, p);
  kill(c_stage, source, p);
  if source = SRC_ENGINE then
    engine.issued := false;
    engine.decided := false;
    engine.block := why;
    if why = BLOCK_LINE then engine.block_line := l; else undefine engine.block_line; end;
  else
    queue[p].issued := 0;
    queue[p].block := why;
    if why = BLOCK_LINE then queue[p].block_line := l; else undefine queue[p].block_line; end;
  end;
end;

-- every accepted request owes its port one response
procedure accept(p: port_t);
begin
  outstanding[p] := outstanding[p] + 1;
  for i: slot_t do
    if i < QUEUE_DEPTH - 1 then queue[p].request[i] := queue[p].request[i + 1]; end;
  end;
  undefine queue[p].request[QUEUE_DEPTH - 1];
  queue[p].count := queue[p].count - 1;
  queue[p].issued := queue[p].issued - 1;
  if t_stage.valid & t_stage.source = SRC_PORT & t_stage.port = p then t_stage.position := t_stage.position - 1; end;
  if c_stage.valid & c_stage.source = SRC_PORT & c_stage.port = p then c_stage.position := c_stage.position - 1; end;
end;

function stage_line(s: stage_t): line_t;
begin
  switch s.source
  case SRC_PORT:
    return queue[s.port].request[s.position].line;
  case SRC_ENGINE:
    return engine.line;
  else
    return mshr[s.mshr].line;
  end;
end;

-- stage D, returning its outcome through var parameters
procedure d_port(booked: boolean; free_at_start: free_map_t; used_at_start: used_map_t;
                 var hold: boolean; var rejected: boolean; var tag_write: boolean;
                 var action: last_d_t; var ram_busy: boolean);
var p: port_t;
    r: request_t;
    w: way_t;
    m: mshr_t;
    e: entry_t;
    found: boolean;
begin
  p := d_stage.port;
  if d_stage.position != 0 then error "order: a request reached D ahead of an older one of its queue"; end;
  r := queue[p].request[0];

  if row_hit(d_stage.row, r.line) then
    w := row_way(d_stage.row, r.line);
    if booked then
      hold := true;
      return;
    end;
    ram_busy := true;
    if r.kind = REQ_READ then
      if data_ram[w] != reference[r.line] then error "data: a read hit returns the last write"; end;
    elsif full_strobe(r.strobe) then
      -- a full-word write is written at M, one cycle later
      m_write.valid := true;
      m_write.delay := 0;
      m_write.way := w;
      for i: lane_t do m_write.data[i] := r.value; end;
      write_reference(r);
    else
      -- a partial word is read now, merged at E and written three cycles later
      merge_write.valid := true;
      merge_write.delay := RMW_WRITE_AFTER - 1;
      merge_write.way := w;
      merge_write.data := data_ram[w];
      for i: lane_t do
        if r.strobe[i] then merge_write.data[i] := r.value; end;
      end;
      write_reference(r);
    end;
    if r.kind = REQ_WRITE & !tags.tag[w].dirty then
      tags.tag[w].dirty := true;
      tag_write := true;
    end;
    update_ranks(w);
    accept(p);
    respond(p);
    return;
  end;

  if d_stage.matched then
    m := d_stage.match;
    if mshr[m].state = M_PASS | mshr[m].count = TARGETS | (r.kind = REQ_WRITE & mshr[m].has_read) then
      rejected := true;
      reject(SRC_PORT, p, BLOCK_LINE, r.line);
      return;
    end;
    if r.kind = REQ_READ then
      if mshr[m].has_read then
        if mshr[m].expect != reference[r.line] then error "data: read targets of one entry expect one value"; end;
      else
        mshr[m].has_read := true;
        mshr[m].expect := reference[r.line];
      end;
      add_target(m, TARGET_READ, p);
    else
      for i: lane_t do
        if r.strobe[i] then
          mshr[m].data[i] := r.value;
          mshr[m].written[i] := true;
        end;
      end;
      write_reference(r);
      add_target(m, TARGET_WRITE, p);
    end;
    accept(p);
    return;
  end;

  found := false;
  undefine m;
  for x: mshr_t do
    if !found & free_at_start[x] then
      m := x;
      found := true;
    end;
  end;
  if !found then
    rejected := true;
    reject(SRC_PORT, p, BLOCK_MSHR_FULL, r.line);
    return;
  end;
  if used_at_start[p] >= quota(p) then
    rejected := true;
    reject(SRC_PORT, p, BLOCK_QUOTA, r.line);
    return;
  end;
  mshr[m].line := r.line;
  mshr[m].partition := p;
  mshr[m].count := 0;
  mshr[m].has_read := false;
  mshr[m].pass_blocked := false;
  for i: lane_t do mshr[m].written[i] := false; end;
  if r.kind = REQ_READ then
    mshr[m].has_read := true;
    mshr[m].expect := reference[r.line];
    add_target(m, TARGET_READ, p);
  else
    for i: lane_t do
      if r.strobe[i] then
        mshr[m].data[i] := r.value;
        mshr[m].written[i] := true;
      end;
    end;
    write_reference(r);
    add_target(m, TARGET_WRITE, p);
  end;
  -- the buffer lookup at D is against registered state, so a reservation made one cycle earlier is seen
  if r.kind = REQ_WRITE & full_strobe(r.strobe) then
    mshr[m].state := M_READY;
  elsif eb_match(r.line) then
    e := newest_entry(r.line);
    mshr[m].state := M_WAIT_FORWARD;
    mshr[m].entry := e;
  else
    mshr[m].state := M_WAIT_R;
  end;
  action.action := LAST_ALLOCATE;
  action.mshr := m;
  action.line := r.line;
  accept(p);
end;

procedure d_pass(booked: boolean; var hold: boolean; var tag_write: boolean;
                 var action: last_d_t; var ram_busy: boolean);
var m: mshr_t;
    v: way_t;
    dirty_victim: boolean;
begin
  m := d_stage.mshr;
  v := row_victim(d_stage.row);
  assert v = row_victim(tags) "lru: a fill evicts the least recently used way of the set as it stands at D";
  dirty_victim := d_stage.row.tag[v].valid & d_stage.row.tag[v].dirty;
  if booked then
    hold := true;
    return;
  end;
  if dirty_victim & !eb_available() then
    mshr[m].state := M_READY;
    mshr[m].pass_blocked := true;
    return;
  end;
  -- the victim way is read now and the line written at M, one cycle later
  ram_busy := true;
  if dirty_victim then reserve_eb(d_stage.row.tag[v].line, data_ram[v]); end;
  m_write.valid := true;
  m_write.delay := 0;
  m_write.way := v;
  m_write.data := mshr[m].data;
  tags.tag[v].valid := true;
  tags.tag[v].line := mshr[m].line;
  tags.tag[v].dirty := exists i: lane_t do mshr[m].written[i] end;
  update_ranks(v);
  tag_write := true;
  action.action := LAST_INSTALL;
  action.mshr := m;
  action.line := mshr[m].line;
  -- a preload's entry with no merged request is free at once
  if mshr[m].count = 0 then
    clear_mshr(m);
  else
    mshr[m].state := M_RESPOND;
    undefine mshr[m].line;
    undefine mshr[m].written;
    undefine mshr[m].entry;
    undefine mshr[m].pass_blocked;
  end;
end;

-- an engine operation reads the data RAM at D whether or not it uses the line, and a preload spends
-- its first cycle at D deciding
procedure d_engine(booked: boolean; free_at_start: free_map_t; var hold: boolean; var rejected: boolean;
                   var tag_write: boolean; var action: last_d_t; var ram_busy: boolean);
var l: line_t;
    w: way_t;
    m: mshr_t;
    e: entry_t;
    found: boolean;
begin
  l := engine.line;
  if booked then
    hold := true;
    return;
  end;
  ram_busy := true;
  if engine.kind = ENG_PRELOAD & !engine.decided then
    engine.decided := true;
    hold := true;
    return;
  end;
  if d_stage.matched then
    rejected := true;
    reject(SRC_ENGINE, 0, BLOCK_LINE, l);
    return;
  end;
  if engine.kind = ENG_CLEAN then
    if row_hit(d_stage.row, l) then
      w := row_way(d_stage.row, l);
      if d_stage.row.tag[w].dirty then
        if !eb_available() then
          rejected := true;
          reject(SRC_ENGINE, 0, BLOCK_EB, l);
          return;
        end;
        reserve_eb(l, data_ram[w]);
        tags.tag[w].dirty := false;
        tag_write := true;
      end;
    end;
  elsif row_hit(d_stage.row, l) then
    -- a preload hit locks the line, which this model does not track, and touches it
    w := row_way(d_stage.row, l);
    tag_write := true;
    update_ranks(w);
  else
    -- a preload miss allocates an entry with no target, which installs the line at its pass
    found := false;
    undefine m;
    for x: mshr_t do
      if !found & free_at_start[x] then
        m := x;
        found := true;
      end;
    end;
    if !found then
      rejected := true;
      reject(SRC_ENGINE, 0, BLOCK_MSHR_FULL, l);
      return;
    end;
    mshr[m].line := l;
    mshr[m].partition := 1;
    mshr[m].count := 0;
    mshr[m].has_read := false;
    mshr[m].pass_blocked := false;
    for i: lane_t do mshr[m].written[i] := false; end;
    if eb_match(l) then
      e := newest_entry(l);
      mshr[m].state := M_WAIT_FORWARD;
      mshr[m].entry := e;
    else
      mshr[m].state := M_WAIT_R;
    end;
    action.action := LAST_ALLOCATE;
    action.mshr := m;
    action.line := l;
  end;
  undefine engine;
  engine.valid := false;
end;

procedure respond_step();
begin
  for m: mshr_t do
    if mshr[m].state = M_RESPOND then
      if mshr[m].target[0].kind = TARGET_READ then
        if mshr[m].data != mshr[m].expect then error "data: a read target returns the last write before it"; end;
      end;
      respond(mshr[m].target[0].port);
      for t: target_index_t do
        if t < TARGETS - 1 then mshr[m].target[t] := mshr[m].target[t + 1]; end;
      end;
      undefine mshr[m].target[TARGETS - 1];
      mshr[m].count := mshr[m].count - 1;
      if mshr[m].count = 0 then clear_mshr(m); end;
    end;
  end;
end;

-- one clock edge
procedure clock(issue: issue_t);
var free_at_start: free_map_t;
    used_at_start: used_map_t;
    captured: boolean;
    capture: mshr_t;
    booked: boolean;
    merged: boolean;
    ram_busy: boolean;
    hold: boolean;
    rejected: boolean;
    rejected_source: source_t;
    rejected_port: port_t;
    tag_write: boolean;
    action: last_d_t;
    e: entry_t;
    m: mshr_t;
    entering: stage_t;
    row_at_start: row_t;
    slot: slot_t;
    count_at_start: depth_t;
begin
  row_at_start := tags;
  undefine slot;
  undefine count_at_start;
  if issue.kind = ISSUE_PORT_NEW | issue.kind = ISSUE_PORT_AGAIN then
    slot := queue[issue.port].issued;
    count_at_start := queue[issue.port].count;
  end;
  -- registered state read by C and D
  for x: mshr_t do free_at_start[x] := mshr[x].state = M_FREE; end;
  for p: port_t do used_at_start[p] := used(p); end;
  captured := false;
  undefine capture;
  if c_stage.valid & c_stage.source != SRC_PASS then
    if line_held(stage_line(c_stage)) then
      captured := true;
      capture := held_by(stage_line(c_stage));
    end;
  end;

  -- data RAM writes booked by earlier D stages, each run in the cycle that finds its delay at zero
  booked := false;
  merged := false;
  if merge_write.valid then
    if merge_write.delay = 0 then
      data_ram[merge_write.way] := merge_write.data;
      undefine merge_write;
      merge_write.valid := false;
      booked := true;
      merged := true;
    else
      merge_write.delay := merge_write.delay - 1;
    end;
  end;
  if m_write.valid then
    if m_write.delay = 0 then
      if booked then error "ram: two data RAM writes in one cycle"; end;
      data_ram[m_write.way] := m_write.data;
      undefine m_write;
      m_write.valid := false;
      booked := true;
    else
      m_write.delay := m_write.delay - 1;
    end;
  end;

  -- victim data leaving E
  if victim_register.state = VR_COMING then
    if victim_register.delay = 1 then
      victim_register.state := VR_FULL;
      undefine victim_register.delay;
    else
      victim_register.delay := victim_register.delay - 1;
    end;
  end;

  respond_step();

  -- stage D, with its C-stage lookup corrected for the action of the request ahead one cycle earlier
  hold := false;
  rejected := false;
  tag_write := false;
  ram_busy := false;
  undefine action;
  action.action := LAST_NONE;
  if d_stage.valid then
    if d_stage.source != SRC_PASS then
      if last_d.action = LAST_ALLOCATE then
        if stage_line(d_stage) = last_d.line then
          d_stage.matched := true;
          d_stage.match := last_d.mshr;
        end;
      elsif last_d.action = LAST_INSTALL then
        if d_stage.matched then
          if d_stage.match = last_d.mshr then
            d_stage.matched := false;
            undefine d_stage.match;
          end;
        end;
      end;
    end;
    -- the set is held from the read of a read-modify-write up to the cycle of its write
    if merge_write.valid | merged then
      hold := true;
    else
      switch d_stage.source
      case SRC_PORT:
        d_port(booked, free_at_start, used_at_start, hold, rejected, tag_write, action, ram_busy);
      case SRC_PASS:
        d_pass(booked, hold, tag_write, action, ram_busy);
      case SRC_ENGINE:
        d_engine(booked, free_at_start, hold, rejected, tag_write, action, ram_busy);
      end;
    end;
  end;
  if ram_busy & booked then error "ram: a data RAM access while the RAM is booked"; end;
  undefine rejected_source;
  undefine rejected_port;
  if rejected then
    rejected_source := d_stage.source;
    if rejected_source = SRC_PORT then rejected_port := d_stage.port; end;
  end;

  -- downstream and buffer inputs of this cycle
  if fill_return then
    m := fill_mshr;
    if mshr[m].state != M_WAIT_R then error "message: R for an MSHR that does not wait for it"; end;
    fill_lanes(m, memory[mshr[m].line]);
    mshr[m].state := M_READY;
  end;
  if forward_grant then
    m := forward_mshr;
    e := mshr[m].entry;
    if mshr[m].state != M_WAIT_FORWARD then error "message: forward for an MSHR that does not wait for it"; end;
    if eb[e].state = E_FREE | eb[e].state = E_RESERVED then error "message: forward from an entry without data"; end;
    if eb[e].line != mshr[m].line then error "message: forwarded data for another line"; end;
    fill_lanes(m, eb[e].data);
    mshr[m].state := M_READY;
    undefine mshr[m].entry;
  end;
  if write_back then
    e := write_back_entry;
    if eb[e].state != E_VALID then error "message: B for an entry that does not wait for it"; end;
    memory[eb[e].line] := eb[e].data;
    eb[e].state := E_DONE;
  end;
  -- an entry is freed once its B has returned and no MSHR waits to forward from it,
  -- counting an MSHR that matched it at D in this cycle
  for x: entry_t do
    if eb[x].state = E_DONE & !forward_waiters(x) then free_eb(x); end;
  end;
  if eb_grant then
    if victim_register.state != VR_FULL then error "message: victim grant without victim data"; end;
    e := victim_register.entry;
    if eb[e].state != E_RESERVED then error "message: victim data for an entry that is not reserved"; end;
    eb[e].data := victim_register.data;
    eb[e].state := E_VALID;
    undefine victim_register;
    victim_register.state := VR_EMPTY;
  end;

  -- pipeline advance. A tag write at D takes the one-port tag RAM, so nothing enters A in that cycle.
  if !hold then
    forward_row(c_stage, row_at_start);
    forward_row(t_stage, row_at_start);
    d_stage := c_stage;
    if d_stage.valid then
      d_stage.matched := captured;
      if captured then d_stage.match := capture; else undefine d_stage.match; end;
    end;
    c_stage := t_stage;
    clear_stage(t_stage);
    if issue.kind != ISSUE_NONE & !tag_write then
      undefine entering;
      -- the tag RAM gives its registered row, and ranks written at D in this cycle are forwarded
      entering.valid := true;
      entering.row.tag := row_at_start.tag;
      entering.row.rank := tags.rank;
      entering.matched := false;
      switch issue.kind
      case ISSUE_PORT_NEW, ISSUE_PORT_AGAIN:
        -- the slot shifts down when D accepted a request of the same queue in this cycle
        if queue[issue.port].count < count_at_start then slot := slot - 1; end;
        if issue.kind = ISSUE_PORT_NEW then
          queue[issue.port].request[queue[issue.port].count] := issue.request;
          queue[issue.port].count := queue[issue.port].count + 1;
          requests_left := requests_left - 1;
        end;
        -- a request of the rejected queue entering A in the reject cycle is killed too
        if rejected & rejected_source = SRC_PORT & rejected_port = issue.port then
          entering.valid := false;
        else
          entering.source := SRC_PORT;
          entering.port := issue.port;
          entering.position := slot;
          queue[issue.port].issued := slot + 1;
          queue[issue.port].block := BLOCK_NONE;
          undefine queue[issue.port].block_line;
        end;
      case ISSUE_ENGINE_NEW, ISSUE_ENGINE_AGAIN:
        if issue.kind = ISSUE_ENGINE_NEW then
          engine.valid := true;
          engine.kind := issue.engine_kind;
          engine.line := issue.line;
          engine.issued := false;
          engine.decided := false;
          engine.block := BLOCK_NONE;
          engine_left := engine_left - 1;
        end;
        if rejected & rejected_source = SRC_ENGINE then
          entering.valid := false;
        else
          entering.source := SRC_ENGINE;
          engine.issued := true;
          engine.block := BLOCK_NONE;
          undefine engine.block_line;
        end;
      case ISSUE_PASS:
        entering.source := SRC_PASS;
        entering.mshr := issue.mshr;
        mshr[issue.mshr].state := M_PASS;
        mshr[issue.mshr].pass_blocked := false;
      end;
      if entering.valid then
        if entering.source != SRC_PORT then undefine entering.port; undefine entering.position; end;
        if entering.source != SRC_PASS then undefine entering.mshr; end;
        undefine entering.match;
        t_stage := entering;
      end;
    end;
  end;
  if hold then last_d.action := LAST_NONE; else last_d := action; end;
  if last_d.action = LAST_NONE then undefine last_d; last_d.action := LAST_NONE; end;

  undefine fill_mshr;
  fill_return := false;
  undefine forward_mshr;
  forward_grant := false;
  undefine write_back_entry;
  write_back := false;
  eb_grant := false;
end;

procedure initialise();
begin
  for p: port_t do
    undefine queue[p];
    queue[p].count := 0;
    queue[p].issued := 0;
    queue[p].block := BLOCK_NONE;
    outstanding[p] := 0;
  end;
  undefine engine;
  engine.valid := false;
  clear_stage(t_stage);
  clear_stage(c_stage);
  clear_stage(d_stage);
  undefine last_d;
  last_d.action := LAST_NONE;
  for w: way_t do
    undefine tags.tag[w];
    tags.tag[w].valid := false;
    tags.rank[w] := w;
    undefine data_ram[w];
  end;
  undefine merge_write;
  merge_write.valid := false;
  undefine m_write;
  m_write.valid := false;
  undefine victim_register;
  victim_register.state := VR_EMPTY;
  for m: mshr_t do clear_mshr(m); end;
  for e: entry_t do
    undefine eb[e];
    eb[e].state := E_FREE;
  end;
  for l: line_t do
    for i: lane_t do
      memory[l][i] := 0;
      reference[l][i] := 0;
    end;
  end;
  requests_left := REQUESTS;
  engine_left := ENGINE_OPS;
  undefine fill_mshr;
  fill_return := false;
  undefine forward_mshr;
  forward_grant := false;
  undefine write_back_entry;
  write_back := false;
  eb_grant := false;
end;

startstate
begin
  initialise();
end;

-- clock edges, one per arbiter choice, with fill passes ahead of the port queues and the engine

rule "clock, nothing issued"
  true
==>
var issue: issue_t;
begin
  undefine issue;
  issue.kind := ISSUE_NONE;
  clock(issue);
end;

ruleset m: mshr_t do
  rule "clock, fill pass issued"
    pass_eligible(m)
  ==>
  var issue: issue_t;
  begin
    undefine issue;
    issue.kind := ISSUE_PASS;
    issue.mshr := m;
    clock(issue);
  end;
end;

-- a request's content is chosen when it first enters A, because a queued request that has never been
-- issued has no effect
ruleset p: port_t; k: request_kind_t; l: line_t; full: boolean; v: bit_t do
  rule "clock, new port request issued"
    !any_pass_eligible() & requests_left > 0
    & queue[p].issued = queue[p].count & queue[p].count < QUEUE_DEPTH
    & (k = REQ_READ -> (!full & v = 0))
  ==>
  var issue: issue_t;
  begin
    undefine issue;
    issue.kind := ISSUE_PORT_NEW;
    issue.port := p;
    issue.request.kind := k;
    issue.request.line := l;
    if k = REQ_WRITE then
      issue.request.strobe[0] := true;
      issue.request.strobe[1] := full;
      issue.request.value := v;
    end;
    clock(issue);
  end;
end;

ruleset p: port_t do
  rule "clock, port request issued again"
    !any_pass_eligible() & queue[p].issued < queue[p].count
    & !blocked(queue[p].block, queue[p].block_line, p)
  ==>
  var issue: issue_t;
  begin
    undefine issue;
    issue.kind := ISSUE_PORT_AGAIN;
    issue.port := p;
    clock(issue);
  end;
end;

ruleset l: line_t; k: engine_kind_t do
  rule "clock, engine operation issued"
    !any_pass_eligible() & engine_left > 0 & !engine.valid
  ==>
  var issue: issue_t;
  begin
    undefine issue;
    issue.kind := ISSUE_ENGINE_NEW;
    issue.line := l;
    issue.engine_kind := k;
    clock(issue);
  end;
end;

rule "clock, engine operation issued again"
  !any_pass_eligible() & engine.valid & !engine.issued
  & !blocked(engine.block, engine.block_line, 0)
==>
var issue: issue_t;
begin
  undefine issue;
  issue.kind := ISSUE_ENGINE_AGAIN;
  clock(issue);
end;

-- inputs sampled at the next clock edge

ruleset m: mshr_t do
  rule "input: R returns"
    !fill_return & mshr[m].state = M_WAIT_R
  ==>
  begin
    fill_return := true;
    fill_mshr := m;
  end;

  rule "input: forward read granted"
    !forward_grant & mshr[m].state = M_WAIT_FORWARD
    & (eb[mshr[m].entry].state = E_VALID | eb[mshr[m].entry].state = E_DONE)
  ==>
  begin
    forward_grant := true;
    forward_mshr := m;
  end;
end;

ruleset e: entry_t do
  rule "input: write-back performed and B returns"
    !write_back & eb[e].state = E_VALID & !older_pending(e)
  ==>
  begin
    write_back := true;
    write_back_entry := e;
  end;
end;

rule "input: buffer write granted to the victim register"
  !eb_grant & victim_register.state = VR_FULL
==>
begin
  eb_grant := true;
end;

-- a drained bank with nothing left to send starts again, and any other state that only repeats itself is a deadlock
rule "drained"
  quiescent() & requests_left = 0 & engine_left = 0
==>
begin
  initialise();
end;

-- properties

invariant "copy: a line sits in at most one way"
  forall a: way_t do forall b: way_t do
    (a != b & tags.tag[a].valid & tags.tag[b].valid) -> tags.tag[a].line != tags.tag[b].line
  end end;

invariant "copy: a line is cached or held by one MSHR, never both"
  (forall m: mshr_t do active(m) -> !row_hit(tags, mshr[m].line) end)
  & (forall a: mshr_t do forall b: mshr_t do
       (a != b & active(a) & active(b)) -> mshr[a].line != mshr[b].line
     end end);

invariant "data: a cached line holds the last write"
  forall w: way_t do tags.tag[w].valid -> holds_reference(w) end;

invariant "data: a line held nowhere in the bank has its last write in memory"
  forall l: line_t do
    (!row_hit(tags, l) & !line_held(l) & !exists e: entry_t do eb[e].state != E_FREE & eb[e].line = l end)
    -> memory[l] = reference[l]
  end;

invariant "lost: every accepted request is answered exactly once"
  forall p: port_t do outstanding[p] = tokens(p) end;

-- scenarios that must be reached at the committed size

cover "DR-1: a request reaches D right after the allocation its C lookup missed"
  d_stage.valid & d_stage.source = SRC_PORT & !d_stage.matched
  & last_d.action = LAST_ALLOCATE & last_d.line = stage_line(d_stage);

cover "DR-2: a request for the victim line reaches D one cycle after the evicting pass"
  d_stage.valid & d_stage.source = SRC_PORT & last_d.action = LAST_INSTALL
  & victim_register.state = VR_COMING & eb[victim_register.entry].line = stage_line(d_stage);

cover "DR-3: a request waits at D on a read-modify-write of its set"
  d_stage.valid & merge_write.valid & merge_write.delay < RMW_WRITE_AFTER - 1;

cover "DR-4: a queue waits for a full target list"
  exists p: port_t do
    queue[p].issued < queue[p].count & queue[p].block = BLOCK_LINE
    & line_held(queue[p].block_line) & mshr[held_by(queue[p].block_line)].count = TARGETS
  end;

cover "DR-5: a queue blocks on its quota after the MSHR it waited for was released"
  queue[0].issued < queue[0].count & queue[0].block = BLOCK_QUOTA & used(0) < QUOTA_0;

cover "DR-10: a pass waits for the victim register while a buffer entry is free"
  (exists m: mshr_t do mshr[m].state = M_READY & mshr[m].pass_blocked end)
  & victim_register.state != VR_EMPTY & (exists e: entry_t do eb[e].state = E_FREE end);

cover "early wake: a queue blocked on a line is eligible while the pass that releases it is in flight"
  exists p: port_t do
    queue[p].issued < queue[p].count & queue[p].block = BLOCK_LINE
    & line_held(queue[p].block_line) & mshr[held_by(queue[p].block_line)].state = M_PASS
  end;

cover "B returns while a request for its line is at D"
  write_back & d_stage.valid & d_stage.source = SRC_PORT
  & eb[write_back_entry].line = stage_line(d_stage) & !row_hit(d_stage.row, stage_line(d_stage));

cover "an entry whose B has returned waits for a forward"
  exists e: entry_t do eb[e].state = E_DONE end;

cover "a hit reaches D while the write of a full-word write hit or fill is due at M"
  m_write.valid & d_stage.valid & d_stage.source = SRC_PORT & row_hit(d_stage.row, stage_line(d_stage));

cover "a preload holds D for its deciding cycle with a younger request behind it"
  d_stage.valid & d_stage.source = SRC_ENGINE & engine.kind = ENG_PRELOAD & engine.decided & c_stage.valid;

cover "a preload miss holds an entry that a port request of its line reaches at D"
  exists m: mshr_t do active(m) & mshr[m].count = 0 end
  & d_stage.valid & d_stage.source = SRC_PORT & d_stage.matched & mshr[d_stage.match].count = 0;
