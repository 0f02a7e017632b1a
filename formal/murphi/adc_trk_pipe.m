-- Order tracker pipeline, one rule firing per clock cycle

const
  THREADS: 3;
  DOMAINS: 3;
  RETAG_THREADS: 2;
  STAMPS: 6;
  HALF: 3;
  CHAIN_LIMIT: 1;
  STALL_LIMIT: 16;

type
  thread_t: 0..THREADS-1;
  domain_t: scalarset(DOMAINS);
  stamp_t: 0..STAMPS-1;
  port_t: 0..1;
  choice_t: 0..2*DOMAINS;
  keep_index_t: 0..1;
  offer_index_t: 0..4;

  -- RESERVED is a thread taken from the pool whose link is still in flight
  state_t: enum { FREE, RESERVED, RUN, DONE, QUAR };
  event_t: enum { EV_NONE, EV_EXPIRE, EV_SKIP };
  source_t: enum { SRC_NONE, SRC_SHARED, SRC_CHAIN, SRC_DIRECT0, SRC_DIRECT1 };
  inserter_state_t: enum { INS_IDLE, INS_MATCH, INS_WRITE };

  entry_t: record
    state: state_t;
    linked: boolean;
    domain: domain_t;
    stamp: stamp_t;
    head: boolean;
    tail: boolean;
    next: thread_t;
    succ: stamp_t;
    turn: boolean;
    passed: boolean;
    turn_pending: boolean;
    retag: boolean;
    target: domain_t;
    dropped: boolean;
    freed: boolean;
    parked: boolean;
  end;

  tail_t: record
    valid: boolean;
    thread: thread_t;
  end;

  guard_t: record
    valid: boolean;
    domain: domain_t;
  end;

  buffer_t: record
    valid: boolean;
    domain: domain_t;
    thread: thread_t;
    waited: boolean;
  end;

  link_stage_t: record
    valid: boolean;
    thread: thread_t;
    domain: domain_t;
  end;

  -- checked link waiting for its table write
  link_write_t: record
    valid: boolean;
    thread: thread_t;
    domain: domain_t;
    has_tail: boolean;
    tail: thread_t;
    turn: boolean;
  end;

  completion_t: record
    valid: boolean;
    thread: thread_t;
    retag: boolean;
    target: domain_t;
  end;

  -- query result: held back, or a re-tag for the inserter
  direct_t: record
    valid: boolean;
    thread: thread_t;
    blocked: boolean;
    insert: boolean;
  end;

  pick_t: record
    valid: boolean;
    thread: thread_t;
    expiry: boolean;
    retry: boolean;
  end;

  commit_t: record
    valid: boolean;
    thread: thread_t;
    expiry: boolean;
    blocked: boolean;
    insert: boolean;
    paired: boolean;
    pair: thread_t;
    pair_refused: boolean;
    retry: boolean;
  end;

  chain_t: record
    valid: boolean;
    thread: thread_t;
    index: 0..CHAIN_LIMIT+1;
  end;

  skid_t: record
    valid: boolean;
    thread: thread_t;
    paired: boolean;
    pair: thread_t;
  end;

  step_t: record
    valid: boolean;
    thread: thread_t;
    stamp: stamp_t;
  end;

  inserter_t: record
    state: inserter_state_t;
    thread: thread_t;
    domain: domain_t;
    pred_found: boolean;
    pred: thread_t;
    head_found: boolean;
    head: thread_t;
  end;

  table_t: array[thread_t] of entry_t;

var
  th: table_t;
  dt: array[domain_t] of tail_t;
  buffer: buffer_t;
  link: link_stage_t;
  link2: link_write_t;
  cmp_q: array[port_t] of completion_t;
  expire_q: tail_t;
  direct: array[port_t] of direct_t;
  pick_q: pick_t;
  commit_q: commit_t;
  chain_q: chain_t;
  shared_first: boolean;
  unpark_q: boolean;
  skid: skid_t;
  pick_rr: thread_t;
  retry_q: tail_t;
  keep_q: array[keep_index_t] of tail_t;
  query_guard: guard_t;
  step: step_t;
  ins: inserter_t;

  -- Drain mode stops dispatch and lets the watchdog expire every running
  -- thread, one per cycle, with a late completion for each quarantined one.
  -- The release engine must then make progress within STALL_LIMIT cycles.
  drain: boolean;
  stall: 0..STALL_LIMIT;

  -- checker state
  records: array[thread_t] of 0..1;
  released: boolean;
  before: array[thread_t] of array[thread_t] of boolean;
  expiry_due: array[thread_t] of boolean;

-- table helpers

function older(a: stamp_t; b: stamp_t): boolean;
begin
  return a != b & (b + STAMPS - a) % STAMPS < HALF;
end;

function finished(var tb: table_t; t: thread_t): boolean;
begin
  return tb[t].state = DONE | tb[t].state = QUAR;
end;

function pending_retag(var tb: table_t; t: thread_t): boolean;
begin
  return tb[t].state = DONE & tb[t].retag;
end;

function effective_domain(var tb: table_t; t: thread_t): domain_t;
begin
  if pending_retag(tb, t) then
    return tb[t].target;
  end;
  return tb[t].domain;
end;

function port_of(t: thread_t): port_t;
begin
  if t < 2 then
    return 0;
  end;
  return 1;
end;

-- checker view: a packet in the inserter already belongs to its new domain

function in_inserter(var tb: table_t; t: thread_t): boolean;
begin
  return !tb[t].linked & tb[t].state = DONE & tb[t].retag;
end;

function in_flight(var tb: table_t; t: thread_t): boolean;
begin
  return tb[t].linked | in_inserter(tb, t);
end;

function waiting_retag(var tb: table_t; t: thread_t): boolean;
begin
  return tb[t].linked & pending_retag(tb, t);
end;

function list_domain(var tb: table_t; t: thread_t): domain_t;
begin
  if in_inserter(tb, t) then
    return tb[t].target;
  end;
  return tb[t].domain;
end;

procedure clear_entry(var e: entry_t; t: thread_t);
begin
  if e.state != FREE & records[t] != 1 then
    error "thread freed before its packet was released";
  end;
  records[t] := 0;
  expiry_due[t] := false;
  e.state := FREE;
  e.linked := false;
  undefine e.domain;
  undefine e.stamp;
  undefine e.head;
  undefine e.tail;
  undefine e.next;
  undefine e.succ;
  undefine e.turn;
  undefine e.passed;
  e.turn_pending := false;
  undefine e.retag;
  undefine e.target;
  undefine e.dropped;
  undefine e.freed;
  e.parked := false;
end;

