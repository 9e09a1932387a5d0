const
  WAYS: 1;
  MSHRS: 2;
  EB_ENTRIES: 2;
  TARGETS: 2;
  QUEUE_DEPTH: 2;
  PIPE_DEPTH: 2;
  QUOTA_0: 1;
  REQUESTS: 3;
  ENGINE_OPS: 1;
  MASK_COMMITS: 1;
  ENGINE: 2;
  ENGINE_PARTITION: 2;

type
  port_t: 0..1;
  source_t: 0..2;
  partition_t: 0..2;
  line_t: scalarset(2);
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
  pipe_slot_t: 0..PIPE_DEPTH-1;
  target_index_t: 0..TARGETS-1;
  target_count_t: 0..TARGETS;
  token_count_t: 0..(MSHRS + EB_ENTRIES) * TARGETS + 1;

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

  engine_kind_t: enum { ENG_PRELOAD, ENG_RELEASE, ENG_CLEAN };
  engine_t: record
    valid: boolean;
    kind: engine_kind_t;
    line: line_t;
    issued: boolean;
    block: block_t;
    block_line: line_t;
  end;

  pipe_entry_t: record
    valid: boolean;
    source: source_t;
    position: slot_t;
  end;

  way_state_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    locked: boolean;
    data: data_t;
  end;

  mshr_state_t: enum { M_FREE, M_WAIT_B, M_FORWARD, M_AR_SENT, M_READY, M_RESPOND };
  target_kind_t: enum { TARGET_READ, TARGET_WRITE };
  target_t: record
    kind: target_kind_t;
    port: port_t;
  end;
  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    partition: partition_t;
    preload: boolean;
    data: data_t;
    written: strobe_t;
    entry: entry_t;
    count: target_count_t;
    target: array [target_index_t] of target_t;
    has_read: boolean;
    expect: data_t;
  end;

  eb_state_t: enum { E_FREE, E_RESERVED, E_VALID, E_SENT, E_DONE };
  eb_entry_t: record
    state: eb_state_t;
    line: line_t;
    data: data_t;
    strobe: strobe_t;
    done: array [port_t] of target_count_t;
    age: age_t;
  end;

  victim_register_t: record
    valid: boolean;
    entry: entry_t;
    data: data_t;
  end;

  read_channel_kind_t: enum { RC_IDLE, RC_AR };
  read_channel_t: record
    kind: read_channel_kind_t;
    line: line_t;
  end;

  write_channel_kind_t: enum { WC_IDLE, WC_AW };
  write_channel_t: record
    kind: write_channel_kind_t;
    line: line_t;
    data: data_t;
    strobe: strobe_t;
  end;

var
  queue: array [port_t] of queue_t;
  engine: engine_t;
  pipe: array [pipe_slot_t] of pipe_entry_t;
  io_mask_full: boolean;
  cache: array [way_t] of way_state_t;
  rank: array [way_t] of rank_t;
  mshr: array [mshr_t] of mshr_entry_t;
  eb: array [entry_t] of eb_entry_t;
  victim_register: victim_register_t;
  read_channel: array [mshr_t] of read_channel_t;
  write_channel: array [entry_t] of write_channel_t;
  memory: array [line_t] of data_t;
  reference: array [line_t] of data_t;
  outstanding: array [port_t] of token_count_t;
  requests_left: 0..REQUESTS;
  engine_left: 0..ENGINE_OPS;
  commits_left: 0..MASK_COMMITS;

-- lookups

function hit(l: line_t): boolean;
begin
  return exists w: way_t do cache[w].valid & cache[w].line = l end;
end;

function hit_way(l: line_t): way_t;
begin
  for w: way_t do
    if cache[w].valid & cache[w].line = l then return w; end;
  end;
  error "model: hit_way without a hit";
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

function mshr_free(): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_FREE end;
end;

function free_mshr(): mshr_t;
begin
  for m: mshr_t do
    if mshr[m].state = M_FREE then return m; end;
  end;
  error "model: free_mshr without a free entry";
