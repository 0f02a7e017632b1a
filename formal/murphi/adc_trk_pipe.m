-- Order tracker pipeline, one rule firing per clock cycle

const
  THREADS: 3;
  DOMAINS: 2;
  STAMPS: 6;
  HALF: 3;
  CHAIN_LIMIT: 1;
  STALL_LIMIT: 16;

type
  thread_t: 0..THREADS-1;
  domain_t: scalarset(DOMAINS);
  stamp_t: 0..STAMPS-1;

  -- RESERVED is a thread taken from the pool whose link is still in flight
  state_t: enum { FREE, RESERVED, RUN, DONE, QUAR };
  event_t: enum { EV_NONE, EV_EXPIRE, EV_SKIP };
  action_t: enum { RELEASE, INSERT };

  entry_t: record
    state: state_t;
    domain: domain_t;
    stamp: stamp_t;
    head: boolean;
    tail: boolean;
    next: thread_t;
    succ: stamp_t;
    turn: boolean;
    passed: boolean;
    retag: boolean;
    target: domain_t;
    moving: boolean;
    drop_out: boolean;
    rejoin: boolean;
  end;

  tail_t: record
    valid: boolean;
    thread: thread_t;
  end;

  buffer_t: record
    valid: boolean;
    domain: domain_t;
    thread: thread_t;
    age: 0..2;
  end;

  link_stage_t: record
    valid: boolean;
    thread: thread_t;
    domain: domain_t;
    tail: tail_t;
  end;

  completion_t: record
    valid: boolean;
    thread: thread_t;
    retag: boolean;
    target: domain_t;
  end;

  update_event_t: record
    kind: event_t;
    thread: thread_t;
  end;

  turn_event_t: record
    valid: boolean;
    stamp: stamp_t;
    domain: domain_t;
  end;

  release_stage_t: record
    valid: boolean;
    thread: thread_t;
    action: action_t;
    paired: boolean;
    chain: 0..CHAIN_LIMIT;
  end;

  inserter_t: record
    valid: boolean;
    thread: thread_t;
    domain: domain_t;
  end;

  hold_t: record
    valid: boolean;
    domain: domain_t;
  end;

  table_t: array[thread_t] of entry_t;

var
  th: table_t;
  dt: array[domain_t] of tail_t;
  buffer: buffer_t;
  link: link_stage_t;
  cmp_q: array[0..1] of completion_t;
  event_q: update_event_t;
  turn_ev: array[thread_t] of turn_event_t;
  rel: release_stage_t;
  rr: thread_t;
  ins: inserter_t;
  hold: hold_t;

  -- Drain mode stops dispatch and lets the watchdog expire every running
  -- thread, one per cycle, with a late completion for each quarantined one.
  -- The release engine must then make progress within STALL_LIMIT cycles.
  drain: boolean;
  stall: 0..STALL_LIMIT;

  -- checker state
  records: array[thread_t] of 0..1;
  released: boolean;
  before: array[thread_t] of array[thread_t] of boolean;

-- helpers on a table snapshot

function older(a: stamp_t; b: stamp_t): boolean;
begin
  return a != b & (b + STAMPS - a) % STAMPS < HALF;
end;

function in_list(var tb: table_t; t: thread_t): boolean;
begin
  return (tb[t].state = RUN | tb[t].state = DONE | (tb[t].state = QUAR & !tb[t].drop_out))
       & !tb[t].moving;
end;

function in_flight(var tb: table_t; t: thread_t): boolean;
begin
  return tb[t].state = RUN | tb[t].state = DONE | (tb[t].state = QUAR & !tb[t].drop_out);
end;

function finished(var tb: table_t; t: thread_t): boolean;
begin
  return tb[t].state = DONE | (tb[t].state = QUAR & !tb[t].drop_out);
end;

function pending_retag(var tb: table_t; t: thread_t): boolean;
begin
  return tb[t].state = DONE & tb[t].retag & !tb[t].moving;
end;

function port_of(t: thread_t): 0..1;
begin
  if t < 2 then
    return 0;
  end;
  return 1;
end;