-- record set of one packet, with the order and exactly-once checks
procedure emit(var tb: table_t; t: thread_t; d: domain_t; gone: thread_t);
begin
  for u: thread_t do
    if u != t & u != gone & in_flight(tb, u) then
      if list_domain(tb, u) = d & !waiting_retag(tb, u) & older(tb[u].stamp, tb[t].stamp) then
        error "record overtakes an older packet of its domain";
      end;
      if before[t][u] & waiting_retag(tb, u) & tb[u].target = d
         & older(tb[u].stamp, tb[t].stamp) then
        error "record overtakes an older packet re-tagged into its domain";
      end;
    end;
  end;
  if records[t] != 0 then
    error "second record set for one packet";
  end;
  released := true;
  records[t] := 1;
  for z: thread_t do
    before[z][t] := false;
    before[t][z] := false;
  end;
end;

-- query, from flops
function query_pending(var tb: table_t; e: domain_t; s: stamp_t): boolean;
begin
  return exists p: thread_t do
    pending_retag(tb, p) & tb[p].target = e & older(tb[p].stamp, s)
  end;
end;

-- chain lookup, without the committing source's own re-tag
function query_pending_except(var tb: table_t; e: domain_t; s: stamp_t; own: tail_t): boolean;
begin
  return exists p: thread_t do
    pending_retag(tb, p) & tb[p].target = e & older(tb[p].stamp, s)
    & !(own.valid & own.thread = p)
  end;
end;

function query_older(var tb: table_t; e: domain_t; s: stamp_t): boolean;
begin
  return exists p: thread_t do
    tb[p].linked & !pending_retag(tb, p) & tb[p].domain = e & older(tb[p].stamp, s)
  end;
end;

function held(var i: inserter_t; d: domain_t): boolean;
begin
  return i.state != INS_IDLE & i.domain = d;
end;

-- An expiry in the query stage or kept, in domain d. The query stage is
-- covered by a copy of the last pick's expiry, which also refuses for a cycle
-- after a dropped pick. The commit stage needs no compare, because a
-- hand-over never commits beside an expiry there.
function expiry_guarded(var tb: table_t; d: domain_t): boolean;
begin
  return (query_guard.valid & query_guard.domain = d)
         | exists k: keep_index_t do keep_q[k].valid & tb[keep_q[k].thread].domain = d end;
end;

startstate
begin
  for t: thread_t do
    th[t].state := FREE;
    records[t] := 0;
    clear_entry(th[t], t);
    for z: thread_t do
      before[t][z] := false;
    end;
  end;
  for d: domain_t do
    undefine dt[d];
    dt[d].valid := false;
  end;
  undefine buffer;
  buffer.valid := false;
  undefine link;
  link.valid := false;
  undefine link2;
  link2.valid := false;
  for p: port_t do
    undefine cmp_q[p];
    cmp_q[p].valid := false;
    undefine direct[p];
    direct[p].valid := false;
  end;
  undefine expire_q;
  expire_q.valid := false;
  undefine pick_q;
  pick_q.valid := false;
  undefine commit_q;
  commit_q.valid := false;
  undefine chain_q;
  chain_q.valid := false;
  shared_first := false;
  unpark_q := false;
  undefine skid;
  skid.valid := false;
  pick_rr := 0;
  undefine retry_q;
  retry_q.valid := false;
  for k: keep_index_t do
    undefine keep_q[k];
    keep_q[k].valid := false;
  end;
  undefine query_guard;
  query_guard.valid := false;
  undefine step;
  step.valid := false;
  undefine ins;
  ins.state := INS_IDLE;
  drain := false;
  stall := 0;
  released := false;
end;

function pending_completion(t: thread_t): boolean;
begin
  return cmp_q[port_of(t)].valid & cmp_q[port_of(t)].thread = t;
end;

-- Port 0 serves threads 0 and 1, port 1 thread 2. Choice 0 is idle. On port
-- 0 each thread then has DOMAINS choices: a plain completion and a re-tag to
-- each other domain, in loop order. Port 1 has plain completions only.
-- Threads from RETAG_THREADS up never re-tag, to keep the state count down.
function completion_ok(choice: choice_t; port: port_t): boolean;
var t: thread_t;
var retag: boolean;
begin
  if choice = 0 then
    return true;
  end;
  if port = 0 then
    t := (choice - 1) / DOMAINS;
    retag := (choice - 1) % DOMAINS != 0;
  else
    if choice > 1 then
      return false;
    end;
    t := 2;
    retag := false;
  end;
  return !pending_completion(t) & !(retag & t >= RETAG_THREADS)
         & (th[t].state = RUN | (th[t].state = QUAR & !th[t].freed & !retag));
end;

-- re-tag target of a port 0 choice
function retag_target(choice: choice_t; own: domain_t): domain_t;
var n: 0..DOMAINS;
var target: domain_t;
begin
  n := 0;
  for b: domain_t do
    if b != own then
      n := n + 1;
      if n = (choice - 1) % DOMAINS then
        target := b;
      end;
    end;
  end;
  return target;
end;

-- At most two inputs per cycle, and two only where they meet on shared state:
-- a dispatch with a completion, two completions, or a completion with an
-- expiry or skip of the same thread.
function inputs_ok(dispatch_on: boolean; port0: choice_t; port1: 0..1; kind: event_t;
                   t: thread_t): boolean;
var count: 0..4;
begin
  count := (dispatch_on ? 1 : 0) + (port0 != 0 ? 1 : 0) + (port1 != 0 ? 1 : 0)
         + (kind != EV_NONE ? 1 : 0);
  if count <= 1 then
    return true;
  end;
  if count > 2 then
    return false;
  end;
  if kind = EV_NONE then
    return !dispatch_on | port0 != 0 | port1 != 0;
  end;
  if dispatch_on then
    return false;
  end;
  return (port0 != 0 & (port0 - 1) / DOMAINS = t) | (port1 != 0 & t = 2);
end;

function event_ok(kind: event_t; t: thread_t): boolean;
begin
  if kind = EV_NONE then
    return t = 0;
  end;
  return th[t].state = RUN & !pending_completion(t)
         & !(expire_q.valid & expire_q.thread = t)
         & (kind = EV_EXPIRE | !th[t].passed);
end;

-- One clock cycle. The environment picks a dispatch, a completion on each
-- port, one watchdog expiry or skip, and whether the enqueue arbiter is ready.
-- To keep the state count down, the arbiter is held not ready only in a
-- cycle without other inputs and never twice in a row, and only threads that
-- never re-tag expire or skip outside draining.
-- The guard is tried for every combination in every state, so it tests the
-- parameters alone first and rejects all but 81 of the 1,512 before any state
-- is read.
ruleset dispatch_on: boolean; dispatch_domain: domain_t;
        port0: choice_t; port1: 0..1; event_kind: event_t; event_thread: thread_t;
        ready: boolean do
