-- Order tracker and ordered semaphore unit at the message level

const
  THREADS: 3;
  DOMAINS: 1;
  SEMAS: 1;
  MAX_ASKED: 1;

type
  thread_t: scalarset(THREADS);
  domain_t: scalarset(DOMAINS);
  sema_t: scalarset(SEMAS);
  rank_t: 0..THREADS-1;
  gen_t: 0..1;
  count_t: 0..THREADS;
  slot_t: 0..THREADS-1;
  asked_t: 0..MAX_ASKED;

  state_t: enum { FREE, RUN, DONE, QUAR };
  pending_t: enum { NONE, WAIT_TURN, QUEUED };
  mode_t: enum { ORDERED, UNORDERED };
  semop_t: enum { REQUEST, RELEASE, SKIP };
  status_t: enum { GRANTED, ERR_THREAD, ERR_REQUEST };

  -- tracker entry, indexed by thread
  entry_t: record
    state: state_t;
    domain: domain_t;
    rank: rank_t;
    passed: boolean;
    drop_out: boolean;
    rejoin: boolean;
  end;

  -- semaphore unit, per thread and per semaphore
  waiter_t: record
    pending: pending_t;
    want: sema_t;
    mode: mode_t;
    holds: array[sema_t] of boolean;
  end;

  sema_entry_t: record
    owned: boolean;
    owner: thread_t;
    count: count_t;
    queue: array[slot_t] of thread_t;
  end;

  -- core side view of one thread
  core_t: record
    active: boolean;
    seq: gen_t;
    asked: asked_t;
    skipped: boolean;
    holds: array[sema_t] of boolean;
  end;

  -- one slot per thread toward the semaphore unit
  sem_msg_t: record
    valid: boolean;
    op: semop_t;
    seq: gen_t;
    sema: sema_t;
    mode: mode_t;
  end;

var
  entry: array[thread_t] of entry_t;
  waiter: array[thread_t] of waiter_t;
  sema: array[sema_t] of sema_entry_t;
  core: array[thread_t] of core_t;
  sem_ch: array[thread_t] of sem_msg_t;
  gen: array[thread_t] of gen_t;

  -- checker state
  records: array[thread_t] of 0..1;

-- helpers

-- Dispatch order is kept as a rank among the linked threads (0 is the
-- oldest). Stamp wrap is covered by the pipeline model.
function older(a: rank_t; b: rank_t): boolean;
begin
  return a < b;
end;

function linked(t: thread_t): boolean;
begin
  return entry[t].state = RUN | entry[t].state = DONE
       | (entry[t].state = QUAR & !entry[t].drop_out);
end;

function releasable(t: thread_t): boolean;
begin
  return entry[t].state = DONE | (entry[t].state = QUAR & !entry[t].drop_out);
end;

function older_in(t: thread_t; d: domain_t): boolean;
begin
  return exists u: thread_t do
    u != t & linked(u) & entry[u].domain = d & older(entry[u].rank, entry[t].rank)
  end;
end;

function is_head(t: thread_t): boolean;
begin
  return linked(t) & !older_in(t, entry[t].domain);
end;

function has_turn(t: thread_t): boolean;
begin
  return linked(t) & !exists u: thread_t do
    u != t & linked(u) & entry[u].domain = entry[t].domain
    & older(entry[u].rank, entry[t].rank) & !entry[u].passed
  end;
end;

function seq_in_use(t: thread_t; g: gen_t): boolean;
begin
  return sem_ch[t].valid & sem_ch[t].seq = g;
end;

function linked_count(): 0..THREADS;
var c: 0..THREADS;
begin
  c := 0;
  for u: thread_t do
    if linked(u) then
      c := c + 1;
    end;
  end;
  return c;
end;

-- The sequence bit of a free thread that nothing refers to any more is
-- reset, so that it does not split states.
procedure settle_seq(t: thread_t);
begin
  if entry[t].state = FREE & !core[t].active & !sem_ch[t].valid then
    gen[t] := 0;
  end;
end;

procedure unlink(t: thread_t);
begin
  for u: thread_t do
    if u != t & linked(u) & entry[u].rank > entry[t].rank then
      entry[u].rank := entry[u].rank - 1;
    end;
  end;
  undefine entry[t].rank;