end;

function used(partition: partition_t): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].state != M_FREE & mshr[m].partition = partition then n := n + 1; end;
  end;
  return n;
end;

function quota(partition: partition_t): 0..MSHRS;
begin
  if partition = 0 then return QUOTA_0; else return MSHRS; end;
end;

-- partition 0 owns every way, partition 1 every way or none, the engine's partition the last way
function in_mask(p: partition_t; w: way_t): boolean;
begin
  switch p
  case 0:
    return true;
  case 1:
    return io_mask_full;
  else
    return w = WAYS - 1;
  end;
end;

function eb_available(): boolean;
begin
  return !victim_register.valid & exists e: entry_t do eb[e].state = E_FREE end;
end;

function free_entry(): entry_t;
begin
  for e: entry_t do
    if eb[e].state = E_FREE then return e; end;
  end;
  error "model: free_entry without a free entry";
end;

-- only the newest entry for a line takes part in a lookup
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
        found := true;
      end;
    end;
  end;
  if !found then error "model: newest_entry without a match"; end;
  return best;
end;

function full_strobe(s: strobe_t): boolean;
begin
  return forall i: lane_t do s[i] end;
end;

function any_strobe(s: strobe_t): boolean;
begin
  return exists i: lane_t do s[i] end;
end;

function full_lanes(): strobe_t;
var s: strobe_t;
begin
  for i: lane_t do s[i] := true; end;
  return s;
end;

function request_data(r: request_t): data_t;
var d: data_t;
begin
  for i: lane_t do
    if r.strobe[i] then d[i] := r.value; else d[i] := 0; end;
  end;
  return d;
end;

function mask_empty(p: partition_t): boolean;
begin
  return forall w: way_t do !in_mask(p, w) end;
end;