rule "clock"
  (ready | (!dispatch_on & port0 = 0 & port1 = 0 & event_kind = EV_NONE))
  & (event_kind != EV_NONE | event_thread = 0)
  & (event_kind = EV_NONE | event_thread >= RETAG_THREADS)
  & !(dispatch_on & event_kind != EV_NONE)
  & inputs_ok(dispatch_on, port0, port1, event_kind, event_thread)
  & (!drain | (!dispatch_on & port0 = 0 & port1 = 0 & event_kind = EV_NONE & ready))
  & completion_ok(port0, 0) & completion_ok(port1, 1) & event_ok(event_kind, event_thread)
  & (ready | (!dispatch_on & port0 = 0 & port1 = 0 & event_kind = EV_NONE & !skid.valid
              & (commit_q.valid | chain_q.valid | direct[0].valid | direct[1].valid)))
==>
var
  pre: table_t;
  nx: table_t;
  accept: array[port_t] of boolean;
  late: array[port_t] of boolean;
  expired: tail_t;
  skipped: tail_t;
  t_in: thread_t;

  direct_ok: array[port_t] of boolean;
  direct_insert: array[port_t] of boolean;
  chain_ok: boolean;
  shared_ok: boolean;
  shared_insert: boolean;
  others_waiting: boolean;
  chain_go: boolean;
  shared_ahead: boolean;
  shared_lost: boolean;
  source: source_t;
  win: thread_t;
  win_insert: boolean;
  win_retag: boolean;
  fire: boolean;
  to_ins: boolean;
  fire_pair: boolean;
  last: thread_t;
  head_move: tail_t;
  gone_a: tail_t;
  gone_b: tail_t;
  unpark: boolean;
  retire: skid_t;
  hold: inserter_t;
  skid_busy: boolean;

  written: boolean;
  written_domain: domain_t;
  side_write: boolean;
  needs_side: boolean;
  h: thread_t;
  p: thread_t;
  found: boolean;
  head_found: boolean;

  tl: tail_t;
  in_domain: boolean;
  tail_turn: boolean;
  in_flight_tail: boolean;
  link_fire: boolean;
  new_link2: link_write_t;
  l2_tail: boolean;
  l2_head: boolean;
  link_ready: boolean;
  old_buffer: buffer_t;

  predicted: source_t;
  predicted_thread: thread_t;
  slow_p: boolean;
  chain_p: boolean;
  direct_p: array[port_t] of boolean;
  chain_next: tail_t;
  chain_found: boolean;
  own: tail_t;

  new_direct: array[port_t] of direct_t;
  new_pick: pick_t;
  new_commit: commit_t;
  new_chain: chain_t;
  pick_leave: boolean;
  pick_grant: boolean;
  expiry_apply: boolean;
  expiry_take: boolean;
  expiry_lost: boolean;
  keep_take: boolean;
  keep_ok: boolean;
  keep_written: boolean;
  offer: array[offer_index_t] of tail_t;
  new_keep: array[keep_index_t] of tail_t;
  take: tail_t;
  new_retry: tail_t;
  busy: array[thread_t] of boolean;
  needs_context: boolean;
  needs_record: array[port_t] of boolean;
  e: domain_t;
  pair_found: boolean;
  pair_ready: boolean;
  retag: boolean;
  pending: boolean;

  taken: tail_t;
  turn_set: tail_t;
  park: array[thread_t] of boolean;
  old_ready: boolean;

  free_found: boolean;
  f: thread_t;
  room: boolean;
  dispatched: boolean;
  new_cmp: array[port_t] of completion_t;
  new_expire: tail_t;
  drain_input: boolean;
  progress: boolean;