procedure clear_entry(var e: entry_t; t: thread_t);
begin
  if e.state != FREE & records[t] != 1 then
    error "thread freed before its packet was released";
  end;
  records[t] := 0;
  e.state := FREE;
  undefine e.domain;
  undefine e.stamp;
  undefine e.head;
  undefine e.tail;
  undefine e.next;
  undefine e.succ;
  undefine e.turn;
  undefine e.passed;
  undefine e.retag;
  undefine e.target;
  undefine e.moving;
  undefine e.drop_out;
  undefine e.rejoin;
end;

procedure raise_turn(t: thread_t; var tb: table_t);
begin
  turn_ev[t].valid := true;
  turn_ev[t].stamp := tb[t].stamp;
  turn_ev[t].domain := tb[t].domain;
end;

-- record set of one packet, with the order and exactly-once checks
procedure emit(var tb: table_t; t: thread_t; d: domain_t; gone: thread_t);
begin
  for u: thread_t do
    if u != t & u != gone & in_flight(tb, u) then
      if tb[u].domain = d & !pending_retag(tb, u) & older(tb[u].stamp, tb[t].stamp) then
        error "record overtakes an older packet of its domain";
      end;
      if before[t][u] & pending_retag(tb, u) & tb[u].target = d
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

-- One-cycle query on a release candidate. The thread released in the same
-- cycle is left out because it is gone by the time the candidate releases.
function query_blocked(var tb: table_t; c: thread_t; s: stamp_t; e: domain_t;
                       gone_a: thread_t; gone_b: thread_t; gone_valid: boolean): boolean;
begin
  return exists p: thread_t do
    p != c & !(gone_valid & (p = gone_a | p = gone_b)) & pending_retag(tb, p)
    & tb[p].target = e & older(tb[p].stamp, s)
  end;
end;

function query_older(var tb: table_t; c: thread_t; e: domain_t;
                     gone_a: thread_t; gone_b: thread_t; gone_valid: boolean): boolean;
begin
  return exists p: thread_t do
    p != c & !(gone_valid & (p = gone_a | p = gone_b)) & in_flight(tb, p)
    & tb[p].domain = e & !pending_retag(tb, p) & older(tb[p].stamp, tb[c].stamp)
  end;
end;

startstate
begin
  for t: thread_t do
    th[t].state := FREE;
    records[t] := 0;
    clear_entry(th[t], t);
    undefine turn_ev[t];
    turn_ev[t].valid := false;
    records[t] := 0;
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
  for p: 0..1 do
    undefine cmp_q[p];
    cmp_q[p].valid := false;
  end;
  undefine event_q;
  event_q.kind := EV_NONE;
  undefine rel;
  rel.valid := false;
  undefine ins;
  ins.valid := false;
  undefine hold;
  hold.valid := false;
  rr := 0;
  drain := false;
  stall := 0;
  released := false;
end;

function pending_completion(t: thread_t): boolean;
begin
  return cmp_q[port_of(t)].valid & cmp_q[port_of(t)].thread = t;
end;

-- Port 0 serves threads 0 and 1, port 1 thread 2. Choice 0 is idle, then
-- plain and re-tag completions per thread. Thread 2 never re-tags, to keep
-- the state count down.
function completion_ok(choice: 0..4; port: 0..1): boolean;
var t: thread_t;
var retag: boolean;
begin
  if choice = 0 then
    return true;
  end;
  if port = 0 then
    t := (choice - 1) / 2;
  else
    if choice > 1 then
      return false;
    end;
    t := 2;
  end;
  retag := choice % 2 = 0;
  return !pending_completion(t)
         & (th[t].state = RUN | (th[t].state = QUAR & !th[t].rejoin & !retag));
end;