function forward_waiters(e: entry_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_FORWARD & mshr[m].entry = e end;
end;

-- victim: lowest invalid way in the mask, else the oldest unlocked way in it
function candidate(p: partition_t; w: way_t): boolean;
begin
  return in_mask(p, w) & !(cache[w].valid & cache[w].locked);
end;

function victim_exists(p: partition_t): boolean;
begin
  return exists w: way_t do candidate(p, w) end;
end;

function victim(p: partition_t): way_t;
var best: way_t;
    found: boolean;
begin
  for w: way_t do
    if in_mask(p, w) & !cache[w].valid then return w; end;
  end;
  found := false;
  best := 0;
  for w: way_t do
    if candidate(p, w) then
      if !found | rank[w] > rank[best] then
        best := w;
        found := true;
      end;
    end;
  end;
  if !found then error "model: victim without a candidate"; end;
  return best;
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
  for e: entry_t do
    if eb[e].state != E_FREE & eb[e].state != E_DONE then n := n + eb[e].done[p]; end;
  end;
  return n;
end;

function quiescent(): boolean;
begin
  return (forall p: port_t do queue[p].count = 0 & outstanding[p] = 0 end)
       & !engine.valid
       & (forall s: pipe_slot_t do !pipe[s].valid end)
       & (forall m: mshr_t do mshr[m].state = M_FREE end)
       & (forall e: entry_t do eb[e].state = E_FREE end)
       & !victim_register.valid;
end;

-- state updates

procedure touch(w: way_t);
begin
  for v: way_t do
    if rank[v] < rank[w] then rank[v] := rank[v] + 1; end;
  end;
  rank[w] := 0;
end;

procedure make_oldest(w: way_t);
begin
  for v: way_t do
    if rank[v] > rank[w] then rank[v] := rank[v] - 1; end;
  end;
  rank[w] := WAYS - 1;
end;

procedure clear_way(w: way_t);
begin
  undefine cache[w];
  cache[w].valid := false;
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

-- an entry and its address are reserved at D, its data follows through the victim register
procedure reserve_eb(l: line_t; d: data_t; s: strobe_t);
var e: entry_t;
begin
  e := free_entry();
  for o: entry_t do
    if eb[o].state != E_FREE then eb[o].age := eb[o].age + 1; end;
  end;
  eb[e].state := E_RESERVED;
  eb[e].line := l;
  eb[e].strobe := s;
  undefine eb[e].data;
  eb[e].age := 0;
  for p: port_t do eb[e].done[p] := 0; end;
  victim_register.valid := true;
  victim_register.entry := e;
  victim_register.data := d;
end;

procedure respond(p: port_t);
begin
  assert outstanding[p] > 0 "lost: response to a port without an outstanding request";
  outstanding[p] := outstanding[p] - 1;
end;

procedure kill(s: source_t);
var keep: array [pipe_slot_t] of pipe_entry_t;
    n: 0..PIPE_DEPTH;
begin
  n := 0;
  for i: pipe_slot_t do undefine keep[i]; keep[i].valid := false; end;
  for i: pipe_slot_t do
    if pipe[i].valid & pipe[i].source != s then
      keep[n] := pipe[i];
      n := n + 1;
    end;
  end;
  pipe := keep;
end;

-- a reject kills the younger requests of its source, rewinds the queue and blocks it on a level
procedure reject(s: source_t; why: block_t; l: line_t);
begin
  kill(s);
  if s = ENGINE then
    engine.issued := false;
    engine.block := why;
    if why = BLOCK_LINE then engine.block_line := l; else undefine engine.block_line; end;
  else
    queue[s].issued := 0;
    queue[s].block := why;
    if why = BLOCK_LINE then queue[s].block_line := l; else undefine queue[s].block_line; end;
  end;
end;

procedure pop_pipe();
begin
  for i: pipe_slot_t do
    if i < PIPE_DEPTH - 1 then pipe[i] := pipe[i + 1]; end;
  end;
  undefine pipe[PIPE_DEPTH - 1];
  pipe[PIPE_DEPTH - 1].valid := false;
end;

-- every accepted request owes its port one response
procedure accept(p: port_t);
begin
  outstanding[p] := outstanding[p] + 1;
  pop_pipe();
  for i: slot_t do
    if i < QUEUE_DEPTH - 1 then queue[p].request[i] := queue[p].request[i + 1]; end;
  end;
  undefine queue[p].request[QUEUE_DEPTH - 1];
  queue[p].count := queue[p].count - 1;
  queue[p].issued := queue[p].issued - 1;
  for i: pipe_slot_t do
    if pipe[i].valid & pipe[i].source = p then pipe[i].position := pipe[i].position - 1; end;
  end;
end;

procedure add_target(m: mshr_t; kind: target_kind_t; p: port_t);
begin
  mshr[m].target[mshr[m].count].kind := kind;
  mshr[m].target[mshr[m].count].port := p;
  mshr[m].count := mshr[m].count + 1;
end;

procedure merge_write(m: mshr_t; r: request_t);
begin
  for i: lane_t do
    if r.strobe[i] then
      mshr[m].data[i] := r.value;
      mshr[m].written[i] := true;
    end;
  end;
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

-- memory serves reads and writes in any order, so AR can overtake AW
procedure send_ar(m: mshr_t);
begin
  if read_channel[m].kind != RC_IDLE then error "message: AR while the previous read of this ID is in flight"; end;
  read_channel[m].kind := RC_AR;
  read_channel[m].line := mshr[m].line;
  mshr[m].state := M_AR_SENT;
end;

-- a new entry waits for memory: forward from a full entry, hold the fill read behind a partial one
procedure allocate(m: mshr_t; l: line_t; partition: partition_t; preload: boolean; fill: boolean);
var e: entry_t;
begin
  mshr[m].line := l;
  mshr[m].partition := partition;
  mshr[m].preload := preload;
  for i: lane_t do mshr[m].written[i] := false; end;
  mshr[m].count := 0;
  mshr[m].has_read := false;
  if !fill then
    mshr[m].state := M_READY;
  elsif eb_match(l) then
    e := newest_entry(l);
    mshr[m].entry := e;
    if full_strobe(eb[e].strobe) then
      mshr[m].state := M_FORWARD;
    else
      mshr[m].state := M_WAIT_B;
    end;
  else
    send_ar(m);
  end;
end;

procedure finish_engine();
begin
  pop_pipe();
  undefine engine;
  engine.valid := false;
end;

function preload_holds(l: line_t): boolean;
begin
  return exists w: way_t do
    cache[w].valid & cache[w].line = l & cache[w].locked & in_mask(ENGINE_PARTITION, w)
  end;
end;

-- stage D for a port request
procedure d_port(p: port_t; position: slot_t);
var r: request_t;
    w: way_t;
    m: mshr_t;
begin
  if position != 0 then error "order: a request reached D ahead of an older one of its queue"; end;
  r := queue[p].request[0];

  if hit(r.line) then
    w := hit_way(r.line);
    if r.kind = REQ_READ then
      if cache[w].data != reference[r.line] then error "data: a read hit returns the last write"; end;
    else
      for i: lane_t do
        if r.strobe[i] then cache[w].data[i] := r.value; end;
      end;
      cache[w].dirty := true;
      write_reference(r);
    end;
    touch(w);
    accept(p);
    respond(p);
    return;
  end;

  if line_held(r.line) then
    m := held_by(r.line);
    if mshr[m].count = TARGETS then
      reject(p, BLOCK_LINE, r.line);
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
      if mshr[m].has_read then
        reject(p, BLOCK_LINE, r.line);
        return;
      end;
      merge_write(m, r);
      write_reference(r);
      add_target(m, TARGET_WRITE, p);
    end;
    accept(p);
    return;
  end;

  if r.kind = REQ_WRITE & mask_empty(p) then
    if !eb_available() then
      reject(p, BLOCK_EB, r.line);
      return;
    end;
    reserve_eb(r.line, request_data(r), r.strobe);
    eb[victim_register.entry].done[p] := 1;
    write_reference(r);
    accept(p);
    return;
  end;

  if !mshr_free() then
    reject(p, BLOCK_MSHR_FULL, r.line);
    return;
  end;
  if used(p) >= quota(p) then
    reject(p, BLOCK_QUOTA, r.line);
    return;
  end;
  m := free_mshr();
  allocate(m, r.line, p, false, r.kind = REQ_READ | !full_strobe(r.strobe));
  if r.kind = REQ_READ then
    mshr[m].has_read := true;
    mshr[m].expect := reference[r.line];
    add_target(m, TARGET_READ, p);
  else
    merge_write(m, r);
    write_reference(r);
    add_target(m, TARGET_WRITE, p);
  end;
  accept(p);
end;

-- stage D for the lock engine, acting for its own partition
procedure d_engine();
var l: line_t;
    found: boolean;
    youngest: way_t;
    w: way_t;
    v: way_t;
    m: mshr_t;
begin
  if engine.kind = ENG_RELEASE then
    -- locked lines move to the LRU end, most recent first, so their order is kept
    for step: way_t do
      found := false;
      for x: way_t do
        if cache[x].valid & cache[x].locked then
          if !found | rank[x] < rank[youngest] then
            youngest := x;
            found := true;
          end;
        end;
      end;
      if found then
        cache[youngest].locked := false;
        make_oldest(youngest);
      end;
    end;
    finish_engine();
    return;
  end;

  l := engine.line;
  if engine.kind = ENG_CLEAN then
    if line_held(l) then reject(ENGINE, BLOCK_LINE, l); return; end;
    if hit(l) then
      w := hit_way(l);
      if cache[w].dirty then
        if !eb_available() then
          reject(ENGINE, BLOCK_EB, l);
          return;
        end;
        reserve_eb(l, cache[w].data, full_lanes());
        cache[w].dirty := false;
      end;
    end;
    finish_engine();
    return;
  end;

  -- preload: a line held by an MSHR waits, so the line is then locked, relocated or fetched for this partition
  if line_held(l) then
    reject(ENGINE, BLOCK_LINE, l);
    return;
  end;

  if hit(l) then
    w := hit_way(l);
    if in_mask(ENGINE_PARTITION, w) then
      cache[w].locked := true;
      touch(w);
      finish_engine();
      return;
    end;
    if !victim_exists(ENGINE_PARTITION) then
      finish_engine();
      return;
    end;
    v := victim(ENGINE_PARTITION);
    if cache[v].valid & cache[v].dirty then
      if !eb_available() then
        reject(ENGINE, BLOCK_EB, l);
        return;
      end;
      reserve_eb(cache[v].line, cache[v].data, full_lanes());
    end;
    cache[v] := cache[w];
    cache[v].locked := true;
    clear_way(w);
    touch(v);
    finish_engine();
    return;
  end;

  if !mshr_free() then
    reject(ENGINE, BLOCK_MSHR_FULL, l);
    return;
  end;
  if used(ENGINE_PARTITION) >= quota(ENGINE_PARTITION) then
    reject(ENGINE, BLOCK_QUOTA, l);
    return;
  end;
  m := free_mshr();
  allocate(m, l, ENGINE_PARTITION, true, true);
  finish_engine();
end;

-- the fill pass and its victim

function pass_ready(m: mshr_t): boolean;
var v: way_t;
begin
  if victim_exists(mshr[m].partition) then
    v := victim(mshr[m].partition);
    return !(cache[v].valid & cache[v].dirty) | eb_available();
  end;
  return !any_strobe(mshr[m].written) | eb_available();
end;

function written_data(m: mshr_t): data_t;
var d: data_t;
begin
  for i: lane_t do
    if mshr[m].written[i] then d[i] := mshr[m].data[i]; else d[i] := 0; end;
  end;
  return d;
end;

function blocked(why: block_t; l: line_t; partition: partition_t): boolean;
begin
  switch why
  case BLOCK_NONE:
    return false;
  case BLOCK_MSHR_FULL:
    return !mshr_free();
  case BLOCK_QUOTA:
    return used(partition) >= quota(partition);
  case BLOCK_LINE:
    return line_held(l);
  case BLOCK_EB:
    return !eb_available();
  end;
  error "model: unknown block reason";
end;

function pipe_space(): boolean;
begin
  return !pipe[PIPE_DEPTH - 1].valid;
end;

procedure enter_pipe(s: source_t; position: slot_t);
var placed: boolean;
begin
  placed := false;
  for i: pipe_slot_t do
    if !placed & !pipe[i].valid then
      pipe[i].valid := true;
      pipe[i].source := s;
      pipe[i].position := position;
      placed := true;
    end;
  end;
end;

startstate
begin
  for p: port_t do
    undefine queue[p];
    queue[p].count := 0;
    queue[p].issued := 0;
    queue[p].block := BLOCK_NONE;
    outstanding[p] := 0;
  end;
  io_mask_full := true;
  requests_left := REQUESTS;
  engine_left := ENGINE_OPS;
  commits_left := MASK_COMMITS;
  undefine engine;
  engine.valid := false;
  for i: pipe_slot_t do
    undefine pipe[i];
    pipe[i].valid := false;
  end;
  for w: way_t do
    clear_way(w);
    rank[w] := w;
  end;
  for m: mshr_t do
    clear_mshr(m);
    undefine read_channel[m];
    read_channel[m].kind := RC_IDLE;
  end;
  for e: entry_t do
    undefine eb[e];
    eb[e].state := E_FREE;
    undefine write_channel[e];
    write_channel[e].kind := WC_IDLE;
  end;
  undefine victim_register;
  victim_register.valid := false;
  for l: line_t do
    for i: lane_t do
      memory[l][i] := 0;
      reference[l][i] := 0;
    end;
  end;
end;

-- requesters and arbitration
-- A request's content is chosen when it first enters the pipeline, because a queued request that has
-- never been issued has no effect. The queue keeps every issued request until D accepts it.

function depth(p: port_t): depth_t;
begin
  if p = 0 then return QUEUE_DEPTH; else return 1; end;
end;

ruleset p: port_t; k: request_kind_t; l: line_t; full: boolean; v: bit_t do
  rule "port request"
    requests_left > 0 & queue[p].issued = queue[p].count & queue[p].count < depth(p) & pipe_space()
    & (k = REQ_READ -> (!full & v = 0))
  ==>
  var r: request_t;
  begin
    undefine r;
    r.kind := k;
    r.line := l;
    if k = REQ_WRITE then
      r.strobe[0] := true;
      r.strobe[1] := full;
      r.value := v;
    end;
    requests_left := requests_left - 1;
    queue[p].request[queue[p].count] := r;
    enter_pipe(p, queue[p].count);
    queue[p].count := queue[p].count + 1;
    queue[p].issued := queue[p].count;
  end;
end;

ruleset p: port_t do
  rule "reissue port"
    queue[p].issued < queue[p].count & pipe_space()
    & !blocked(queue[p].block, queue[p].block_line, p)
  ==>
  begin
    enter_pipe(p, queue[p].issued);
    queue[p].issued := queue[p].issued + 1;
    queue[p].block := BLOCK_NONE;
    undefine queue[p].block_line;
  end;
end;

ruleset k: engine_kind_t; l: line_t do
  rule "engine line operation"
    k != ENG_RELEASE & engine_left > 0 & !engine.valid & pipe_space()
  ==>
  begin
    engine_left := engine_left - 1;
    engine.valid := true;
    engine.kind := k;
    engine.line := l;
    engine.issued := true;
    engine.block := BLOCK_NONE;
    enter_pipe(ENGINE, 0);
  end;
end;

rule "engine release"
  engine_left > 0 & !engine.valid & pipe_space()
==>
begin
  engine_left := engine_left - 1;
  engine.valid := true;
  engine.kind := ENG_RELEASE;
  engine.issued := true;
  engine.block := BLOCK_NONE;
  enter_pipe(ENGINE, 0);
end;

rule "reissue engine"
  engine.valid & !engine.issued & pipe_space()
  & !blocked(engine.block, engine.block_line, ENGINE_PARTITION)
==>
begin
  enter_pipe(ENGINE, 0);
  engine.issued := true;
  engine.block := BLOCK_NONE;
  undefine engine.block_line;
end;

rule "mask commit"
  commits_left > 0
==>
begin
  commits_left := commits_left - 1;
  io_mask_full := !io_mask_full;
end;

-- a drained bank with nothing left to send may idle, and any other state without a move is a deadlock
rule "drained"
  quiescent() & requests_left = 0 & engine_left = 0
==>
begin
end;

rule "stage D"
  pipe[0].valid
==>
begin
  if pipe[0].source = ENGINE then
    d_engine();
  else
    d_port(pipe[0].source, pipe[0].position);
  end;
end;

ruleset m: mshr_t do
  rule "fill pass"
    mshr[m].state = M_READY & pass_ready(m)
  ==>
  var p: partition_t;
      l: line_t;
      v: way_t;
      e: entry_t;
      n: target_count_t;
      keep: array [target_index_t] of target_t;
  begin
    p := mshr[m].partition;
    l := mshr[m].line;
    if victim_exists(p) then
      v := victim(p);
      assert in_mask(p, v) & !(cache[v].valid & cache[v].locked) "lock: a fill evicts only an unlocked line in its mask";
      if cache[v].valid & cache[v].dirty then
        reserve_eb(cache[v].line, cache[v].data, full_lanes());
      end;
      cache[v].valid := true;
      cache[v].line := l;
      cache[v].dirty := any_strobe(mshr[m].written);
      cache[v].locked := mshr[m].preload;
      cache[v].data := mshr[m].data;
      touch(v);
      if mshr[m].preload then
        assert preload_holds(l) "lock: a preload leaves its line locked in a way of its partition";
      end;
    elsif any_strobe(mshr[m].written) then
      -- bypass: merged writes leave as one write and complete on its B
      reserve_eb(l, written_data(m), mshr[m].written);
      e := victim_register.entry;
      n := 0;
      for t: target_index_t do undefine keep[t]; end;
      for t: target_index_t do
        if t < mshr[m].count then
          if mshr[m].target[t].kind = TARGET_WRITE then
            eb[e].done[mshr[m].target[t].port] := eb[e].done[mshr[m].target[t].port] + 1;
          else
            keep[n] := mshr[m].target[t];
            n := n + 1;
          end;
        end;
      end;
      mshr[m].target := keep;
      mshr[m].count := n;
    end;
    mshr[m].state := M_RESPOND;
    undefine mshr[m].entry;
    undefine mshr[m].line;
    undefine mshr[m].written;
    mshr[m].preload := false;
    if mshr[m].count = 0 then clear_mshr(m); end;
  end;

  rule "respond"
    mshr[m].state = M_RESPOND
  ==>
  begin
    for t: target_index_t do
      if t < mshr[m].count then
        if mshr[m].target[t].kind = TARGET_READ then
          if mshr[m].data != mshr[m].expect then error "data: a read target returns the last write before it"; end;
        end;
        respond(mshr[m].target[t].port);
      end;
    end;
    clear_mshr(m);
  end;

  rule "forward"
    mshr[m].state = M_FORWARD
    & (eb[mshr[m].entry].state = E_VALID | eb[mshr[m].entry].state = E_SENT | eb[mshr[m].entry].state = E_DONE)
  ==>
  var e: entry_t;
  begin
    e := mshr[m].entry;
    if eb[e].line != mshr[m].line then error "message: forwarded data for another line"; end;
    fill_lanes(m, eb[e].data);
    mshr[m].state := M_READY;
    undefine mshr[m].entry;
    if eb[e].state = E_DONE & !forward_waiters(e) then free_eb(e); end;
  end;

  rule "R return"
    read_channel[m].kind = RC_AR
  ==>
  begin
    if mshr[m].state != M_AR_SENT then error "message: R for an MSHR that does not wait for it"; end;
    if mshr[m].line != read_channel[m].line then error "message: R for another line"; end;
    fill_lanes(m, memory[read_channel[m].line]);
    mshr[m].state := M_READY;
    undefine read_channel[m];
    read_channel[m].kind := RC_IDLE;
  end;
end;

rule "victim write"
  victim_register.valid
==>
var e: entry_t;
begin
  e := victim_register.entry;
  if eb[e].state != E_RESERVED then error "message: victim data for an entry that is not reserved"; end;
  eb[e].data := victim_register.data;
  eb[e].state := E_VALID;
  undefine victim_register;
  victim_register.valid := false;
end;

-- entries for one line go downstream oldest first, one at a time
function older_pending(e: entry_t): boolean;
begin
  return exists o: entry_t do
    o != e
    & (eb[o].state = E_RESERVED | eb[o].state = E_VALID | eb[o].state = E_SENT)
    & eb[o].line = eb[e].line & eb[o].age > eb[e].age
  end;
end;

ruleset e: entry_t do
  rule "AW issue"
    eb[e].state = E_VALID & !older_pending(e)
  ==>
  begin
    if write_channel[e].kind != WC_IDLE then error "message: AW while the previous write of this ID is in flight"; end;
    write_channel[e].kind := WC_AW;
    write_channel[e].line := eb[e].line;
    write_channel[e].data := eb[e].data;
    write_channel[e].strobe := eb[e].strobe;
    eb[e].state := E_SENT;
  end;

  rule "B return"
    write_channel[e].kind = WC_AW
  ==>
  begin
    if eb[e].state != E_SENT then error "message: B for an entry that does not wait for it"; end;
    for i: lane_t do
      if write_channel[e].strobe[i] then
        memory[write_channel[e].line][i] := write_channel[e].data[i];
      end;
    end;
    undefine write_channel[e];
    write_channel[e].kind := WC_IDLE;
    for p: port_t do
      for k: target_index_t do
        if k < eb[e].done[p] then respond(p); end;
      end;
    end;
    for m: mshr_t do
      if mshr[m].state = M_WAIT_B & mshr[m].entry = e then
        undefine mshr[m].entry;
        send_ar(m);
      end;
    end;
    if forward_waiters(e) then
      eb[e].state := E_DONE;
      undefine eb[e].done;
    else
      free_eb(e);
    end;
  end;
end;

-- properties

invariant "copy: a line sits in at most one way"
  forall a: way_t do forall b: way_t do
    (a != b & cache[a].valid & cache[b].valid) -> cache[a].line != cache[b].line
  end end;

invariant "copy: a line is cached or held by one MSHR, never both"
  forall l: line_t do
    (forall m: mshr_t do (active(m) & mshr[m].line = l) -> !hit(l) end)
    & (forall a: mshr_t do forall b: mshr_t do
         (a != b & active(a) & active(b)) -> mshr[a].line != mshr[b].line
       end end)
  end;

invariant "data: a cached line holds the last write"
  forall w: way_t do cache[w].valid -> cache[w].data = reference[cache[w].line] end;

invariant "lost: every accepted request is answered exactly once"
  forall p: port_t do outstanding[p] = tokens(p) end;

invariant "data: a line held nowhere in the bank has its last write in memory"
  forall l: line_t do
    (!hit(l) & !line_held(l) & !exists e: entry_t do eb[e].state != E_FREE & eb[e].line = l end)
    -> memory[l] = reference[l]
  end;

-- scenarios that must be reached at the committed size

cover "DR-2: a read of an evicted line waits on its reserved entry"
  exists m: mshr_t do mshr[m].state = M_FORWARD & eb[mshr[m].entry].state = E_RESERVED end;

cover "DR-4: a queue waits for a full target list"
  exists p: port_t do
    queue[p].issued < queue[p].count & queue[p].block = BLOCK_LINE
    & line_held(queue[p].block_line) & mshr[held_by(queue[p].block_line)].count = TARGETS
  end;

cover "DR-5: a queue waits on its partition's quota"
  queue[0].issued < queue[0].count & queue[0].block = BLOCK_QUOTA;

cover "DR-10: a fill pass waits for the victim register while a buffer entry is free"
  victim_register.valid & (exists e: entry_t do eb[e].state = E_FREE end)
  & exists m: mshr_t do
    mshr[m].state = M_READY & victim_exists(mshr[m].partition)
    & cache[victim(mshr[m].partition)].valid & cache[victim(mshr[m].partition)].dirty
  end;

cover "newest entry: the newest of two entries for a line is partial and holds the fill read"
  exists m: mshr_t do
    mshr[m].state = M_WAIT_B & exists o: entry_t do
      o != mshr[m].entry & eb[o].state != E_FREE & eb[o].line = mshr[m].line
    end
  end;

cover "held entry: an entry whose B has returned waits for a forward"
  exists e: entry_t do eb[e].state = E_DONE end;

cover "preload: a preload waits for a line held by an MSHR"
  engine.valid & !engine.issued & engine.block = BLOCK_LINE;

cover "a write merges into an entry that waits for memory"
  exists m: mshr_t do
    (mshr[m].state = M_AR_SENT | mshr[m].state = M_FORWARD | mshr[m].state = M_WAIT_B)
    & mshr[m].count = TARGETS & !mshr[m].has_read
  end;

cover "merged writes leave through the buffer when the fill bypasses the cache"
  exists e: entry_t do
    eb[e].state != E_FREE & eb[e].state != E_DONE & eb[e].done[0] + eb[e].done[1] = 2
  end;