begin
  pre := th;
  nx := th;
  hold := ins;
  dispatched := false;
  progress := false;

  -- C1 classification
  for port: port_t do
    accept[port] := false;
    late[port] := false;
    if cmp_q[port].valid then
      t_in := cmp_q[port].thread;
      if pre[t_in].state = RUN then
        accept[port] := true;
      elsif pre[t_in].state = QUAR then
        late[port] := true;
      else
        error "completion for a thread that is neither running nor quarantined";
      end;
    end;
  end;

  -- expiry registered last cycle, lost to a completion of this cycle
  expired.valid := false;
  if expire_q.valid & pre[expire_q.thread].state = RUN
     & !(accept[port_of(expire_q.thread)] & cmp_q[port_of(expire_q.thread)].thread = expire_q.thread) then
    expired := expire_q;
  end;

  -- skip acts in its own cycle
  skipped.valid := false;
  if !drain & event_kind = EV_SKIP & pre[event_thread].state = RUN then
    skipped.valid := true;
    skipped.thread := event_thread;
  end;

  -- commit eligibility
  for port: port_t do
    direct_ok[port] := false;
    direct_insert[port] := false;
    if direct[port].valid then
      h := direct[port].thread;
      direct_insert[port] := direct[port].insert;
      direct_ok[port] := !direct[port].blocked & !held(hold, pre[h].domain)
                         & !(pending_retag(pre, h) & held(hold, pre[h].target))
                         & (!direct_insert[port]
                            | (hold.state = INS_IDLE & !expiry_guarded(pre, pre[h].target)));
    end;
  end;
  chain_ok := false;
  if chain_q.valid then
    h := chain_q.thread;
    chain_ok := !held(hold, pre[h].domain) & !(pending_retag(pre, h) & held(hold, pre[h].target));
  end;
  shared_ok := false;
  shared_insert := false;
  if commit_q.valid then
    h := commit_q.thread;
    shared_insert := commit_q.insert;
    shared_ok := !commit_q.blocked & !held(hold, pre[h].domain)
                 & !(!commit_q.expiry & pending_retag(pre, h) & held(hold, pre[h].target))
                 & (!shared_insert
                    | (hold.state = INS_IDLE & !expiry_guarded(pre, pre[h].target)));
  end;
  others_waiting := direct_ok[0] | direct_ok[1] | (shared_ok & !commit_q.expiry);
  chain_go := chain_ok & (chain_q.index <= CHAIN_LIMIT | !others_waiting);

  -- one slot per cycle, none while the skid is full. A retried candidate, and
  -- any shared candidate while a retry waits for its pick, goes before the
  -- chain and the direct candidates.
  shared_ahead := shared_ok & (commit_q.retry | retry_q.valid);
  skid_busy := skid.valid;
  if skid_busy then
    source := SRC_NONE;
  elsif shared_ok & commit_q.expiry then
    source := SRC_SHARED;
  elsif shared_ahead then
    source := SRC_SHARED;
  elsif chain_go then
    source := SRC_CHAIN;
  elsif shared_ok & shared_first then
    source := SRC_SHARED;
  elsif direct_ok[0] then
    source := SRC_DIRECT0;
  elsif direct_ok[1] then
    source := SRC_DIRECT1;
  elsif shared_ok then
    source := SRC_SHARED;
  else
    source := SRC_NONE;
  end;

  fire := source != SRC_NONE;
  shared_lost := shared_ok & !commit_q.expiry & source != SRC_SHARED;
  expiry_lost := commit_q.valid & commit_q.expiry & !commit_q.blocked & source != SRC_SHARED;
  undefine win;
  win_insert := false;
  if source = SRC_SHARED then
    win := commit_q.thread;
    win_insert := commit_q.insert;
  elsif source = SRC_CHAIN then
    win := chain_q.thread;
  elsif source = SRC_DIRECT0 then
    win := direct[0].thread;
    win_insert := direct[0].insert;
  elsif source = SRC_DIRECT1 then
    win := direct[1].thread;
    win_insert := direct[1].insert;
  end;
  win_retag := fire & !(source = SRC_SHARED & commit_q.expiry) & pending_retag(pre, win);
  to_ins := fire & win_insert;
  fire_pair := fire & source = SRC_SHARED & commit_q.expiry & commit_q.paired;
  if to_ins & commit_q.valid & commit_q.expiry & !commit_q.blocked then
    error "hand-over beside an expiry at commit";
  end;

  -- commit: unlink, records, head move
  head_move.valid := false;
  gone_a.valid := false;
  gone_b.valid := false;
  unpark := false;
  if fire then
    if !pre[win].linked | !pre[win].head | !finished(pre, win) then
      error "commit of a thread that is not a finished head";
    end;
    gone_a.valid := true;
    gone_a.thread := win;
    last := win;
    if fire_pair then
      p := commit_q.pair;
      if pre[win].tail | pre[win].next != p | pre[p].state != DONE | pre[p].retag then
        error "paired successor is not a finished packet";
      end;
      gone_b.valid := true;
      gone_b.thread := p;
      last := p;
    end;
    if !pre[last].tail then
      head_move.valid := true;
      head_move.thread := pre[last].next;
    end;
    if to_ins then
      for z: thread_t do
        before[z][win] := false;
      end;
    else
      emit(pre, win, effective_domain(pre, win), win);
      if fire_pair then
        emit(pre, commit_q.pair, pre[commit_q.pair].domain, win);
      end;
    end;
    unpark := win_retag & !to_ins;
  end;

  -- skid and handshake
  retire.valid := false;
  if skid.valid then
    if ready then
      retire := skid;
      undefine skid;
      skid.valid := false;
    end;
  elsif fire & !to_ins then
    if ready then
      retire.valid := true;
      retire.thread := win;
      retire.paired := fire_pair;
      if fire_pair then
        retire.pair := commit_q.pair;
      end;
    else
      skid.valid := true;
      skid.thread := win;
      skid.paired := fire_pair;
      if fire_pair then
        skid.pair := commit_q.pair;
      end;
    end;
  end;

  -- turn engine: pick a pending thread, step the one picked last cycle
  taken.valid := false;
  for f: thread_t do
    if !taken.valid & pre[f].turn_pending then
      taken.valid := true;
      taken.thread := f;
    end;
  end;
  turn_set.valid := false;
  if step.valid then
    h := step.thread;
    if pre[h].linked & pre[h].stamp = step.stamp & pre[h].turn & pre[h].passed & !pre[h].tail then
      turn_set.valid := true;
      turn_set.thread := pre[h].next;
    end;
  end;

  -- inserter I0 and I1
  written := false;
  side_write := false;
  undefine written_domain;
  if ins.state = INS_MATCH then
    h := ins.thread;
    found := false;
    head_found := false;
    for q: thread_t do
      if pre[q].linked & pre[q].domain = ins.domain then
        if older(pre[q].stamp, pre[h].stamp)
           & (pre[q].tail | !older(pre[q].succ, pre[h].stamp)) then
          if found then
            error "two insertion points";
          end;
          found := true;
          ins.pred := q;
        end;
        if pre[q].head then
          if head_found then
            error "two heads in one domain";
          end;
          head_found := true;
          ins.head := q;
        end;
      end;
    end;
    -- a link in L2 that makes itself the head of the domain
    if link2.valid & link2.domain = ins.domain
       & (!link2.has_tail | !pre[link2.tail].linked) then
      if head_found then
        error "two heads in one domain";
      end;
      head_found := true;
      ins.head := link2.thread;
    end;
    ins.pred_found := found;
    ins.head_found := head_found;
    if !found then
      undefine ins.pred;
    end;
    if !head_found then
      undefine ins.head;
    end;
    ins.state := INS_WRITE;
  elsif ins.state = INS_WRITE then
    h := ins.thread;
    if ins.pred_found then
      needs_side := pre[ins.pred].tail;
    else
      needs_side := !ins.head_found;
    end;
    if !needs_side | !buffer.valid then
      written := true;
      written_domain := ins.domain;
      side_write := needs_side;
    end;
  end;

  -- L1 link check
  link_fire := false;
  undefine new_link2;
  new_link2.valid := false;
  if link.valid & !held(hold, link.domain) then
    h := link.thread;
    if buffer.valid & buffer.domain = link.domain then
      tl.valid := true;
      tl.thread := buffer.thread;
    else
      tl := dt[link.domain];
    end;
    -- the link in L2 is the tail of its domain, not yet passed
    in_flight_tail := tl.valid & link2.valid & link2.thread = tl.thread
                      & link2.domain = link.domain;
    if in_flight_tail then
      in_domain := true;
      tail_turn := false;
    else
      in_domain := tl.valid & pre[tl.thread].linked & pre[tl.thread].domain = link.domain;
      if in_domain & !pre[tl.thread].tail then
        error "domain table points inside its list";
      end;
      tail_turn := in_domain & pre[tl.thread].turn & pre[tl.thread].passed;
    end;
    link_fire := true;
    new_link2.valid := true;
    new_link2.thread := h;
    new_link2.domain := link.domain;
    new_link2.has_tail := in_domain;
    if in_domain then
      new_link2.tail := tl.thread;
    end;
    new_link2.turn := tail_turn;
  end;
  link_ready := (!link.valid | link_fire) & !(buffer.valid & buffer.waited);

  -- L2 link write. A tail that left in the L1 cycle is unlinked in the
  -- table by now, and one that leaves in this cycle is in the commit.
  l2_tail := false;
  if link2.valid & link2.has_tail then
    l2_tail := pre[link2.tail].linked
               & !(gone_a.valid & gone_a.thread = link2.tail)
               & !(gone_b.valid & gone_b.thread = link2.tail);
  end;

  -- table update, in the order of the RTL
  if link2.valid then
    h := link2.thread;
    l2_head := !l2_tail;
    nx[h].state := RUN;
    nx[h].linked := true;
    nx[h].tail := true;
    undefine nx[h].next;
    undefine nx[h].succ;
    nx[h].head := l2_head;
    nx[h].turn := l2_head | link2.turn;
    nx[h].passed := false;
    nx[h].turn_pending := false;
    nx[h].retag := false;
    nx[h].dropped := false;
    nx[h].freed := false;
    nx[h].parked := false;
    if l2_tail then
      nx[link2.tail].next := h;
      nx[link2.tail].succ := pre[h].stamp;
      nx[link2.tail].tail := false;
    end;
  end;

  for port: port_t do
    if accept[port] then
      t_in := cmp_q[port].thread;
      nx[t_in].state := DONE;
      nx[t_in].passed := true;
      nx[t_in].retag := cmp_q[port].retag;
      if cmp_q[port].retag then
        nx[t_in].target := cmp_q[port].target;
      end;
      for x: thread_t do
        before[t_in][x] := x != t_in & waiting_retag(pre, x);
      end;
    end;
    if late[port] then
      nx[cmp_q[port].thread].freed := true;
    end;
  end;

  if expired.valid then
    t_in := expired.thread;
    nx[t_in].state := QUAR;
    nx[t_in].passed := true;
    nx[t_in].dropped := false;
    nx[t_in].freed := false;
    nx[t_in].retag := false;
    for x: thread_t do
      before[t_in][x] := x != t_in & waiting_retag(pre, x);
    end;
  end;
  if skipped.valid then
    nx[skipped.thread].passed := true;
  end;

  if gone_a.valid then
    h := gone_a.thread;
    nx[h].linked := false;
    nx[h].head := false;
    nx[h].tail := false;
    nx[h].turn := false;
    nx[h].parked := false;
    undefine nx[h].next;
    undefine nx[h].succ;
    if !to_ins then
      nx[h].retag := false;
      undefine nx[h].target;
      undefine nx[h].domain;
      undefine nx[h].stamp;
    end;
  end;
  if gone_b.valid then
    h := gone_b.thread;
    nx[h].linked := false;
    nx[h].head := false;
    nx[h].tail := false;
    nx[h].turn := false;
    nx[h].parked := false;
    undefine nx[h].next;
    undefine nx[h].succ;
    nx[h].retag := false;
    undefine nx[h].target;
    undefine nx[h].domain;
    undefine nx[h].stamp;
  end;
  if head_move.valid then
    nx[head_move.thread].head := true;
    nx[head_move.thread].turn := true;
  end;

  if retire.valid then
    if nx[retire.thread].state = QUAR then
      nx[retire.thread].dropped := true;
    else
      clear_entry(nx[retire.thread], retire.thread);
    end;
    if retire.paired then
      clear_entry(nx[retire.pair], retire.pair);
    end;
  end;
  for t: thread_t do
    if nx[t].state = QUAR & nx[t].dropped & nx[t].freed then
      clear_entry(nx[t], t);
    end;
  end;

  if written then
    h := ins.thread;
    nx[h].domain := ins.domain;
    nx[h].linked := true;
    nx[h].retag := false;
    undefine nx[h].target;
    if ins.pred_found then
      p := ins.pred;
      nx[h].head := false;
      nx[h].tail := pre[p].tail;
      if pre[p].tail then
        undefine nx[h].next;
        undefine nx[h].succ;
      else
        nx[h].next := pre[p].next;
        nx[h].succ := pre[p].succ;
      end;
      nx[h].turn := pre[p].turn & pre[p].passed;
      nx[p].next := h;
      nx[p].succ := pre[h].stamp;
      nx[p].tail := false;
    elsif ins.head_found then
      nx[h].head := true;
      nx[h].tail := false;
      nx[h].next := ins.head;
      nx[h].succ := pre[ins.head].stamp;
      nx[h].turn := true;
      nx[ins.head].head := false;
    else
      nx[h].head := true;
      nx[h].tail := true;
      undefine nx[h].next;
      undefine nx[h].succ;
      nx[h].turn := true;
    end;
  end;

  if turn_set.valid & nx[turn_set.thread].linked then
    nx[turn_set.thread].turn := true;
  end;

  -- A head held back by the query is parked, unless a pending re-tag went
  -- away since its query ran.
  unpark := unpark | written;
  for t: thread_t do
    park[t] := false;
  end;
  if !unpark_q & !unpark then
    for port: port_t do
      if direct[port].valid & direct[port].blocked then
        park[direct[port].thread] := true;
      end;
    end;
    if commit_q.valid & commit_q.blocked then
      park[commit_q.thread] := true;
    end;
  end;
  for t: thread_t do
    if park[t] & nx[t].linked then
      nx[t].parked := true;
    end;
    if unpark & nx[t].state != FREE then
      nx[t].parked := false;
    end;
  end;

  -- a turn step is owed when a listed entry newly holds the turn and has passed
  for t: thread_t do
    if nx[t].state != FREE then
      old_ready := pre[t].linked & pre[t].turn & pre[t].passed;
      nx[t].turn_pending := nx[t].linked
        & ((pre[t].turn_pending & !(taken.valid & taken.thread = t))
           | (nx[t].turn & nx[t].passed & !old_ready));
    end;
  end;

  -- domain table write port and side-write buffer (both domains in one bank)
  old_buffer := buffer;
  if link_fire then
    dt[link.domain].valid := true;
    dt[link.domain].thread := link.thread;
    if buffer.valid then
      if buffer.domain = link.domain then
        undefine buffer;
        buffer.valid := false;
      else
        buffer.waited := true;
      end;
    end;
  elsif buffer.valid then
    dt[buffer.domain].valid := true;
    dt[buffer.domain].thread := buffer.thread;
    undefine buffer;
    buffer.valid := false;
  end;
  if side_write then
    if old_buffer.valid then
      error "side write while the buffer is full";
    end;
    buffer.valid := true;
    buffer.domain := ins.domain;
    buffer.thread := ins.thread;
    buffer.waited := false;
  end;

  -- inserter state
  if written then
    undefine ins;
    ins.state := INS_IDLE;
  end;
  if to_ins then
    if ins.state != INS_IDLE then
      error "inserter started while busy";
    end;
    ins.state := INS_MATCH;
    ins.thread := win;
    ins.domain := pre[win].target;
  end;

  -- direct candidates leave when they could commit, whether they won the slot
  -- or not, when held back, or when they lose their place
  for port: port_t do
    new_direct[port] := direct[port];
    if direct[port].valid then
      h := direct[port].thread;
      if direct_ok[port]
         | direct[port].blocked
         | (gone_a.valid & gone_a.thread = h) | (gone_b.valid & gone_b.thread = h)
         | (written & written_domain = pre[h].domain) then
        undefine new_direct[port];
        new_direct[port].valid := false;
      end;
    end;
    if !new_direct[port].valid & accept[port] then
      h := cmp_q[port].thread;
      if (pre[h].head | (head_move.valid & head_move.thread = h))
         & !(written & written_domain = pre[h].domain) then
        if cmp_q[port].retag then
          e := cmp_q[port].target;
        else
          e := pre[h].domain;
        end;
        pending := query_pending(pre, e, pre[h].stamp);
        new_direct[port].valid := true;
        new_direct[port].thread := h;
        new_direct[port].blocked := pending & !cmp_q[port].retag;
        new_direct[port].insert := cmp_q[port].retag
                                   & (pending | query_older(pre, e, pre[h].stamp));
      end;
    end;
  end;

  -- shared path: pick register, then query and RAM read into the commit register
  for t: thread_t do
    busy[t] := false;
  end;
  for port: port_t do
    if direct[port].valid then
      busy[direct[port].thread] := true;
    end;
  end;
  if chain_q.valid then
    busy[chain_q.thread] := true;
  end;
  if pick_q.valid then
    busy[pick_q.thread] := true;
  end;
  if commit_q.valid then
    busy[commit_q.thread] := true;
    if commit_q.paired then
      busy[commit_q.pair] := true;
    end;
  end;

  -- expected commit from flops, for the chain lookup
  slow_p := commit_q.valid & !commit_q.blocked & !held(hold, pre[commit_q.thread].domain);
  chain_p := chain_q.valid & !held(hold, pre[chain_q.thread].domain);
  for port: port_t do
    direct_p[port] := direct[port].valid & !direct[port].blocked
                      & !held(hold, pre[direct[port].thread].domain);
  end;

  if skid_busy then
    predicted := SRC_NONE;
  elsif slow_p & commit_q.expiry then
    predicted := SRC_SHARED;
  elsif slow_p & (commit_q.retry | retry_q.valid) then
    predicted := SRC_SHARED;
  elsif chain_p then
    predicted := SRC_CHAIN;
  elsif slow_p & shared_first then
    predicted := SRC_SHARED;
  elsif direct_p[0] then
    predicted := SRC_DIRECT0;
  elsif direct_p[1] then
    predicted := SRC_DIRECT1;
  elsif slow_p then
    predicted := SRC_SHARED;
  else
    predicted := SRC_NONE;
  end;
  undefine predicted_thread;
  undefine chain_next;
  chain_next.valid := false;
  if predicted = SRC_SHARED then
    if commit_q.paired then
      predicted_thread := commit_q.pair;
    else
      predicted_thread := commit_q.thread;
    end;
  elsif predicted = SRC_CHAIN then
    predicted_thread := chain_q.thread;
  elsif predicted = SRC_DIRECT0 then
    predicted_thread := direct[0].thread;
  elsif predicted = SRC_DIRECT1 then
    predicted_thread := direct[1].thread;
  end;
  -- No chain is looked up behind a refused pair. The RTL's successor copy
  -- then holds the stamp of the pair's successor, which is stale.
  if predicted != SRC_NONE & pre[predicted_thread].linked & !pre[predicted_thread].tail
     & !(predicted = SRC_SHARED & commit_q.pair_refused) then
    chain_next.valid := true;
    chain_next.thread := pre[predicted_thread].next;
  end;

  -- own re-tag of the source, when it is released at once
  undefine own;
  own.valid := false;
  if predicted = SRC_CHAIN then
    own.valid := true;
    own.thread := chain_q.thread;
  elsif predicted = SRC_SHARED & !commit_q.expiry then
    own.valid := pending_retag(pre, commit_q.thread) & !commit_q.insert;
    own.thread := commit_q.thread;
  elsif predicted = SRC_DIRECT0 | predicted = SRC_DIRECT1 then
    if predicted = SRC_DIRECT0 then
      h := direct[0].thread;
      own.valid := pending_retag(pre, h) & !direct[0].insert;
    else
      h := direct[1].thread;
      own.valid := pending_retag(pre, h) & !direct[1].insert;
    end;
    own.thread := h;
  end;

  -- The short query takes the successor's stamp. A re-tag successor chains
  -- only if it would be released at once, and not behind a pair, whose
  -- successor copy does not carry the re-tag.
  chain_found := false;
  if chain_next.valid then
    h := chain_next.thread;
    retag := pending_retag(pre, h);
    e := effective_domain(pre, h);
    chain_found := pre[h].linked & finished(pre, h)
                   & !query_pending_except(pre, e, pre[h].stamp, own)
                   & !(retag & e != pre[h].domain & query_older(pre, e, pre[h].stamp))
                   & !(retag & predicted = SRC_SHARED & commit_q.paired)
                   & !(pick_q.valid & pick_q.expiry);
  end;

  -- successor paired with an expired head
  pair_found := false;
  pair_ready := false;
  if pick_q.valid & pick_q.expiry then
    h := pick_q.thread;
    if !pre[h].tail then
      p := pre[h].next;
      pair_ready := pre[p].linked & pre[p].state = DONE & !pre[p].retag;
      pair_found := pair_ready & !query_pending(pre, pre[h].domain, pre[p].stamp);
    end;
  end;

  -- RAM read ports: the shared path first, and a chain whose read would
  -- collide with it is not formed
  pick_leave := false;
  pick_grant := false;
  if pick_q.valid then
    h := pick_q.thread;
    pick_leave := (gone_a.valid & gone_a.thread = h) | (gone_b.valid & gone_b.thread = h)
                  | (written & written_domain = pre[h].domain);
    needs_context := false;
    for port: port_t do
      needs_record[port] := false;
    end;
    if pick_q.expiry then
      needs_context := true;
      if pair_found then
        needs_record[port_of(pre[h].next)] := true;
      end;
    elsif pre[h].state = QUAR then
      needs_context := true;
    else
      needs_record[port_of(h)] := true;
    end;
    pick_grant := !pick_leave;
    if !pick_q.expiry & chain_found then
      if pre[chain_next.thread].state = QUAR & needs_context then
        chain_found := false;
      end;
      if pre[chain_next.thread].state = DONE & needs_record[port_of(chain_next.thread)] then
        chain_found := false;
      end;
    end;
  end;

  -- next commit register of the shared path
  undefine new_commit;
  new_commit.valid := false;
  if pick_grant then
    h := pick_q.thread;
    retag := !pick_q.expiry & pending_retag(pre, h);
    if retag then
      e := pre[h].target;
    else
      e := pre[h].domain;
    end;
    if !(written & written_domain = pre[h].domain) then
      pending := query_pending(pre, e, pre[h].stamp);
      new_commit.valid := true;
      new_commit.thread := h;
      new_commit.expiry := pick_q.expiry;
      new_commit.blocked := pending & !retag;
      new_commit.insert := retag & (pending | query_older(pre, e, pre[h].stamp));
      new_commit.paired := pair_found;
      new_commit.pair_refused := pair_ready & !pair_found;
      if pair_found then
        new_commit.pair := pre[h].next;
      end;
      new_commit.retry := pick_q.retry;
    end;
  end;

  -- Next pick register, which moves on every cycle. The oldest kept expiry
  -- takes it, or is cleared if its thread is no longer releasable, and
  -- otherwise an expiry of a head. Otherwise a waiting retry is picked again,
  -- without moving the pointer, or cleared if its thread is no longer
  -- releasable. Otherwise the round-robin pick of the releasable mask. The
  -- pointer moves past the pick even if the query later holds it back, or a
  -- blocked head would starve the others.
  expiry_apply := expired.valid
                  & (pre[expired.thread].head | (head_move.valid & head_move.thread = expired.thread));
  keep_take := keep_q[0].valid;
  expiry_take := expiry_apply & !keep_take;
  keep_ok := false;
  keep_written := false;
  for k: keep_index_t do
    if keep_q[k].valid & busy[keep_q[k].thread] then
      error "kept expiry also in a candidate register";
    end;
  end;
  if keep_take then
    f := keep_q[0].thread;
    keep_ok := pre[f].linked & finished(pre, f) & pre[f].head & !pre[f].parked;
    keep_written := written & written_domain = pre[f].domain;
  end;
  undefine new_pick;
  new_pick.valid := false;
  new_retry := retry_q;
  if keep_take | expiry_take then
    if keep_take then
      f := keep_q[0].thread;
    else
      f := expired.thread;
    end;
    if !keep_take | keep_ok then
      new_pick.valid := true;
      new_pick.thread := f;
      new_pick.expiry := true;
      new_pick.retry := false;
    end;
  elsif !expired.valid then
    take.valid := false;
    if retry_q.valid then
      f := retry_q.thread;
      if pre[f].linked & finished(pre, f) & pre[f].head & !pre[f].parked & !busy[f] then
        take := retry_q;
      end;
      undefine new_retry;
      new_retry.valid := false;
    else
      for k: 0..THREADS-1 do
        f := (pick_rr + k) % THREADS;
        if !take.valid & pre[f].linked & finished(pre, f) & pre[f].head & !pre[f].parked
           & !busy[f] then
          take.valid := true;
          take.thread := f;
        end;
      end;
      if take.valid then
        pick_rr := (take.thread + 1) % THREADS;
      end;
    end;
    if take.valid then
      new_pick.valid := true;
      new_pick.thread := take.thread;
      new_pick.expiry := false;
      new_pick.retry := retry_q.valid;
    end;
  end;
  if shared_lost then
    new_retry.valid := true;
    new_retry.thread := commit_q.thread;
  end;
  if new_pick.valid & written & written_domain = pre[new_pick.thread].domain then
    undefine new_pick;
    new_pick.valid := false;
  end;

  undefine query_guard;
  query_guard.valid := false;
  if keep_take then
    query_guard.valid := true;
    query_guard.domain := pre[keep_q[0].thread].domain;
  elsif expired.valid then
    query_guard.valid := true;
    query_guard.domain := pre[expired.thread].domain;
  end;

  -- Keep, oldest first. Entry 0 stays while an insertion is written into its
  -- domain and leaves once taken or cleared. Behind it come an expiry lost at
  -- commit, one dropped in the query stage, and an applied expiry that finds
  -- the keep busy or is dropped at its pick. One that finds both entries
  -- full is left to the mask.
  for k: offer_index_t do
    offer[k].valid := false;
  end;
  if keep_written then
    offer[0] := keep_q[0];
  end;
  offer[1] := keep_q[1];
  if expiry_lost then
    offer[2].valid := true;
    offer[2].thread := commit_q.thread;
  end;
  if pick_q.valid & pick_q.expiry & written & written_domain = pre[pick_q.thread].domain then
    offer[3].valid := true;
    offer[3].thread := pick_q.thread;
  end;
  if expiry_apply & (keep_take | (written & written_domain = pre[expired.thread].domain)) then
    offer[4].valid := true;
    offer[4].thread := expired.thread;
  end;
  for k: keep_index_t do
    undefine new_keep[k];
    new_keep[k].valid := false;
  end;
  for k: offer_index_t do
    if offer[k].valid then
      if !new_keep[0].valid then
        new_keep[0] := offer[k];
      elsif !new_keep[1].valid then
        new_keep[1] := offer[k];
      else
        expiry_due[offer[k].thread] := false;
      end;
    end;
  end;

  -- checker: an expiry applied to a head stays owed until it commits, is
  -- held back by its query, is cleared at its pick, or finds the keep full
  if expiry_apply then
    expiry_due[expired.thread] := true;
  end;
  if keep_take & !keep_ok & !keep_written then
    expiry_due[keep_q[0].thread] := false;
  end;
  if commit_q.valid & commit_q.expiry & commit_q.blocked then
    expiry_due[commit_q.thread] := false;
  end;
  if gone_a.valid then
    expiry_due[gone_a.thread] := false;
  end;

  -- next chain register
  undefine new_chain;
  new_chain.valid := false;
  if chain_found & fire & source = predicted
     & !(written & written_domain = pre[chain_next.thread].domain) then
    if own.valid & !(gone_a.valid & gone_a.thread = own.thread & !to_ins) then
      error "re-tag left out of a chain query is not released";
    end;
    new_chain.valid := true;
    new_chain.thread := chain_next.thread;
    if predicted = SRC_CHAIN then
      if chain_q.index > CHAIN_LIMIT then
        new_chain.index := chain_q.index;
      else
        new_chain.index := chain_q.index + 1;
      end;
    else
      new_chain.index := 1;
    end;
  end;

  if source = SRC_SHARED then
    shared_first := false;
  elsif shared_ok then
    shared_first := true;
  end;
  unpark_q := unpark;

  -- turn step register
  undefine step;
  step.valid := false;
  if taken.valid then
    step.valid := true;
    step.thread := taken.thread;
    step.stamp := pre[taken.thread].stamp;
  end;

  -- L0, with the stamp-span guard
  free_found := false;
  for t: thread_t do
    if !free_found & pre[t].state = FREE then
      free_found := true;
      f := t;
    end;
  end;
  room := forall t: thread_t do
    (!(in_flight(pre, t) | pre[t].state = RESERVED)
     | (STAMPS - pre[t].stamp) % STAMPS < HALF)
  end
  & (!step.valid | (STAMPS - step.stamp) % STAMPS < HALF);
  if link_fire then
    undefine link;
    link.valid := false;
  end;
  if link_ready & dispatch_on & free_found & room then
    link.valid := true;
    link.thread := f;
    link.domain := dispatch_domain;
    dispatched := true;
    nx[f].state := RESERVED;
    nx[f].domain := dispatch_domain;
    nx[f].stamp := 0;
  end;

  -- handshakes of this cycle, registered for C1 and the expiry stage
  for port: port_t do
    undefine new_cmp[port];
    new_cmp[port].valid := false;
  end;
  undefine new_expire;
  new_expire.valid := false;
  drain_input := false;
  if drain then
    for t: thread_t do
      if !drain_input & event_ok(EV_EXPIRE, t) then
        drain_input := true;
        new_expire.valid := true;
        new_expire.thread := t;
      end;
    end;
    for t: thread_t do
      if !drain_input & pre[t].state = QUAR & !pre[t].freed & !pending_completion(t) then
        drain_input := true;
        new_cmp[port_of(t)].valid := true;
        new_cmp[port_of(t)].thread := t;
        new_cmp[port_of(t)].retag := false;
      end;
    end;
    progress := drain_input | released;
  end;
  if port0 != 0 then
    new_cmp[0].valid := true;
    new_cmp[0].thread := (port0 - 1) / DOMAINS;
    new_cmp[0].retag := (port0 - 1) % DOMAINS != 0;
    if new_cmp[0].retag then
      new_cmp[0].target := retag_target(port0, pre[new_cmp[0].thread].domain);
    end;
  end;
  if port1 != 0 then
    new_cmp[1].valid := true;
    new_cmp[1].thread := 2;
    new_cmp[1].retag := false;
  end;
  if !drain & event_kind = EV_EXPIRE then
    new_expire.valid := true;
    new_expire.thread := event_thread;
  end;

  -- Stamps are kept relative to the next one to be issued, so every dispatch
  -- moves all stored stamps down by one. Wrapped compares are unchanged by it.
  if dispatched then
    for t: thread_t do
      if nx[t].state != FREE & !isundefined(nx[t].stamp) then
        nx[t].stamp := (nx[t].stamp + STAMPS - 1) % STAMPS;
      end;
      if nx[t].state != FREE & !isundefined(nx[t].succ) then
        nx[t].succ := (nx[t].succ + STAMPS - 1) % STAMPS;
      end;
    end;
    if step.valid then
      step.stamp := (step.stamp + STAMPS - 1) % STAMPS;
    end;
  end;

  -- clock edge
  th := nx;
  released := false;
  if drain then
    if progress | (forall t: thread_t do nx[t].state = FREE end) then
      stall := 0;
    elsif stall = STALL_LIMIT - 1 then
      error "no progress while draining";
    else
      stall := stall + 1;
    end;
  end;
  link2 := new_link2;
  cmp_q := new_cmp;
  expire_q := new_expire;
  direct := new_direct;
  pick_q := new_pick;
  commit_q := new_commit;
  chain_q := new_chain;
  retry_q := new_retry;
  keep_q := new_keep;