end;

procedure clear_entry(t: thread_t);
begin
  if entry[t].state != FREE & records[t] != 1 then
    error "thread freed before its packet was released";
  end;
  records[t] := 0;
  entry[t].state := FREE;
  undefine entry[t].domain;
  undefine entry[t].rank;
  undefine entry[t].passed;
  undefine entry[t].drop_out;
  undefine entry[t].rejoin;
end;

-- The grant bus is not modelled as a channel. The core takes every grant at
-- once and drops one whose sequence number is not its own.
procedure send_grant(t: thread_t; s: sema_t; status: status_t; seq: gen_t);
begin
  if core[t].active & seq = core[t].seq then
    if core[t].asked = 0 then
      error "grant without a request";
    end;
    core[t].asked := core[t].asked - 1;
    if status = GRANTED then
      if core[t].holds[s] then
        error "grant of a semaphore already held";
      end;
      core[t].holds[s] := true;
    end;
  end;
end;

procedure join_queue(t: thread_t);
var s: sema_t;
begin
  s := waiter[t].want;
  sema[s].queue[sema[s].count] := t;
  sema[s].count := sema[s].count + 1;
  waiter[t].pending := QUEUED;
end;

procedure leave_queue(t: thread_t);
var s: sema_t;
var found: boolean;
begin
  s := waiter[t].want;
  found := false;
  for i: slot_t do
    if i < sema[s].count then
      if found then
        sema[s].queue[i - 1] := sema[s].queue[i];
      elsif sema[s].queue[i] = t then
        found := true;
      end;
    end;
  end;
  if !found then
    error "queued waiter missing from its queue";
  end;
  sema[s].count := sema[s].count - 1;
  undefine sema[s].queue[sema[s].count];
end;

procedure drop_sema(s: sema_t);
begin
  sema[s].owned := false;
  undefine sema[s].owner;
end;

-- Completion, expiry and revoke take every lock and the pending request away.
procedure strip_thread(t: thread_t);
begin
  for s: sema_t do
    if waiter[t].holds[s] then
      waiter[t].holds[s] := false;
      drop_sema(s);
    end;
  end;
  if waiter[t].pending = QUEUED then
    leave_queue(t);
  end;
  waiter[t].pending := NONE;
  undefine waiter[t].want;
  undefine waiter[t].mode;
end;

procedure clear_core(t: thread_t);
begin
  core[t].active := false;
  undefine core[t].seq;
  undefine core[t].asked;
  undefine core[t].skipped;
  for s: sema_t do
    undefine core[t].holds[s];
  end;
end;

-- record set of one packet
procedure emit(t: thread_t; d: domain_t);
begin
  if exists u: thread_t do
       u != t & linked(u) & entry[u].domain = d & older(entry[u].rank, entry[t].rank)
     end then
    error "record overtakes an older packet of its domain";
  end;
  if records[t] != 0 then
    error "second record set for one packet";
  end;
  records[t] := 1;
end;

startstate
begin
  for t: thread_t do
    gen[t] := 0;
    entry[t].state := FREE;
    records[t] := 0;
    clear_entry(t);
    waiter[t].pending := NONE;
    undefine waiter[t].want;
    undefine waiter[t].mode;
    for s: sema_t do
      waiter[t].holds[s] := false;
    end;
    clear_core(t);
    undefine sem_ch[t];
    sem_ch[t].valid := false;
    records[t] := 0;
  end;
  for s: sema_t do
    drop_sema(s);
    sema[s].count := 0;
    undefine sema[s].queue;
  end;
end;

-- dispatch

ruleset t: thread_t; d: domain_t do
  rule "dispatch"
    entry[t].state = FREE
  ==>
  begin
    entry[t].rank := linked_count();
    entry[t].state := RUN;
    entry[t].domain := d;
    entry[t].passed := false;
    core[t].active := true;
    -- a fresh sequence number, never the one a stale message still carries
    gen[t] := seq_in_use(t, 0) ? 1 : 0;
    core[t].seq := gen[t];
    core[t].asked := 0;
    core[t].skipped := false;
    for s: sema_t do
      core[t].holds[s] := false;
    end;
  end;