-- At most two inputs per cycle, and two only where they meet on shared state:
-- a dispatch with a completion, two completions, or a completion with an
-- expiry or skip of the same thread.
function inputs_ok(dispatch_on: boolean; port0: 0..4; port1: 0..1; kind: event_t;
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
  return (port0 != 0 & (port0 - 1) / 2 = t) | (port1 != 0 & t = 2);
end;

function event_ok(kind: event_t; t: thread_t): boolean;
begin
  if kind = EV_NONE then
    return t = 0;
  end;
  return th[t].state = RUN & !pending_completion(t)
         & !(event_q.kind != EV_NONE & event_q.thread = t)
         & (kind = EV_EXPIRE | !th[t].passed);
end;

-- One clock cycle. The environment picks a dispatch, a completion on each
-- port and one watchdog expiry or skip.
ruleset dispatch_on: boolean; dispatch_domain: domain_t;
        port0: 0..4; port1: 0..1; event_kind: event_t; event_thread: thread_t do
rule "clock"
  (!drain | (!dispatch_on & port0 = 0 & port1 = 0 & event_kind = EV_NONE))
  & completion_ok(port0, 0) & completion_ok(port1, 1) & event_ok(event_kind, event_thread)
  & inputs_ok(dispatch_on, port0, port1, event_kind, event_thread)
==>
var
  pre: table_t;
  nx: table_t;
  done_now: array[thread_t] of boolean;
  passing: array[thread_t] of boolean;
  expired_head: tail_t;
  gone_a: thread_t;
  gone_b: thread_t;
  gone_valid: boolean;
  chain_next: tail_t;
  last: thread_t;
  h: thread_t;
  n: thread_t;
  m: thread_t;
  e: domain_t;
  pick: tail_t;
  cand: thread_t;
  cand_ok: boolean;
  cand_paired: boolean;
  cand_action: action_t;
  cand_chain: 0..CHAIN_LIMIT;
  new_ins: inserter_t;
  new_hold: hold_t;
  link_write: boolean;
  ins_write: boolean;
  ins_domain: domain_t;
  ins_thread: thread_t;
  link_done: boolean;
  gone_link: boolean;
  tl: thread_t;
  p: thread_t;
  found: boolean;
  free_found: boolean;
  f: thread_t;
  room: boolean;
  other_waiting: boolean;
  new_cmp: array[0..1] of completion_t;
  new_event: update_event_t;
  t_in: thread_t;
  dispatched: boolean;
  progress: boolean;
  drain_input: boolean;
  ev: array[thread_t] of turn_event_t;
  ev_taken: tail_t;
begin
  pre := th;
  nx := th;
  dispatched := false;
  progress := false;
  new_ins.valid := false;
  undefine new_ins.thread;
  undefine new_ins.domain;

  -- turn engine takes one event per cycle, lowest thread first
  ev := turn_ev;
  ev_taken.valid := false;
  for t: thread_t do
    if !ev_taken.valid & ev[t].valid then
      ev_taken.valid := true;
      ev_taken.thread := t;
      undefine turn_ev[t];
      turn_ev[t].valid := false;
    end;
  end;

  -- quarantine exit
  for t: thread_t do
    if pre[t].state = QUAR & pre[t].drop_out & pre[t].rejoin then
      clear_entry(nx[t], t);
    end;
  end;

  -- state update: completions win over an expiry of the same cycle
  for t: thread_t do
    done_now[t] := false;
    passing[t] := false;
  end;
  expired_head.valid := false;
  for port: 0..1 do
    if cmp_q[port].valid then
      t_in := cmp_q[port].thread;
      if pre[t_in].state = RUN then
        nx[t_in].state := DONE;
        nx[t_in].passed := true;
        nx[t_in].retag := cmp_q[port].retag;
        if cmp_q[port].retag then
          nx[t_in].target := cmp_q[port].target;
        end;
        done_now[t_in] := true;
        passing[t_in] := !pre[t_in].passed;
        for x: thread_t do
          before[t_in][x] := x != t_in & pending_retag(pre, x);
        end;
      elsif pre[t_in].state = QUAR then
        nx[t_in].rejoin := true;
      else
        error "completion for a thread that is neither running nor quarantined";
      end;
    end;
  end;
  if event_q.kind != EV_NONE then
    t_in := event_q.thread;
    if event_q.kind = EV_EXPIRE & !done_now[t_in] then
      if pre[t_in].state != RUN then
        error "expiry of a thread that is not running";
      end;
      nx[t_in].state := QUAR;
      nx[t_in].passed := true;
      nx[t_in].drop_out := false;
      nx[t_in].rejoin := false;
      undefine nx[t_in].retag;
      done_now[t_in] := true;
      passing[t_in] := !pre[t_in].passed;
      for x: thread_t do
        before[t_in][x] := x != t_in & pending_retag(pre, x);
      end;
      if pre[t_in].head then
        expired_head.valid := true;
        expired_head.thread := t_in;
      end;
    elsif event_q.kind = EV_SKIP & !done_now[t_in] then
      nx[t_in].passed := true;
      passing[t_in] := !pre[t_in].passed;
    end;
  end;

  -- A thread that passes while it holds the turn starts a walk.
  for t: thread_t do
    if passing[t] & pre[t].turn then
      raise_turn(t, pre);
    end;
  end;

  -- release stage
  gone_valid := false;
  undefine gone_a;
  undefine gone_b;
  chain_next.valid := false;
  if rel.valid then
    h := rel.thread;
    if !in_list(pre, h) | !pre[h].head | !finished(pre, h) then
      error "release candidate is not a finished head";
    end;
    gone_valid := true;
    gone_a := h;
    gone_b := h;
    last := h;
    if pre[h].state = DONE & pre[h].retag then
      e := pre[h].target;
    else
      e := pre[h].domain;
    end;
    if rel.action = INSERT then
      nx[h].moving := true;
      nx[h].domain := e;
      nx[h].retag := false;
      undefine nx[h].target;
      nx[h].head := false;
      nx[h].tail := false;
      undefine nx[h].next;
      undefine nx[h].succ;
      nx[h].turn := false;
      for z: thread_t do
        before[z][h] := false;
      end;
      new_ins.valid := true;
      new_ins.thread := h;
      new_ins.domain := e;
    else
      emit(pre, h, e, h);
      if pre[h].state = DONE then
        clear_entry(nx[h], h);
      else
        nx[h].drop_out := true;
        undefine nx[h].stamp;
        undefine nx[h].domain;
        nx[h].head := false;
        nx[h].tail := false;
        undefine nx[h].next;
        undefine nx[h].succ;
        nx[h].turn := false;
      end;
      if rel.paired then
        n := pre[h].next;
        if pre[h].tail | pre[n].state != DONE | pre[n].retag then
          error "paired successor is not a finished packet";
        end;
        emit(pre, n, pre[n].domain, h);
        clear_entry(nx[n], n);
        gone_b := n;
        last := n;
      end;
    end;

    -- head moves to the successor
    if !pre[last].tail then
      m := pre[last].next;
      nx[m].head := true;
      nx[m].turn := true;
      if pre[m].passed | passing[m] then
        raise_turn(m, pre);
      end;
      if finished(nx, m) then
        chain_next.valid := true;
        chain_next.thread := m;
      end;
    end;
  end;

  -- turn engine walk step
  if ev_taken.valid then
    t_in := ev_taken.thread;
    if in_list(pre, t_in) & pre[t_in].stamp = ev[t_in].stamp & pre[t_in].domain = ev[t_in].domain
       & pre[t_in].turn & pre[t_in].passed & !pre[t_in].tail
       & !(gone_valid & (t_in = gone_a | t_in = gone_b)) then
      m := pre[t_in].next;
      nx[m].turn := true;
      if pre[m].passed | passing[m] then
        raise_turn(m, pre);
      end;
    end;
  end;

  -- re-tag inserter: link behind the youngest older packet of the new domain
  ins_write := false;
  if ins.valid then
    h := ins.thread;
    found := false;
    for q: thread_t do
      if q != h & in_list(pre, q) & pre[q].domain = ins.domain
         & older(pre[q].stamp, pre[h].stamp)
         & (pre[q].tail | older(pre[h].stamp, pre[q].succ)) then
        if found then
          error "two insertion points";
        end;
        found := true;
        p := q;
      end;
    end;
    if !found then
      error "re-tag insertion found no older packet in its domain";
    end;
    nx[h].moving := false;
    nx[h].head := false;
    nx[h].tail := pre[p].tail;
    if !pre[p].tail then
      nx[h].next := pre[p].next;
      nx[h].succ := pre[p].succ;
    end;
    nx[p].tail := false;
    nx[p].next := h;
    nx[p].succ := pre[h].stamp;
    nx[h].turn := pre[p].turn & pre[p].passed;
    if nx[h].turn then
      raise_turn(h, nx);
    end;
    if pre[p].tail then
      ins_write := true;
      ins_domain := ins.domain;
      ins_thread := h;
    end;
  end;

  -- dispatch link stage
  link_write := false;
  link_done := false;
  if link.valid then
    -- stall on a held domain and while an aged buffer entry takes the port
    if !((hold.valid & hold.domain = link.domain)
         | (ins.valid & ins.domain = link.domain)
         | (buffer.valid & buffer.age = 2)) then
      h := link.thread;
      gone_link := true;
      if link.tail.valid then
        tl := link.tail.thread;
        if in_list(pre, tl) & pre[tl].domain = link.domain then
          if !pre[tl].tail then
            error "domain table points inside its list";
          end;
          gone_link := gone_valid & (tl = gone_a | tl = gone_b);
        end;
      end;
      nx[h].state := RUN;
      nx[h].tail := true;
      nx[h].passed := false;
      nx[h].moving := false;
      if gone_link then
        nx[h].head := true;
        nx[h].turn := true;
      else
        nx[h].head := false;
        nx[tl].tail := false;
        nx[tl].next := h;
        nx[tl].succ := pre[h].stamp;
        nx[h].turn := pre[tl].turn & pre[tl].passed;
      end;
      link_write := true;
      link_done := true;
    end;
  end;

  -- domain table write port: aged buffer, then dispatch, then re-tag
  if buffer.valid & buffer.age = 2 then
    dt[buffer.domain].valid := true;
    dt[buffer.domain].thread := buffer.thread;
    undefine buffer;
    buffer.valid := false;
    if ins_write then
      buffer.valid := true;
      buffer.domain := ins_domain;
      buffer.thread := ins_thread;
      buffer.age := 0;
    end;
  elsif link_write then
    dt[link.domain].valid := true;
    dt[link.domain].thread := link.thread;
    if buffer.valid & buffer.domain = link.domain then
      undefine buffer;
      buffer.valid := false;
    end;
    if ins_write then
      if buffer.valid then
        error "re-tag write finds the buffer full";
      end;
      buffer.valid := true;
      buffer.domain := ins_domain;
      buffer.thread := ins_thread;
      buffer.age := 0;
    elsif buffer.valid then
      buffer.age := buffer.age + 1;
    end;
  elsif ins_write & buffer.valid then
    dt[buffer.domain].valid := true;
    dt[buffer.domain].thread := buffer.thread;
    buffer.domain := ins_domain;
    buffer.thread := ins_thread;
    buffer.age := 0;
  elsif ins_write then
    dt[ins_domain].valid := true;
    dt[ins_domain].thread := ins_thread;
  elsif buffer.valid then
    dt[buffer.domain].valid := true;
    dt[buffer.domain].thread := buffer.thread;
    undefine buffer;
    buffer.valid := false;
  end;

  -- select the next release candidate
  cand_ok := false;
  undefine cand;
  cand_paired := false;
  cand_action := RELEASE;
  cand_chain := 0;
  new_hold.valid := false;
  undefine new_hold.domain;
  other_waiting := exists t: thread_t do
    in_list(pre, t) & pre[t].head & finished(nx, t) & !(gone_valid & (t = gone_a | t = gone_b))
  end;

  -- expired head preempts a chain and takes its finished successor along
  if expired_head.valid then
    h := expired_head.thread;
    if !((hold.valid & hold.domain = pre[h].domain)
         | (new_ins.valid & new_ins.domain = pre[h].domain)) then
      if !pre[h].tail & nx[pre[h].next].state = DONE & !nx[pre[h].next].retag then
        if !query_blocked(pre, h, pre[h].succ, pre[h].domain, gone_a, gone_b, gone_valid) then
          cand_ok := true;
          cand := h;
          cand_paired := true;
        end;
      elsif !query_blocked(pre, h, pre[h].stamp, pre[h].domain, gone_a, gone_b, gone_valid) then
        cand_ok := true;
        cand := h;
      end;
    end;
  end;

  -- chain along the domain, up to the limit while others wait
  if !cand_ok & chain_next.valid then
    h := chain_next.thread;
    if rel.chain < CHAIN_LIMIT | !other_waiting then
      cand := h;
      cand_ok := true;
      if rel.chain < CHAIN_LIMIT then
        cand_chain := rel.chain + 1;
      else
        cand_chain := rel.chain;
      end;
    end;
  end;

  -- Round-robin pick from the releasable mask. The pointer moves past the
  -- pick even when the query blocks it, or a blocked head would starve the
  -- others.
  if !cand_ok then
    pick.valid := false;
    for k: 0..THREADS-1 do
      f := (rr + k) % THREADS;
      if !pick.valid & in_list(pre, f) & pre[f].head & finished(nx, f)
         & !(gone_valid & (f = gone_a | f = gone_b)) then
        pick.valid := true;
        pick.thread := f;
      end;
    end;
    if pick.valid then
      cand := pick.thread;
      cand_ok := true;
      rr := (pick.thread + 1) % THREADS;
    end;
  end;

  -- query, domain hold and re-tag decision on the candidate
  if cand_ok & !cand_paired then
    h := cand;
    if nx[h].state = DONE & nx[h].retag then
      e := nx[h].target;
    else
      e := pre[h].domain;
    end;
    if (hold.valid & (hold.domain = pre[h].domain | hold.domain = e))
       | (new_ins.valid & (new_ins.domain = pre[h].domain | new_ins.domain = e))
       | query_blocked(pre, h, pre[h].stamp, e, gone_a, gone_b, gone_valid) then
      cand_ok := false;
    elsif nx[h].state = DONE & nx[h].retag
          & query_older(pre, h, e, gone_a, gone_b, gone_valid) then
      cand_action := INSERT;
      new_hold.valid := true;
      new_hold.domain := e;
    end;
  end;

  -- dispatch read with forwarding of this cycle's table writes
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
    & (!turn_ev[t].valid | (STAMPS - turn_ev[t].stamp) % STAMPS < HALF)
  end;
  if link.valid & !link_done then
    -- snoop writes to the waiting entry's domain
    if dt[link.domain].valid then
      link.tail := dt[link.domain];
    end;
    if buffer.valid & buffer.domain = link.domain then
      link.tail.valid := true;
      link.tail.thread := buffer.thread;
    end;
  else
    undefine link;
    link.valid := false;
    if dispatch_on & free_found & room then
      link.valid := true;
      link.thread := f;
      link.domain := dispatch_domain;
      link.tail := dt[dispatch_domain];
      if buffer.valid & buffer.domain = dispatch_domain then
        link.tail.valid := true;
        link.tail.thread := buffer.thread;
      end;
      dispatched := true;
      nx[f].state := RESERVED;
      nx[f].domain := dispatch_domain;
      nx[f].stamp := 0;
      nx[f].drop_out := false;
      nx[f].rejoin := false;
      nx[f].retag := false;
      nx[f].moving := false;
    end;
  end;

  -- handshakes of this cycle enter the state-update stage
  for port: 0..1 do
    undefine new_cmp[port];
    new_cmp[port].valid := false;
  end;
  undefine new_event;
  new_event.kind := EV_NONE;
  drain_input := false;
  if drain then
    for t: thread_t do
      if !drain_input & event_ok(EV_EXPIRE, t) then
        drain_input := true;
        new_event.kind := EV_EXPIRE;
        new_event.thread := t;
      end;
    end;
    for t: thread_t do
      if !drain_input & pre[t].state = QUAR & !pre[t].rejoin & !pending_completion(t) then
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
    new_cmp[0].thread := (port0 - 1) / 2;
    new_cmp[0].retag := port0 % 2 = 0;
    if port0 % 2 = 0 then
      for b: domain_t do
        if b != pre[new_cmp[0].thread].domain then
          new_cmp[0].target := b;
        end;
      end;
    end;
  end;
  if port1 != 0 then
    new_cmp[1].valid := true;
    new_cmp[1].thread := 2;
    new_cmp[1].retag := false;
  end;
  if !drain then
    new_event.kind := event_kind;
    if event_kind != EV_NONE then
      new_event.thread := event_thread;
    end;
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
      if turn_ev[t].valid then
        turn_ev[t].stamp := (turn_ev[t].stamp + STAMPS - 1) % STAMPS;
      end;
    end;
  end;

  -- commit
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
  cmp_q := new_cmp;
  event_q := new_event;
  undefine rel;
  rel.valid := false;
  if cand_ok then
    rel.valid := true;
    rel.thread := cand;
    rel.action := cand_action;
    rel.paired := cand_paired;
    rel.chain := cand_chain;
  end;
  if new_ins.valid then
    ins := new_ins;
  else
    undefine ins;
    ins.valid := false;
  end;
  if new_hold.valid then
    hold := new_hold;
  elsif new_ins.valid then
    hold.valid := true;
    hold.domain := new_ins.domain;
  else
    undefine hold;
    hold.valid := false;
  end;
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
    if u != t & in_list(th, u) & !th[u].tail & th[u].next = t then
      c := c + 1;
    end;
  end;
  return c;
end;

invariant "every listed thread has one predecessor or is the head"
  forall t: thread_t do
    !in_list(th, t) | (th[t].head -> predecessors(t) = 0) & (!th[t].head -> predecessors(t) = 1)
  end;

invariant "links stay in the domain and in stamp order without gaps"
  forall t: thread_t do
    !in_list(th, t) | th[t].tail
    | (in_list(th, th[t].next) & th[th[t].next].domain = th[t].domain
       & th[t].succ = th[th[t].next].stamp
       & older(th[t].stamp, th[th[t].next].stamp)
       & !exists u: thread_t do
           in_list(th, u) & th[u].domain = th[t].domain
           & older(th[t].stamp, th[u].stamp) & older(th[u].stamp, th[th[t].next].stamp)
         end)
  end;

invariant "head is the oldest and tail the youngest of its domain"
  forall t: thread_t do
    !in_list(th, t)
    | ((th[t].head -> !exists u: thread_t do
          in_flight(th, u) & th[u].domain = th[t].domain & older(th[u].stamp, th[t].stamp)
        end)
       & (th[t].tail -> !exists u: thread_t do
          in_list(th, u) & th[u].domain = th[t].domain & older(th[t].stamp, th[u].stamp)
        end))
  end;

invariant "domain table names the tail of every non-empty domain"
  forall t: thread_t do
    !(in_list(th, t) & th[t].tail)
    | table_names(th[t].domain, t)
  end;

invariant "a thread off its lists is in the inserter"
  forall t: thread_t do
    !(in_flight(th, t) & th[t].moving) | (ins.valid & ins.thread = t)
  end;

invariant "linked stamps within half the range"
  forall a: thread_t do forall b: thread_t do
    !(in_flight(th, a) & in_flight(th, b)) | a = b
    | older(th[a].stamp, th[b].stamp) | older(th[b].stamp, th[a].stamp)
  end end;

-- ordered turn

invariant "turn never ahead of an older thread that has not passed"
  forall t: thread_t do
    !(in_list(th, t) & th[t].turn)
    | !exists u: thread_t do
        in_flight(th, u) & th[u].domain = th[t].domain & older(th[u].stamp, th[t].stamp)
        & !th[u].passed
      end
  end;

invariant "head holds the turn"
  forall t: thread_t do
    !(in_list(th, t) & th[t].head) | th[t].turn
  end;

invariant "turn reaches every waiting thread once the engine is idle"
  (exists t: thread_t do turn_ev[t].valid end)
  | cmp_q[0].valid | cmp_q[1].valid | event_q.kind != EV_NONE
  | forall t: thread_t do
      !(th[t].state = RUN & !th[t].passed)
      | th[t].turn
      | exists u: thread_t do
          in_flight(th, u) & th[u].domain = th[t].domain & older(th[u].stamp, th[t].stamp)
          & !th[u].passed
        end
    end;

-- exactly once

invariant "record count follows thread state"
  forall t: thread_t do
    (in_flight(th, t) -> records[t] = 0)
    & (th[t].state = QUAR & th[t].drop_out -> records[t] = 1)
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
  drain & !link.valid & !rel.valid & !ins.valid
  & forall t: thread_t do th[t].state = FREE end
==>
begin
  drain := false;
  stall := 0;
end;