end;
end;

-- list integrity

function table_names(d: domain_t; t: thread_t): boolean;
begin
  if buffer.valid & buffer.domain = d then
    return buffer.thread = t;
  end;
  return dt[d].valid & dt[d].thread = t;
end;

function predecessors(t: thread_t): 0..THREADS;
var c: 0..THREADS;
begin
  c := 0;
  for u: thread_t do
    if u != t & th[u].linked & !th[u].tail & th[u].next = t then
      c := c + 1;
    end;
  end;
  return c;
end;

invariant "every listed thread has one predecessor or is the head"
  forall t: thread_t do
    !th[t].linked | (th[t].head -> predecessors(t) = 0) & (!th[t].head -> predecessors(t) = 1)
  end;

invariant "links stay in the domain and in stamp order without gaps"
  forall t: thread_t do
    !th[t].linked | th[t].tail
    | (th[th[t].next].linked & th[th[t].next].domain = th[t].domain
       & th[t].succ = th[th[t].next].stamp
       & older(th[t].stamp, th[th[t].next].stamp)
       & !exists u: thread_t do
           th[u].linked & th[u].domain = th[t].domain
           & older(th[t].stamp, th[u].stamp) & older(th[u].stamp, th[th[t].next].stamp)
         end)
  end;

-- A re-tagged packet in the inserter may be older than the head of its new
-- domain, because the inserter puts it in front when no older packet is left.
-- The record check still counts it as a member of that domain.
invariant "head is the oldest and tail the youngest of its domain"
  forall t: thread_t do
    !th[t].linked
    | ((th[t].head -> !exists u: thread_t do
          th[u].linked & th[u].domain = th[t].domain & older(th[u].stamp, th[t].stamp)
        end)
       & (th[t].tail -> !exists u: thread_t do
          th[u].linked & th[u].domain = th[t].domain & older(th[t].stamp, th[u].stamp)
        end))
  end;