end;

-- semaphore unit intake

procedure take_sem_message(t: thread_t);
var s: sema_t;
begin
  if sem_ch[t].op = REQUEST then
    s := sem_ch[t].sema;
    if entry[t].state != RUN | gen[t] != sem_ch[t].seq then
      send_grant(t, s, ERR_THREAD, sem_ch[t].seq);
    elsif waiter[t].pending != NONE | waiter[t].holds[s] then
      send_grant(t, s, ERR_REQUEST, sem_ch[t].seq);
    elsif sem_ch[t].mode = ORDERED & entry[t].passed then
      send_grant(t, s, ERR_REQUEST, sem_ch[t].seq);
    else
      waiter[t].want := s;
      waiter[t].mode := sem_ch[t].mode;
      if sem_ch[t].mode = UNORDERED | has_turn(t) then
        join_queue(t);
      else
        waiter[t].pending := WAIT_TURN;
      end;
    end;
  elsif entry[t].state = RUN & gen[t] = sem_ch[t].seq then
    if sem_ch[t].op = SKIP then
      entry[t].passed := true;
    else
      s := sem_ch[t].sema;
      if !waiter[t].holds[s] then
        error "release of a semaphore not held";
      end;
      waiter[t].holds[s] := false;
      drop_sema(s);
    end;
  end;
  undefine sem_ch[t];
  sem_ch[t].valid := false;
end;

-- A message from a running thread is taken in the step that sends it. Only a
-- message sent for a thread that has expired or been reused stays in flight,
-- which is where a stale message can meet a new dispatch.
procedure send_sem_message(t: thread_t);
begin
  if entry[t].state = RUN & gen[t] = sem_ch[t].seq then
    take_sem_message(t);
  end;
end;

-- core behaviour

ruleset t: thread_t; s: sema_t; m: mode_t do
  rule "core requests"
    core[t].active & !sem_ch[t].valid & !core[t].holds[s] & core[t].asked < MAX_ASKED
  ==>
  begin
    sem_ch[t].valid := true;
    sem_ch[t].op := REQUEST;
    sem_ch[t].seq := core[t].seq;
    sem_ch[t].sema := s;
    sem_ch[t].mode := m;
    core[t].asked := core[t].asked + 1;
    send_sem_message(t);
  end;
end;

ruleset t: thread_t; s: sema_t do
  rule "core releases"
    core[t].active & core[t].holds[s] & !sem_ch[t].valid
  ==>
  begin
    core[t].holds[s] := false;
    sem_ch[t].valid := true;
    sem_ch[t].op := RELEASE;
    sem_ch[t].seq := core[t].seq;
    sem_ch[t].sema := s;
    undefine sem_ch[t].mode;
    send_sem_message(t);
  end;
end;

ruleset t: thread_t do
  rule "core skips"
    core[t].active & !core[t].skipped & core[t].asked = 0 & !sem_ch[t].valid
  ==>
  begin
    core[t].skipped := true;
    sem_ch[t].valid := true;
    sem_ch[t].op := SKIP;
    sem_ch[t].seq := core[t].seq;
    undefine sem_ch[t].sema;
    undefine sem_ch[t].mode;
    send_sem_message(t);
  end;
end;

-- The completion bus is not modelled as a channel. A completion reaches the
-- tracker in the step that sends it, before or after the expiry.
procedure completion(t: thread_t; seq: gen_t);
begin
  if entry[t].state = RUN & gen[t] = seq then
    entry[t].state := DONE;
    entry[t].passed := true;
    strip_thread(t);
  elsif entry[t].state = DONE & gen[t] = seq then
    error "duplicate completion";
  elsif entry[t].state = QUAR & gen[t] = seq then
    entry[t].rejoin := true;
    if entry[t].drop_out then
      clear_entry(t);
    end;
  end;
end;

ruleset t: thread_t do
  rule "core completes"
    core[t].active
  ==>
  begin
    completion(t, core[t].seq);
    clear_core(t);
    settle_seq(t);
  end;
end;

-- watchdog and software release

ruleset t: thread_t do
  rule "watchdog expires"
    entry[t].state = RUN
  ==>
  begin
    entry[t].state := QUAR;
    entry[t].passed := true;
    entry[t].drop_out := false;
    entry[t].rejoin := false;
    strip_thread(t);
  end;