-- While a link waits in L2 the table already names it, and its tail
-- is still flagged in the thread table.
invariant "domain table names the tail of every non-empty domain"
  forall t: thread_t do
    !(th[t].linked & th[t].tail)
    | table_names(th[t].domain, t)
    | (link2.valid & link2.has_tail & link2.tail = t & link2.domain = th[t].domain
       & table_names(th[t].domain, link2.thread))
  end;

invariant "a thread off its lists is in the inserter"
  forall t: thread_t do
    !in_inserter(th, t) | (ins.state != INS_IDLE & ins.thread = t)
  end;

invariant "linked stamps within half the range"
  forall a: thread_t do forall b: thread_t do
    !(in_flight(th, a) & in_flight(th, b)) | a = b
    | older(th[a].stamp, th[b].stamp) | older(th[b].stamp, th[a].stamp)
  end end;

-- ordered turn

invariant "turn never ahead of an older thread that has not passed"
  forall t: thread_t do
    !(th[t].linked & th[t].turn)
    | !exists u: thread_t do
        in_flight(th, u) & list_domain(th, u) = th[t].domain & older(th[u].stamp, th[t].stamp)
        & !th[u].passed
      end
  end;

invariant "head holds the turn"
  forall t: thread_t do
    !(th[t].linked & th[t].head) | th[t].turn
  end;