end;

ruleset t: thread_t do
  rule "software releases quarantine"
    entry[t].state = QUAR & !entry[t].rejoin
  ==>
  begin
    entry[t].rejoin := true;
    if entry[t].drop_out then
      clear_entry(t);
    end;
    settle_seq(t);
  end;
end;

-- release engine

ruleset t: thread_t do
  rule "release head"
    is_head(t) & releasable(t)
  ==>
  begin
    emit(t, entry[t].domain);
    unlink(t);
    if entry[t].state = DONE then
      clear_entry(t);
    else
      entry[t].drop_out := true;
      if entry[t].rejoin then
        clear_entry(t);
      end;
    end;
    settle_seq(t);
  end;
end;

-- semaphore unit

ruleset t: thread_t do
  rule "turn reaches waiter"
    waiter[t].pending = WAIT_TURN & has_turn(t)
  ==>
  begin
    join_queue(t);
  end;
end;

ruleset s: sema_t do
  rule "grant"
    !sema[s].owned & sema[s].count > 0
  ==>
  var h: thread_t;
  begin
    h := sema[s].queue[0];
    for i: slot_t do
      if i + 1 < sema[s].count then
        sema[s].queue[i] := sema[s].queue[i + 1];
      end;
    end;
    sema[s].count := sema[s].count - 1;
    undefine sema[s].queue[sema[s].count];
    if entry[h].state != RUN | waiter[h].pending != QUEUED | waiter[h].want != s then
      error "queued waiter is not a running thread";
    end;
    if waiter[h].mode = ORDERED & !has_turn(h) then
      error "ordered grant overtakes an older thread";
    end;
    sema[s].owned := true;
    sema[s].owner := h;
    waiter[h].holds[s] := true;
    waiter[h].pending := NONE;
    undefine waiter[h].want;
    undefine waiter[h].mode;
    send_grant(h, s, GRANTED, gen[h]);
  end;
end;

ruleset t: thread_t do
  rule "delayed message arrives"
    sem_ch[t].valid
  ==>
  begin
    take_sem_message(t);
    settle_seq(t);
  end;
end;

-- ownership

invariant "one running owner per semaphore"
  forall s: sema_t do forall a: thread_t do forall b: thread_t do
    a = b
    | !(core[a].active & core[a].holds[s] & entry[a].state = RUN & gen[a] = core[a].seq
        & core[b].active & core[b].holds[s] & entry[b].state = RUN & gen[b] = core[b].seq)
  end end end;

invariant "core view of a lock matches the unit"
  forall s: sema_t do forall t: thread_t do
    !(core[t].active & core[t].holds[s] & entry[t].state = RUN & gen[t] = core[t].seq)
    | (sema[s].owned & sema[s].owner = t)
  end end;

invariant "owner table matches per-thread locks"
  forall s: sema_t do forall t: thread_t do
    waiter[t].holds[s] = (sema[s].owned & sema[s].owner = t)
  end end;

invariant "only running threads hold or wait"
  forall t: thread_t do
    entry[t].state = RUN
    | (waiter[t].pending = NONE & forall s: sema_t do !waiter[t].holds[s] end)
  end;

-- exactly once

invariant "record count follows thread state"
  forall t: thread_t do
    (linked(t) -> records[t] = 0)
    & (entry[t].state = QUAR & entry[t].drop_out -> records[t] = 1)
    & (entry[t].state = FREE -> records[t] = 0)
  end;

invariant "ranks number the linked threads"
  forall a: thread_t do forall b: thread_t do
    !(linked(a) & linked(b)) | a = b | entry[a].rank != entry[b].rank
  end end
  & forall a: thread_t do !linked(a) | entry[a].rank < linked_count() end;

-- progress

-- A running thread can always expire and a quarantined one can always be
-- released by software, so every packet drains if the release engine can
-- always move once no thread runs. Each such step releases a packet.
invariant "finished packets can always move"
  (exists t: thread_t do entry[t].state = RUN end)
  | !(exists t: thread_t do linked(t) end)
  | exists t: thread_t do is_head(t) & releasable(t) end;