invariant "turn reaches every waiting thread once the engine is idle"
  (exists t: thread_t do th[t].turn_pending end)
  | step.valid | cmp_q[0].valid | cmp_q[1].valid | expire_q.valid
  | forall t: thread_t do
      !(th[t].state = RUN & !th[t].passed)
      | th[t].turn
      | exists u: thread_t do
          in_flight(th, u) & list_domain(th, u) = th[t].domain & older(th[u].stamp, th[t].stamp)
          & !th[u].passed
        end
    end;

-- re-tag hold

-- A re-tag that finds an older pending re-tag into its target goes to the
-- inserter and waits in the target, so a parked head is never a re-tag and
-- always has its own older re-tag to wait for.
invariant "a parked head waits only for an older re-tag into its own domain"
  forall t: thread_t do
    !(th[t].linked & th[t].parked)
    | (!pending_retag(th, t)
       & exists p: thread_t do
           pending_retag(th, p) & th[p].target = th[t].domain & older(th[p].stamp, th[t].stamp)
         end)
  end;

-- kept expiry

invariant "an expiry applied to a head is never lost"
  forall t: thread_t do
    !expiry_due[t]
    | (pick_q.valid & pick_q.expiry & pick_q.thread = t)
    | (commit_q.valid & commit_q.expiry & commit_q.thread = t)
    | exists k: keep_index_t do keep_q[k].valid & keep_q[k].thread = t end
  end;

-- exactly once

invariant "record count follows thread state"
  forall t: thread_t do
    (in_flight(th, t) -> records[t] = 0)
    & (th[t].state = QUAR & !th[t].linked & th[t].dropped -> records[t] = 1)
    & (th[t].state = FREE -> records[t] = 0)
  end;

-- progress

rule "start draining"
  !drain
==>
begin
  drain := true;
  stall := 0;
end;

rule "drained"
  drain & !link.valid & !link2.valid & !skid.valid & ins.state = INS_IDLE
  & forall t: thread_t do th[t].state = FREE end
==>
begin
  drain := false;
  stall := 0;
end;
