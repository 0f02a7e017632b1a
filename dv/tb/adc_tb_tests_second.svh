// Many second requests for the semaphore a thread waits for

// A request is taken at most two cycles after it is first presented. Behind a second request
// of a thread with held error grants the channel closes for the one cycle of its check, and
// behind a join that lost its append slot for one more (semaphore unit, Backpressure and
// progress). A request of a thread that waits for its own held error grants, and any request
// behind it, is exempt.
localparam int unsigned SECOND_TAKE_LIMIT = 2;

// A GNT_OK to a free semaphore with an empty queue is shown five cycles after the request
// handshake when nothing competes. The other two grant sources can each take one selection
// ahead of it, and each other candidate semaphore adds up to three cycles.
localparam int unsigned SECOND_GRANT_LIMIT = 7;

// An error grant that is not held is buffered at the end of c + 1, leaves within four
// selections of the reject source, which gets at least every third selection from c + 2 on,
// and is shown two cycles after its selection.
localparam int unsigned SECOND_UNHELD_LIMIT = 15;

localparam int unsigned SECOND_MIX_SEMS = 3;
localparam int unsigned SECOND_END_GAP = 300;

// Every request taken, with the checker's entry for it and the accepted request its thread
// had pending at the handshake
adc_sem_request second_entry[$];
adc_sem_request second_waits[$];
cycle_t         second_presented[$];
cycle_t         second_taken[$];
cycle_t         second_shown[$];
bit             second_overtaken[$];
bit             second_check_wait[$];
bit             second_bounded[$];
int             second_of_thread[NUM_THREADS][$];
int             second_unheld[$];
bit             second_tracing;

// Request channel
cycle_t      second_present_from = -1;
bit          second_present_exempt;
bit          second_present_late;
int unsigned second_take_max;
int unsigned second_take_exempt_max;
int unsigned second_late_requests;
int unsigned second_unheld_max;
int unsigned second_unheld_count;
bit          second_gnt_noted;

// Messages of the test, sent one at a time in order
sem_req_t    second_requests[$];
sem_rel_t    second_releases[$];
int unsigned second_requests_fed;
int unsigned second_requests_done;
bit          second_mine_shown;

// Background threads of the mixed test
bit          second_background_on;
int unsigned second_background_live;
adc_packet   second_background[$];

function automatic bit second_is_unheld(int index);
  adc_sem_request waits;
  if (second_entry[index].outcome == EXPECT_OK) return 0;
  waits = second_waits[index];
  return waits == null || waits.req.sem != second_entry[index].req.sem;
endfunction

function automatic string second_name(int index);
  return $sformatf("request of thread %0d seq %0d for semaphore %0d taken in cycle %0d", second_entry[index].req.thread,
                   second_entry[index].req.seq, second_entry[index].req.sem, second_taken[index]);
endfunction

// The thread has error grants still to come and no accepted request pending, so its next
// request waits until they have left
function automatic bit second_waits_for_own(thread_t thread);
  bit owed;
  owed = 0;
  for (int i = 0; i < second_of_thread[thread].size(); i++) begin
    int index;
    index = second_of_thread[thread][i];
    if (second_shown[index] >= 0) continue;
    if (second_entry[index].outcome != EXPECT_OK) owed = 1;
    else if (second_entry[index].cancel_cycle < 0) return 0;
  end
  return owed;
endfunction

// A grant may leave ahead of an older request of its thread only as the error grant of a
// request for another semaphore than the one pending, and then only ahead of that pending
// request and of the error grants of further requests for its semaphore
function automatic bit second_may_pass(int index, int older);
  adc_sem_request waits;
  if (second_entry[index].outcome == EXPECT_OK) return 0;
  waits = second_waits[index];
  if (waits == null || waits.req.sem == second_entry[index].req.sem) return 0;
  if (second_entry[older] == waits) return 1;
  return second_entry[older].outcome != EXPECT_OK && second_waits[older] == waits && second_entry[older].req.sem == waits.req.sem;
endfunction

function automatic void second_on_request(sem_req_t req);
  adc_sem_request entry;
  adc_sem_request waits;
  int index;
  entry = null;
  for (int i = env.semchk.pending.size() - 1; i >= 0; i--)
    if (env.semchk.pending[i].req_cycle == cycle && env.semchk.pending[i].req == req) begin
      entry = env.semchk.pending[i];
      break;
    end
  if (entry == null) begin
    adc_tb_report::error($sformatf("request of thread %0d for semaphore %0d in cycle %0d has no entry in the semaphore checker",
                                   req.thread, req.sem, cycle));
    return;
  end

  // The grant shown in this cycle is noted after the request, as the checker does
  waits = null;
  for (int i = 0; i < second_of_thread[req.thread].size(); i++) begin
    int older;
    older = second_of_thread[req.thread][i];
    if (second_entry[older].outcome == EXPECT_OK && second_shown[older] < 0 && second_entry[older].cancel_cycle < 0 &&
        second_entry[older].packet == entry.packet)
      waits = second_entry[older];
  end
  index = second_entry.size();
  second_check_wait.push_back(second_waits_for_own(req.thread));
  second_entry.push_back(entry);
  second_waits.push_back(waits);
  second_presented.push_back(second_present_from);
  second_taken.push_back(cycle);
  second_shown.push_back(-1);
  second_overtaken.push_back(0);
  second_bounded.push_back(second_is_unheld(index) && !second_check_wait[index]);

  // An error grant that must follow a held one of its thread is not bounded
  for (int i = 0; i < second_of_thread[req.thread].size(); i++) begin
    int older;
    older = second_of_thread[req.thread][i];
    if (second_shown[older] >= 0 || second_overtaken[older]) continue;
    if (second_entry[older].outcome == EXPECT_OK && second_entry[older].cancel_cycle >= 0) continue;
    if (!second_may_pass(index, older) && !second_bounded[older]) second_bounded[index] = 0;
  end
  second_of_thread[req.thread].push_back(index);
  if (second_bounded[index]) second_unheld.push_back(index);
endfunction

function automatic void second_on_grant(sem_gnt_t gnt);
  int index;
  int slot;
  index = -1;
  slot = -1;
  for (int i = 0; i < second_of_thread[gnt.thread].size(); i++) begin
    int candidate;
    candidate = second_of_thread[gnt.thread][i];
    if (second_shown[candidate] < 0 && second_entry[candidate].granted) begin
      index = candidate;
      slot = i;
      break;
    end
  end
  if (index < 0) return;
  second_shown[index] = cycle;
  if (second_overtaken[index])
    adc_tb_report::error($sformatf("grant %s for the %s shown in cycle %0d, after grants of later requests of its thread",
                                   gnt.status.name(), second_name(index), cycle));

  for (int i = 0; i < slot; i++) begin
    int older;
    older = second_of_thread[gnt.thread][i];
    if (second_shown[older] >= 0 || second_overtaken[older]) continue;

    // A request cancelled by its thread's end draws no grant once a later one has left
    if (second_entry[older].outcome == EXPECT_OK && second_entry[older].cancel_cycle >= 0) begin
      second_overtaken[older] = 1;
      continue;
    end
    if (second_may_pass(index, older)) continue;
    adc_tb_report::error($sformatf("grant %s for the %s shown in cycle %0d ahead of any grant for the %s", gnt.status.name(),
                                   second_name(index), cycle, second_name(older)));
  end

  if (second_bounded[index]) begin
    int unsigned wait_cycles;
    wait_cycles = int'(cycle - second_taken[index]);
    second_unheld_count++;
    if (wait_cycles > second_unheld_max) second_unheld_max = wait_cycles;
  end
endfunction

function automatic void second_check_unheld();
  for (int i = second_unheld.size() - 1; i >= 0; i--) begin
    int index;
    index = second_unheld[i];
    if (second_shown[index] >= 0) begin
      second_unheld.delete(i);
    end else if (cycle > second_taken[index] + SECOND_UNHELD_LIMIT) begin
      adc_tb_report::error($sformatf("error grant of the %s, not held, still not shown in cycle %0d", second_name(index), cycle));
      second_unheld.delete(i);
    end
  end
endfunction

// Request channel in every cycle: how long each request waits to be taken
function automatic void second_watch_channel();
  bit valid;
  bit taken;
  sem_req_t req;
  valid = vif.sem_req_valid;
  taken = vif.sem_req_valid && vif.sem_req_ready;
  req = vif.sem_req_data;
  if (valid && second_present_from < 0) begin
    second_present_from = cycle;
    second_present_exempt = 0;
    second_present_late = 0;
  end
  if (valid && second_waits_for_own(req.thread)) second_present_exempt = 1;

  // A request waiting in the check register for its own thread's error grants closes the channel
  if (valid && second_entry.size() != 0 && second_check_wait[$] && second_shown[$] < 0) second_present_exempt = 1;
  if (valid) begin
    int unsigned waited;
    waited = int'(cycle - second_present_from);
    if (second_present_exempt) begin
      if (waited > second_take_exempt_max) second_take_exempt_max = waited;
    end else if (waited > second_take_max) begin
      second_take_max = waited;
    end
    if (!second_present_exempt && waited > SECOND_TAKE_LIMIT && !second_present_late) begin
      second_present_late = 1;
      second_late_requests++;
      adc_tb_report::error($sformatf("request of thread %0d seq %0d for semaphore %0d presented from cycle %0d not taken by cycle %0d",
                                     req.thread, req.seq, req.sem, second_present_from, cycle));
    end
  end
  if (taken) begin
    adc_tb_report::trace($sformatf("request thread %0d seq %0d semaphore %0d taken, presented from cycle %0d", req.thread, req.seq,
                                   req.sem, second_present_from));
    second_on_request(req);
  end
  if (taken || !valid) second_present_from = -1;
endfunction

task automatic second_trace();
  forever begin
    @(tick);
    if (!vif.rst_ni) continue;
    second_watch_channel();
    if (vif.sem_gnt_valid && !second_gnt_noted) begin
      adc_tb_report::trace($sformatf("grant %s thread %0d seq %0d semaphore %0d shown", vif.sem_gnt_data.status.name(),
                                     vif.sem_gnt_data.thread, vif.sem_gnt_data.seq, vif.sem_gnt_data.sem));
      second_on_grant(vif.sem_gnt_data);
      second_gnt_noted = 1;
    end
    if (vif.sem_gnt_valid && vif.sem_gnt_ready) second_gnt_noted = 0;
    second_check_unheld();
  end
endtask

// Feeds the test's requests and releases to the cluster one at a time, so they keep their order
function automatic bit second_raw_queued(bit releases);
  if (releases) begin
    foreach (env.cluster.rel_list[i]) if (env.cluster.rel_list[i].generation == 0) return 1;
  end else begin
    foreach (env.cluster.req_list[i]) if (env.cluster.req_list[i].generation == 0) return 1;
  end
  return 0;
endfunction

task automatic second_feed();
  forever begin
    @(tick);
    if (second_mine_shown && vif.sem_req_valid && vif.sem_req_ready) second_requests_done++;
    if (second_requests.size() != 0 && !second_raw_queued(0)) begin
      sem_req_t req;
      req = second_requests.pop_front();
      env.cluster.raw_request(req.thread, req.seq, req.sem, req.mode);
      second_requests_fed++;
    end
    if (second_releases.size() != 0 && !second_raw_queued(1)) begin
      sem_rel_t rel;
      rel = second_releases.pop_front();
      env.cluster.raw_release(rel.thread, rel.seq, rel.sem, rel.op);
    end
    second_mine_shown = env.cluster.req_shown && env.cluster.req_current.generation == 0;
  end
endtask

task automatic start_second_trace();
  if (second_tracing) return;
  second_tracing = 1;
  start_port_trace();
  fork
    second_trace();
    second_feed();
  join_none
endtask

function automatic void second_request(thread_t thread, seq_t seq, sem_t sem, sem_mode_e mode = SEM_UNORDERED);
  second_requests.push_back('{mode: mode, sem: sem, seq: seq, thread: thread});
endfunction

function automatic void second_release(thread_t thread, seq_t seq, sem_t sem, sem_op_e op = SEM_RELEASE);
  second_releases.push_back('{op: op, sem: sem, seq: seq, thread: thread});
endfunction

// Waits until every request handed to the feed has been taken, or reports the one that is stuck
task automatic second_drain_requests(int unsigned limit, string label);
  cycle_t start;
  start = cycle;
  while (second_requests.size() != 0 || second_requests_done < second_requests_fed) begin
    if (cycle - start > limit) begin
      adc_tb_report::error($sformatf("%s: %0d requests of the test not taken after %0d cycles, the channel %s", label,
                                     second_requests.size() + second_requests_fed - second_requests_done, limit,
                                     vif.sem_req_valid ? $sformatf("not ready since cycle %0d for thread %0d", second_present_from,
                                                                   vif.sem_req_data.thread) : "idle"));
      return;
    end
    step();
  end
endtask

// Second requests per waiter, from 4 to 40 unless +SECOND_MAX lowers the top
function automatic void second_counts(int unsigned waiters, ref int unsigned counts[$]);
  int unsigned high;
  int unsigned low;
  if (!$value$plusargs("SECOND_MAX=%d", high)) high = 40;
  low = (high < 4) ? 1 : 4;
  counts.delete();
  for (int i = 0; i < waiters; i++) counts.push_back($urandom_range(high, low));
  counts[0] = low;
  counts[waiters-1] = high;
endfunction

// First requests in waiter order, then the second requests interleaved at random
function automatic void second_queue_behind(adc_packet waiting[$], int unsigned counts[$], sem_t sem);
  int unsigned left[$];
  int unsigned total;
  foreach (waiting[i]) second_request(waiting[i].thread, waiting[i].seq, sem);
  total = 0;
  foreach (counts[i]) begin
    left.push_back(counts[i]);
    total += counts[i];
  end
  while (total != 0) begin
    int unsigned pick;
    pick = $urandom_range(waiting.size() - 1, 0);
    while (left[pick] == 0) pick = (pick + 1) % waiting.size();
    second_request(waiting[pick].thread, waiting[pick].seq, sem);
    left[pick]--;
    total--;
  end
endfunction

// Index of the n-th request taken from a packet for a semaphore, or -1
function automatic int second_find(adc_packet packet, sem_t sem, int unsigned nth = 0);
  int unsigned found;
  found = 0;
  for (int i = 0; i < second_of_thread[packet.thread].size(); i++) begin
    int index;
    index = second_of_thread[packet.thread][i];
    if (second_entry[index].req.seq != packet.seq || second_entry[index].req.sem != sem) continue;
    if (found == nth) return index;
    found++;
  end
  return -1;
endfunction

function automatic int unsigned second_grant_count(adc_packet packet, sem_t sem, gnt_status_e status);
  int unsigned count;
  count = 0;
  foreach (port_gnts[i])
    if (port_gnts[i].gnt.thread == packet.thread && port_gnts[i].gnt.seq == packet.seq && port_gnts[i].gnt.sem == sem &&
        port_gnts[i].gnt.status == status)
      count++;
  return count;
endfunction

// The owner of `sem` asks for `nested` while waiters hold second requests for `sem`. Its
// request must be taken and granted within the bounds above.
task automatic second_nested(adc_packet owner, sem_t nested, int unsigned others, string label, output bit answered);
  int index;
  cycle_t queued;
  cycle_t shown;
  int unsigned limit;
  limit = SECOND_GRANT_LIMIT + 3 * others;
  second_request(owner.thread, owner.seq, nested);
  queued = cycle;
  while (grant_seen(owner, nested, GNT_OK) < 0 && cycle < queued + SEM_PROGRESS_LIMIT) step();
  index = second_find(owner, nested);
  shown = grant_seen(owner, nested, GNT_OK);
  answered = shown >= 0;
  if (index < 0) begin
    adc_tb_report::error($sformatf("%s: nested request of %s for semaphore %0d, queued in cycle %0d, not taken by cycle %0d (%s)", label,
                                   owner.name(), nested, queued, cycle,
                                   vif.sem_req_valid ? $sformatf("request of thread %0d for semaphore %0d presented since cycle %0d",
                                                                 vif.sem_req_data.thread, vif.sem_req_data.sem, second_present_from)
                                                     : "no request presented"));
    measure("second_nested_taken", "-1");
    return;
  end
  measure("second_nested_taken", $sformatf("%0d", second_taken[index] - second_presented[index]));
  measure("second_nested_granted", $sformatf("%0d", shown < 0 ? -1 : shown - second_taken[index]));
  if (shown < 0)
    adc_tb_report::error($sformatf("%s: nested request of %s for semaphore %0d taken in cycle %0d, no GNT_OK by cycle %0d", label,
                                   owner.name(), nested, second_taken[index], cycle));
  else if (shown > second_taken[index] + limit)
    adc_tb_report::error($sformatf("%s: nested request of %s for semaphore %0d taken in cycle %0d, GNT_OK shown in cycle %0d, above %0d",
                                   label, owner.name(), nested, second_taken[index], shown, limit));
endtask

// The owner lets go and the waiters take the semaphore in request order, each releasing it
// a few cycles after its GNT_OK. Their error grants must all follow that GNT_OK.
task automatic second_hand_over(adc_packet owner, sem_t sem, adc_packet waiting[$], int unsigned counts[$], string label);
  cycle_t previous;
  second_release(owner.thread, owner.seq, sem);
  previous = -1;
  foreach (waiting[i]) begin
    cycle_t granted;
    wait_grant(waiting[i], sem, GNT_OK, SEM_PROGRESS_LIMIT, label);
    granted = grant_seen(waiting[i], sem, GNT_OK);
    if (granted <= previous)
      adc_tb_report::error($sformatf("%s: %s granted semaphore %0d in cycle %0d, not after the earlier waiter in cycle %0d", label,
                                     waiting[i].name(), sem, granted, previous));
    previous = granted;
    step(3);
    second_release(waiting[i].thread, waiting[i].seq, sem);
  end
  foreach (waiting[i]) begin
    cycle_t start;
    start = cycle;
    while (second_grant_count(waiting[i], sem, GNT_ERR_REQUEST) < counts[i] && cycle < start + SEM_PROGRESS_LIMIT) step();
    if (second_grant_count(waiting[i], sem, GNT_ERR_REQUEST) < counts[i]) begin
      adc_tb_report::error($sformatf("%s: %s drew %0d of its %0d error grants for semaphore %0d by cycle %0d", label, waiting[i].name(),
                                     second_grant_count(waiting[i], sem, GNT_ERR_REQUEST), counts[i], sem, cycle));
      break;
    end
  end
  step(20);
  foreach (waiting[i]) begin
    sem_t sems[$];
    gnt_status_e expected[$];
    sems.push_back(sem);
    expected.push_back(GNT_OK);
    for (int n = 0; n < counts[i]; n++) begin
      sems.push_back(sem);
      expected.push_back(GNT_ERR_REQUEST);
    end
    expect_grants(waiting[i], sems, expected, label);
  end
endtask

function automatic void second_measures();
  measure("second_take_max", $sformatf("%0d", second_take_max));
  measure("second_take_waiting_own_max", $sformatf("%0d", second_take_exempt_max));
  measure("second_late_requests", $sformatf("%0d", second_late_requests));
  measure("second_unheld_error_grants", $sformatf("%0d, longest %0d cycles", second_unheld_count, second_unheld_max));
endfunction

// Owner C takes S. Waiters queue for S, then send between 4 and 40 second requests each,
// interleaved. C then asks for S2 before it releases S.
task automatic test_second_many(bit watchdog_off);
  adc_packet threads[$];
  adc_packet waiting[$];
  adc_packet owner;
  int unsigned counts[$];
  int unsigned waiters;
  sem_t sem;
  sem_t nested;
  sem_t sems[$];
  gnt_status_e expected[$];
  bit answered;
  directed_mode();
  if (watchdog_off) cfg.wdog_limit = 0;
  bring_up();
  start_second_trace();
  waiters = (NUM_THREADS >= 64) ? 8 : 6;
  sem = NUM_SEMS - 1;
  nested = NUM_SEMS - 2;
  spread(bound_domain(90), waiters + 1, threads);
  owner = threads[0];
  for (int i = 1; i <= waiters; i++) waiting.push_back(threads[i]);
  second_counts(waiters, counts);
  foreach (waiting[i]) measure($sformatf("second_requests_%0d", waiting[i].thread), $sformatf("%0d", counts[i]));

  second_request(owner.thread, owner.seq, sem);
  wait_grant(owner, sem, GNT_OK, 100, "second_many");
  step(8);
  second_queue_behind(waiting, counts, sem);
  second_nested(owner, nested, 0, "second_many", answered);
  if (!answered) begin
    second_measures();
    finish_test("");
    return;
  end

  second_hand_over(owner, sem, waiting, counts, "second_many");
  second_release(owner.thread, owner.seq, nested);
  step(10);
  sems = '{sem, nested};
  expected = '{GNT_OK, GNT_OK};
  expect_grants(owner, sems, expected, "second_many");
  foreach (threads[i]) finish_after(threads[i], 0, plain_completion(threads[i], OP_ENQUEUE, i % cfg.num_queues()));
  second_measures();
  finish_traffic();
endtask

// Background packets with ordinary semaphore traffic on the first few semaphores, a few
// domains shared so that ordered requests wait for their turn
task automatic second_background_run(int unsigned live);
  int unsigned ids[$];
  adc_packet running[$];
  while (second_background_on || ids.size() + running.size() != 0) begin
    for (int i = ids.size() - 1; i >= 0; i--)
      if (env.model.by_id.exists(ids[i]) && env.model.by_id[ids[i]].dispatched) begin
        running.push_back(env.model.by_id[ids[i]]);
        ids.delete(i);
      end
    for (int i = running.size() - 1; i >= 0; i--)
      if (running[i].finished) begin
        second_background.push_back(running[i]);
        running.delete(i);
      end
    if (second_background_on && ids.size() + running.size() < live) begin
      action_t steps[$];
      int unsigned rounds;
      sem_mode_e mode;
      mode = chance(40) ? SEM_ORDERED : SEM_UNORDERED;
      rounds = chance(30) ? 2 : 1;
      steps.push_back(env.cluster.wait_action($urandom_range(12, 0)));
      for (int r = 0; r < rounds; r++) begin
        sem_t sem;
        sem = sem_t'($urandom_range(SECOND_MIX_SEMS - 1, 0));
        steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem, mode));
        steps.push_back(env.cluster.wait_action($urandom_range(10, 0)));
        steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem, mode));
      end
      if (mode == SEM_ORDERED && chance(50)) steps.push_back(env.cluster.simple(ACT_SKIP));
      steps.push_back(env.cluster.wait_action($urandom_range(20, 0)));
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      ids.push_back(env.source.push(CLASS_DATA, bound_domain(20 + $urandom_range(5, 0))));
      env.cluster.plan(ids[$], steps);
    end
    second_background_live = ids.size() + running.size();
    step();
  end
  second_background_live = 0;
endtask

// The pressure of second_many while background threads run semaphore traffic and complete, and
// noise threads draw error grants that must not wait for the held ones: second requests for
// another semaphore while their own request waits, releases of semaphores they do not hold and
// requests with a stale number
task automatic test_second_many_mix();
  adc_packet threads[$];
  adc_packet waiting[$];
  adc_packet noise[$];
  adc_packet owner;
  adc_packet blocker;
  int unsigned counts[$];
  int unsigned waiters;
  int unsigned noisy;
  int unsigned left[$];
  int unsigned total;
  int unsigned sent;
  sem_t sem;
  sem_t nested;
  sem_t blocked;
  sem_t sems[$];
  gnt_status_e expected[$];
  bit answered;
  directed_mode();
  cfg.retag_domain_lo = 20;
  cfg.retag_domain_hi = 25;
  bring_up();
  start_second_trace();
  waiters = (NUM_THREADS >= 64) ? 8 : 6;
  noisy = (NUM_THREADS >= 64) ? 4 : 3;
  sem = NUM_SEMS - 1;
  nested = NUM_SEMS - 2;
  blocked = NUM_SEMS - 3;
  spread(bound_domain(90), waiters + noisy + 2, threads);
  owner = threads[0];
  blocker = threads[1];
  for (int i = 0; i < noisy; i++) noise.push_back(threads[2 + i]);
  for (int i = 0; i < waiters; i++) waiting.push_back(threads[2 + noisy + i]);
  second_counts(waiters, counts);

  second_background_on = 1;
  fork
    second_background_run((NUM_THREADS >= 64) ? 48 : 12);
  join_none
  step(40);

  // Owner and blocker take their semaphores and the noise threads queue behind the blocker
  second_request(owner.thread, owner.seq, sem);
  second_request(blocker.thread, blocker.seq, blocked);
  wait_grant(owner, sem, GNT_OK, 200, "second_many_mix");
  wait_grant(blocker, blocked, GNT_OK, 200, "second_many_mix");
  foreach (noise[i]) second_request(noise[i].thread, noise[i].seq, blocked);
  second_drain_requests(200, "second_many_mix");

  // Waiters queue, then second requests with a noise message after every fourth
  foreach (waiting[i]) second_request(waiting[i].thread, waiting[i].seq, sem);
  total = 0;
  foreach (counts[i]) begin
    left.push_back(counts[i]);
    total += counts[i];
  end
  sent = 0;
  while (total != 0) begin
    int unsigned pick;
    pick = $urandom_range(waiters - 1, 0);
    while (left[pick] == 0) pick = (pick + 1) % waiters;
    second_request(waiting[pick].thread, waiting[pick].seq, sem);
    left[pick]--;
    total--;
    if (++sent % 4 == 0) begin
      adc_packet other;
      sem_t target;
      other = noise[$urandom_range(noisy - 1, 0)];
      target = sem_t'($urandom_range(SECOND_MIX_SEMS, 0));
      if (target == SECOND_MIX_SEMS) target = sem;
      case ($urandom_range(2, 0))
        0: second_request(other.thread, other.seq, target);
        1: second_release(other.thread, other.seq, target);
        default: second_request(blocker.thread, blocker.seq ^ 32'h1, target);
      endcase
    end
  end
  second_nested(owner, nested, SECOND_MIX_SEMS, "second_many_mix", answered);
  if (!answered) begin
    second_measures();
    finish_test("");
    return;
  end

  second_hand_over(owner, sem, waiting, counts, "second_many_mix");
  second_release(owner.thread, owner.seq, nested);
  second_release(blocker.thread, blocker.seq, blocked);
  foreach (noise[i]) begin
    wait_grant(noise[i], blocked, GNT_OK, SEM_PROGRESS_LIMIT, "second_many_mix");
    step(2);
    second_release(noise[i].thread, noise[i].seq, blocked);
  end
  step(40);
  sems = '{sem, nested};
  expected = '{GNT_OK, GNT_OK};
  expect_grants(owner, sems, expected, "second_many_mix");

  second_background_on = 0;
  while (second_background_live != 0) step();
  foreach (threads[i]) finish_after(threads[i], 0, plain_completion(threads[i], OP_ENQUEUE, i % cfg.num_queues()));
  measure("second_background_packets", $sformatf("%0d", second_background.size()));
  second_measures();
  finish_traffic();
endtask

// Grants that a thread's requests must draw, in request order: the error grant of every
// rejected request, and a GNT_OK for every accepted one that its thread's end did not cancel
function automatic void second_expect_thread(thread_t thread, string label);
  string seen;
  string wanted;
  gnt_status_e statuses[$];
  sem_t sems[$];
  int unsigned found;
  for (int i = 0; i < second_of_thread[thread].size(); i++) begin
    adc_sem_request entry;
    entry = second_entry[second_of_thread[thread][i]];
    if (entry.outcome == EXPECT_OK && entry.cancel_cycle >= 0) continue;
    sems.push_back(entry.req.sem);
    case (entry.outcome)
      EXPECT_OK: statuses.push_back(GNT_OK);
      EXPECT_ERR_THREAD: statuses.push_back(GNT_ERR_THREAD);
      default: statuses.push_back(GNT_ERR_REQUEST);
    endcase
  end
  seen = "";
  wanted = "";
  found = 0;
  foreach (statuses[i]) wanted = $sformatf("%s %s(%0d)", wanted, statuses[i].name(), sems[i]);
  foreach (port_gnts[i])
    if (port_gnts[i].gnt.thread == thread) begin
      seen = $sformatf("%s %s(%0d)", seen, port_gnts[i].gnt.status.name(), port_gnts[i].gnt.sem);
      if (found < statuses.size() && (port_gnts[i].gnt.status != statuses[found] || port_gnts[i].gnt.sem != sems[found]))
        found = statuses.size() + 1;
      found++;
    end
  if (found != statuses.size())
    adc_tb_report::error($sformatf("%s: thread %0d drew%s, its requests call for%s", label, thread, seen, wanted));
endfunction

// Waiters with many held second requests end while their first request waits: two expire,
// two complete and then send requests with their old number, and the others are served
task automatic test_second_many_end();
  adc_packet early[$];
  adc_packet threads[$];
  adc_packet waiting[$];
  adc_packet ending[$];
  adc_packet survivors[$];
  adc_packet owner;
  int unsigned counts[$];
  int unsigned survivor_counts[$];
  int unsigned per_group;
  int unsigned queued;
  int unsigned limit;
  cycle_t expiry;
  sem_t sem;
  sem_t nested;
  sem_t sems[$];
  gnt_status_e expected[$];
  bit answered;
  directed_mode();
  cfg.wdog_limit = 0;
  bring_up();
  start_second_trace();
  per_group = (NUM_THREADS >= 64) ? 3 : 2;
  sem = NUM_SEMS - 1;
  nested = NUM_SEMS - 2;

  // The threads that expire are dispatched well ahead of the rest, so a limit that ends them
  // leaves the others running
  spread(bound_domain(110), per_group, early);
  step(SECOND_END_GAP);
  spread(bound_domain(120), 2 * per_group + 1, threads);
  owner = threads[0];
  for (int i = 0; i < per_group; i++) begin
    waiting.push_back(early[i]);
    waiting.push_back(threads[1 + i]);
    waiting.push_back(threads[1 + per_group + i]);
  end
  second_counts(waiting.size(), counts);

  second_request(owner.thread, owner.seq, sem);
  wait_grant(owner, sem, GNT_OK, 100, "second_many_end");
  step(8);
  second_queue_behind(waiting, counts, sem);
  queued = 0;
  foreach (counts[i]) queued += counts[i] + 1;

  // The limit is set so that the early threads expire once every request could have been
  // taken at one every two cycles
  expiry = cycle + 2 * queued + 60;
  limit = int'(expiry - early[0].dispatch_cycle);
  set_limit(limit);
  second_drain_requests(2 * queued + 40, "second_many_end");
  while (cycle < expiry + 100) begin
    bit all_expired;
    all_expired = 1;
    foreach (early[i]) if (!early[i].timed_out) all_expired = 0;
    if (all_expired) break;
    step();
  end
  set_limit(0);
  foreach (early[i])
    if (!early[i].timed_out)
      adc_tb_report::error($sformatf("%s did not expire under the limit of %0d cycles", early[i].name(), limit));

  // Two completions while the first request waits, then requests with the old number
  for (int i = 0; i < per_group; i++) begin
    ending.push_back(threads[1 + i]);
    survivors.push_back(threads[1 + per_group + i]);
    survivor_counts.push_back(counts[3 * i + 2]);
  end
  foreach (ending[i]) finish_after(ending[i], 0, plain_completion(ending[i], OP_ENQUEUE, i % cfg.num_queues()));
  foreach (ending[i]) while (!ending[i].cmp_seen) step();
  step(3);
  foreach (ending[i]) begin
    second_request(ending[i].thread, ending[i].seq, sem);
    second_request(ending[i].thread, ending[i].seq, nested);
  end
  foreach (early[i]) second_request(early[i].thread, early[i].seq, sem);
  second_drain_requests(SEM_PROGRESS_LIMIT, "second_many_end");

  second_nested(owner, nested, 0, "second_many_end", answered);
  if (!answered) begin
    second_measures();
    finish_test("");
    return;
  end
  second_hand_over(owner, sem, survivors, survivor_counts, "second_many_end");
  second_release(owner.thread, owner.seq, nested);
  step(10);
  sems = '{sem, nested};
  expected = '{GNT_OK, GNT_OK};
  expect_grants(owner, sems, expected, "second_many_end");

  // Every error grant of the ended threads leaves, after the held ones, and nothing else
  foreach (early[i]) begin
    cycle_t start;
    start = cycle;
    while (cycle < start + SEM_PROGRESS_LIMIT) begin
      bit open;
      open = 0;
      foreach (second_of_thread[early[i].thread][j]) begin
        int index;
        index = second_of_thread[early[i].thread][j];
        if (second_shown[index] < 0 && second_entry[index].outcome != EXPECT_OK) open = 1;
      end
      foreach (second_of_thread[ending[i].thread][j]) begin
        int index;
        index = second_of_thread[ending[i].thread][j];
        if (second_shown[index] < 0 && second_entry[index].outcome != EXPECT_OK) open = 1;
      end
      if (!open) break;
      step();
    end
  end
  step(20);
  foreach (early[i]) second_expect_thread(early[i].thread, "second_many_end");
  foreach (ending[i]) second_expect_thread(ending[i].thread, "second_many_end");
  foreach (survivors[i]) second_expect_thread(survivors[i].thread, "second_many_end");

  foreach (early[i]) unhang(early[i], plain_completion(early[i], OP_ENQUEUE, i % cfg.num_queues()));
  foreach (early[i]) while (!early[i].late_seen) step();
  finish_after(owner, 0, plain_completion(owner, OP_ENQUEUE, 0));
  foreach (survivors[i]) finish_after(survivors[i], 0, plain_completion(survivors[i], OP_ENQUEUE, i % cfg.num_queues()));
  second_measures();
  finish_traffic();
endtask

// C holds semaphore 1, and X queues behind it and asks again, so X's error grant for 1 is held.
// With the grant port held, A1 and A2 take 2 and 3 and C lets 1 go, so three grants wait in
// the output buffer and the held one cannot be made. X then asks for 4 in cycle c, which
// waits in the check register, and completes in c + offset. X was running at that handshake,
// so the request must be cancelled by the end with no grant and no event.
task automatic second_wait_end_round(int unsigned round, int unsigned offset);
  adc_packet threads[$];
  adc_packet owner;
  adc_packet waiter;
  adc_packet first;
  adc_packet second;
  adc_packet order[$];
  sem_t sems[$];
  gnt_status_e expected[$];
  logic [APB_DATA_W-1:0] thread_errors;
  logic [APB_DATA_W-1:0] request_errors;
  logic [APB_DATA_W-1:0] data;
  cycle_t start;
  cycle_t freed;
  cycle_t asked;
  cycle_t ended;
  cycle_t open_from;
  int index;
  int shown;
  string label;
  label = $sformatf("second_wait_end, end in c + %0d", offset);
  spread(bound_domain(150 + 4 * round), 4, threads);
  owner = threads[0];
  waiter = threads[1];
  first = threads[2];
  second = threads[3];

  request_at(owner, 1, cycle + 4);
  wait_grant(owner, 1, GNT_OK, 100, label);
  step(8);

  // Counters and interrupt bits before the round
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_THREAD, thread_errors);
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_REQUEST, request_errors);
  reg_write(REG_IRQ_STATUS, 32'h1_FFFF);
  while (!env.apb.idle()) step();
  step(4);

  // The release in c - 10 makes X's GNT_OK for 1 in c - 7 (checked c - 9, selected c - 8),
  // while the buffer holds only the grants of A1 and A2. A buffer of three takes no further
  // selection, so the held error grant waits for the port.
  semx_mark();
  start = cycle + 4;
  freed = start + 16;
  asked = start + 26;
  ended = asked + offset;
  open_from = asked + 30;
  grant_low(start + 6, open_from);
  finish_at(waiter, ended, plain_completion(waiter, OP_ENQUEUE, 1));
  request_at(waiter, 1, start);
  request_at(waiter, 1, start + 1);
  request_at(first, 2, start + 8);
  request_at(second, 3, start + 9);
  release_at(owner, 1, freed);
  request_at(waiter, 4, asked);
  wait_cycle(open_from);

  // Every grant due, then time for a late one
  wait_grant(waiter, 1, GNT_ERR_REQUEST, SEM_PROGRESS_LIMIT, label);
  step(200);

  check_request_cycle(waiter, 1, 0, start, label);
  check_request_cycle(waiter, 1, 1, start + 1, label);
  check_request_cycle(first, 2, 0, start + 8, label);
  check_request_cycle(second, 3, 0, start + 9, label);
  check_request_cycle(waiter, 4, 0, asked, label);
  if (semx_release_cycle(owner, 1) != freed)
    adc_tb_report::error($sformatf("%s: release of semaphore 1 by %s taken in cycle %0d, planned %0d", label, owner.name(),
                                   semx_release_cycle(owner, 1), freed));
  if (!waiter.cmp_seen || waiter.cmp_cycle != ended)
    adc_tb_report::error($sformatf("%s: completion of %s %s, planned in cycle %0d", label, waiter.name(),
                                   waiter.cmp_seen ? $sformatf("taken in cycle %0d", waiter.cmp_cycle) : "not taken", ended));

  // X's request for 4 draws nothing, and the grants leave in the order they were made
  sems = '{1};
  expected = '{GNT_OK};
  expect_grants(owner, sems, expected, label);
  sems = '{2};
  expect_grants(first, sems, expected, label);
  sems = '{3};
  expect_grants(second, sems, expected, label);
  sems = '{1, 1};
  expected = '{GNT_OK, GNT_ERR_REQUEST};
  expect_grants(waiter, sems, expected, label);
  order = '{first, second, waiter, waiter};
  sems = '{2, 3, 1, 1};
  shown = 0;
  foreach (semx_grants[i]) begin
    if (semx_grants[i].shown < semx_since) continue;
    if (shown >= order.size())
      adc_tb_report::error($sformatf("%s: grant %s of semaphore %0d to thread %0d shown in cycle %0d, after the four grants of the round",
                                     label, semx_grants[i].gnt.status.name(), semx_grants[i].gnt.sem, semx_grants[i].gnt.thread,
                                     semx_grants[i].shown));
    else if (semx_grants[i].gnt.thread != order[shown].thread || semx_grants[i].gnt.sem != sems[shown])
      adc_tb_report::error($sformatf("%s: grant %0d of the round is %s of semaphore %0d to thread %0d, expected semaphore %0d to thread %0d",
                                     label, shown, semx_grants[i].gnt.status.name(), semx_grants[i].gnt.sem, semx_grants[i].gnt.thread,
                                     sems[shown], order[shown].thread));
    shown++;
  end
  if (shown < order.size()) adc_tb_report::error($sformatf("%s: %0d grants shown in the round, expected %0d", label, shown, order.size()));
  index = semx_grant_index(waiter, 4);
  measure($sformatf("second_wait_end_%0d_grant_for_4", offset),
          (index < 0) ? "none" : $sformatf("%s in c + %0d", semx_grants[index].gnt.status.name(), semx_grants[index].shown - asked));

  // The round's one event is the second request's ERR_SEM_REQUEST
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_THREAD, data);
  if (data != thread_errors)
    adc_tb_report::error($sformatf("%s: CNT_ERR[ERR_SEM_THREAD] moved from %0d to %0d", label, thread_errors, data));
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_REQUEST, data);
  if (data != request_errors + 1)
    adc_tb_report::error($sformatf("%s: CNT_ERR[ERR_SEM_REQUEST] moved from %0d to %0d, expected one more", label, request_errors, data));
  reg_expect(REG_IRQ_STATUS, 32'h1 << ERR_SEM_REQUEST, $sformatf("%s: IRQ_STATUS", label));

  finish_after(owner, 0, plain_completion(owner, OP_ENQUEUE, 0));
  finish_after(first, 0, plain_completion(first, OP_ENQUEUE, 2));
  finish_after(second, 0, plain_completion(second, OP_ENQUEUE, 3));
  wait_all_released(threads, 2000);
  step(env.semchk.node_settle);
endtask

task automatic test_second_wait_end();
  int unsigned offsets[$];
  directed_mode();
  cfg.wdog_limit = 0;

  // Room for the errors of all three rounds
  cfg.max_errors = 40;
  adc_tb_report::max_errors = 40;
  bring_up();
  start_port_trace();
  start_grant_watch();
  offsets = '{0, 2, 5};
  foreach (offsets[i]) second_wait_end_round(i, offsets[i]);
  finish_traffic();
endtask

// Request or skip whose handshake falls in cycle `at` on an idle channel
task automatic second_message_at(adc_packet packet, sem_t sem, sem_mode_e mode, cycle_t at);
  wait_cycle(at - 2);
  env.cluster.raw_request(packet.thread, packet.seq, sem, mode);
endtask

task automatic second_skip_at(adc_packet packet, cycle_t at);
  wait_cycle(at - 2);
  env.cluster.raw_release(packet.thread, packet.seq, 0, SEM_SKIP);
endtask

task automatic second_judged_counts(logic [APB_DATA_W-1:0] counted, int unsigned added, string label);
  logic [APB_DATA_W-1:0] data;
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_REQUEST, data);
  if (data != counted + added)
    adc_tb_report::error($sformatf("%s: CNT_ERR[ERR_SEM_REQUEST] moved from %0d to %0d, expected %0d more", label, counted, data, added));
  reg_expect(REG_IRQ_STATUS, 32'h1 << ERR_SEM_REQUEST, $sformatf("%s: IRQ_STATUS", label));
endtask

// X waits for semaphore 1 behind C and asks for it again, and its GNT_OK for 1 is the third
// grant held in the output buffer, so the held error grant waits as in second_wait_end. X then
// asks in cycle c for a request refused at that handshake, and the request waits in the check
// register until the port opens. Variant 0 asks for semaphore 5, which X holds, and offers the
// release of 5 in c + 3, which must wait until the request has been checked. Variant 3 does the
// same with the release taken in c itself. Both must give the request GNT_ERR_REQUEST. Variant 1
// asks for 5 and completes in c + 3. Variant 2 skips before the round, asks for 4 in ordered
// mode and completes in c + 3. The request is still pending when X ends, so in these two it
// must be cancelled with no grant and no event.
task automatic second_judged_refused_round(int unsigned round, int unsigned variant);
  adc_packet threads[$];
  adc_packet owner;
  adc_packet waiter;
  adc_packet first;
  adc_packet second;
  sem_t asked_sem;
  sem_mode_e mode;
  sem_t sems[$];
  gnt_status_e expected[$];
  logic [APB_DATA_W-1:0] request_errors;
  cycle_t start;
  cycle_t freed;
  cycle_t asked;
  cycle_t moved;
  cycle_t open_from;
  cycle_t released;
  bit ends;
  int index;
  string label;
  case (variant)
    0: label = "second_wait_judged, held semaphore released in the wait";
    1: label = "second_wait_judged, held semaphore, end in the wait";
    2: label = "second_wait_judged, ordered after a skip, end in the wait";
    default: label = "second_wait_judged, held semaphore released at the handshake";
  endcase
  spread(bound_domain(170 + 4 * round), 4, threads);
  owner = threads[0];
  waiter = threads[1];
  first = threads[2];
  second = threads[3];
  asked_sem = (variant == 2) ? 4 : 5;
  mode = (variant == 2) ? SEM_ORDERED : SEM_UNORDERED;
  ends = variant == 1 || variant == 2;

  request_at(owner, 1, cycle + 4);
  wait_grant(owner, 1, GNT_OK, 100, label);
  if (variant != 2) begin
    request_at(waiter, 5, cycle + 4);
    wait_grant(waiter, 5, GNT_OK, 100, label);
  end
  step(8);

  reg_read(REG_CNT_ERR + 4 * ERR_SEM_REQUEST, request_errors);
  reg_write(REG_IRQ_STATUS, 32'h1_FFFF);
  while (!env.apb.idle()) step();
  step(4);

  // Same timing as second_wait_end, with the refused request in c and its thread's move in c + 3
  semx_mark();
  start = cycle + 4;
  freed = start + 16;
  asked = start + 26;
  moved = asked + 3;
  open_from = asked + 30;
  grant_low(start + 6, open_from);
  if (ends) finish_at(waiter, moved, plain_completion(waiter, OP_ENQUEUE, 1));
  request_at(waiter, 1, start);
  request_at(waiter, 1, start + 1);
  if (variant == 2) second_skip_at(waiter, start + 3);
  request_at(first, 2, start + 8);
  request_at(second, 3, start + 9);
  release_at(owner, 1, freed);
  if (variant == 3) release_at(waiter, 5, asked);
  second_message_at(waiter, asked_sem, mode, asked);
  if (variant == 0) release_at(waiter, 5, moved);
  wait_cycle(open_from);
  wait_grant(waiter, 1, GNT_ERR_REQUEST, SEM_PROGRESS_LIMIT, label);
  step(200);

  check_request_cycle(waiter, 1, 0, start, label);
  check_request_cycle(waiter, 1, 1, start + 1, label);
  check_request_cycle(waiter, asked_sem, (variant == 2) ? 0 : 1, asked, label);
  if (semx_release_cycle(owner, 1) != freed)
    adc_tb_report::error($sformatf("%s: release of semaphore 1 by %s taken in cycle %0d, planned %0d", label, owner.name(),
                                   semx_release_cycle(owner, 1), freed));

  // The release channel is closed from c + 1 until the request has been checked, which is
  // after the held error grant has been made, and that needs the port
  released = semx_release_cycle(waiter, 5);
  if (variant == 3 && released != asked)
    adc_tb_report::error($sformatf("%s: release of semaphore 5 by %s taken in cycle %0d, planned %0d", label, waiter.name(), released, asked));
  if (variant == 0 && released <= open_from)
    adc_tb_report::error($sformatf("%s: release of semaphore 5 by %s, offered in cycle %0d, taken in cycle %0d while the request of cycle %0d waited (port held until %0d)",
                                   label, waiter.name(), moved, released, asked, open_from));
  if (variant == 0)
    measure("second_wait_judged_0_release", (released < 0) ? "none" : $sformatf("c + %0d", released - asked));
  if (variant == 2 && waiter.skip_cycle != start + 3)
    adc_tb_report::error($sformatf("%s: skip of %s taken in cycle %0d, planned %0d", label, waiter.name(), waiter.skip_cycle, start + 3));
  if (ends && (!waiter.cmp_seen || waiter.cmp_cycle != moved))
    adc_tb_report::error($sformatf("%s: completion of %s %s, planned in cycle %0d", label, waiter.name(),
                                   waiter.cmp_seen ? $sformatf("taken in cycle %0d", waiter.cmp_cycle) : "not taken", moved));

  sems = '{1};
  expected = '{GNT_OK};
  expect_grants(owner, sems, expected, label);
  sems = '{2};
  expect_grants(first, sems, expected, label);
  sems = '{3};
  expect_grants(second, sems, expected, label);
  case (variant)
    1: begin
      sems = '{5, 1, 1};
      expected = '{GNT_OK, GNT_OK, GNT_ERR_REQUEST};
    end
    2: begin
      sems = '{1, 1};
      expected = '{GNT_OK, GNT_ERR_REQUEST};
    end
    default: begin
      sems = '{5, 1, 1, 5};
      expected = '{GNT_OK, GNT_OK, GNT_ERR_REQUEST, GNT_ERR_REQUEST};
    end
  endcase
  expect_grants(waiter, sems, expected, label);
  index = semx_grant_index(waiter, asked_sem);
  measure($sformatf("second_wait_judged_%0d_grant", variant),
          (index < 0) ? "none" : $sformatf("%s in c + %0d", semx_grants[index].gnt.status.name(), semx_grants[index].shown - asked));

  // The second request for 1, and the refused request unless the end cancelled it
  second_judged_counts(request_errors, ends ? 1 : 2, label);

  finish_after(owner, 0, plain_completion(owner, OP_ENQUEUE, 0));
  finish_after(first, 0, plain_completion(first, OP_ENQUEUE, 2));
  finish_after(second, 0, plain_completion(second, OP_ENQUEUE, 3));
  if (!ends) finish_after(waiter, 0, plain_completion(waiter, OP_ENQUEUE, 1));
  wait_all_released(threads, 2000);
  step(env.semchk.node_settle);
endtask

// P waits for semaphore 1 behind C and asks for it again, the grant port is held, three
// grants of other threads fill the output buffer, and P completes, so its held error grant
// waits. Thread enables send the next packet Q to P's thread, into a domain of its own, or
// behind an older thread O that keeps running. Q asks for 4 in ordered mode in cycle c, once
// it surely has the turn if it is alone, and offers a skip in c + 3, which must wait until
// the request has been checked after the port opens. Alone, Q had its turn at the handshake
// and must get GNT_OK. Behind O it had none, and the skip must cancel the request with
// GNT_ERR_REQUEST.
task automatic second_judged_turn_round(int unsigned round, bit behind);
  adc_packet threads[$];
  adc_packet owner;
  adc_packet ended;
  adc_packet fillers[$];
  adc_packet older;
  adc_packet fresh;
  int unsigned domain;
  int unsigned id;
  sem_t sems[$];
  gnt_status_e expected[$];
  logic [APB_DATA_W-1:0] request_errors;
  cycle_t start;
  cycle_t asked;
  cycle_t opened;
  cycle_t wait_start;
  int index;
  string label;
  label = behind ? "second_wait_judged, skip without the turn" : "second_wait_judged, skip with the turn";
  domain = bound_domain(190 + 8 * round + 6);
  if (behind) begin
    id = env.source.push(CLASS_DATA, domain);
    wait_dispatch(id, older);
  end
  spread(bound_domain(190 + 8 * round), 5, threads);
  owner = threads[0];
  ended = threads[1];
  for (int i = 2; i < 5; i++) fillers.push_back(threads[i]);

  request_at(owner, 1, cycle + 4);
  wait_grant(owner, 1, GNT_OK, 100, label);
  step(8);

  reg_read(REG_CNT_ERR + 4 * ERR_SEM_REQUEST, request_errors);
  reg_write(REG_IRQ_STATUS, 32'h1_FFFF);
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, (w == ended.thread / 32) ? (32'h1 << (ended.thread % 32)) : 32'h0);
  id = env.source.push(CLASS_DATA, domain);
  while (!env.apb.idle()) step();
  step(4);

  // The port is held until Q's request has been taken and its skip offered. The first window
  // covers the dispatch of Q, and the second, set once c is known, the rest.
  semx_mark();
  start = cycle + 4;
  grant_low(start + 6, start + 400);
  finish_at(ended, start + 20, plain_completion(ended, OP_ENQUEUE, 1));
  request_at(ended, 1, start);
  request_at(ended, 1, start + 1);
  request_at(fillers[0], 2, start + 8);
  request_at(fillers[1], 3, start + 9);
  request_at(fillers[2], 6, start + 10);
  wait_dispatch(id, fresh, 300);
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, 32'hFFFF_FFFF);
  if (fresh == null || fresh.thread != ended.thread || cycle > start + 380) begin
    finish_test($sformatf("%s: the next packet did not reach thread %0d in time", label, ended.thread));
    return;
  end

  // The cancelled node of P must have left its queue, or the join could wait in READY
  asked = fresh.dispatch_cycle + env.semchk.turn_settle + 8;
  if (asked < ended.cmp_cycle + env.semchk.node_settle + 8) asked = ended.cmp_cycle + env.semchk.node_settle + 8;
  grant_low(start + 300, asked + 30);
  opened = (asked + 30 > start + 400) ? asked + 30 : start + 400;
  second_message_at(fresh, 4, SEM_ORDERED, asked);
  second_skip_at(fresh, asked + 3);
  wait_cycle(opened);
  wait_start = cycle;
  while (semx_grant_index(fresh, 4) < 0 && cycle < wait_start + SEM_PROGRESS_LIMIT) step();
  step(200);

  check_request_cycle(ended, 1, 0, start, label);
  check_request_cycle(ended, 1, 1, start + 1, label);
  check_request_cycle(fresh, 4, 0, asked, label);
  if (!ended.cmp_seen || ended.cmp_cycle != start + 20)
    adc_tb_report::error($sformatf("%s: completion of %s %s, planned in cycle %0d", label, ended.name(),
                                   ended.cmp_seen ? $sformatf("taken in cycle %0d", ended.cmp_cycle) : "not taken", start + 20));
  if (fresh.skip_cycle <= opened)
    adc_tb_report::error($sformatf("%s: skip of %s, offered in cycle %0d, taken in cycle %0d while the request of cycle %0d waited (port held until %0d)",
                                   label, fresh.name(), asked + 3, fresh.skip_cycle, asked, opened));
  measure($sformatf("second_wait_judged_%0d_skip", 4 + behind), (fresh.skip_cycle < 0) ? "none" : $sformatf("c + %0d", fresh.skip_cycle - asked));
  if (behind && older.pass_cycle >= 0)
    adc_tb_report::error($sformatf("%s: %s passed in cycle %0d, before the end of the round", label, older.name(), older.pass_cycle));

  sems = '{1};
  expected = '{GNT_OK};
  expect_grants(owner, sems, expected, label);
  sems = '{2};
  expect_grants(fillers[0], sems, expected, label);
  sems = '{3};
  expect_grants(fillers[1], sems, expected, label);
  sems = '{6};
  expect_grants(fillers[2], sems, expected, label);
  sems = '{1};
  expected = '{GNT_ERR_REQUEST};
  expect_grants(ended, sems, expected, label);
  sems = '{4};
  expected = '{behind ? GNT_ERR_REQUEST : GNT_OK};
  expect_grants(fresh, sems, expected, label);
  index = semx_grant_index(fresh, 4);
  measure($sformatf("second_wait_judged_%0d_grant", 4 + behind),
          (index < 0) ? "none" : $sformatf("%s in c + %0d", semx_grants[index].gnt.status.name(), semx_grants[index].shown - asked));

  // P's second request for 1, and the request cancelled by the skip
  second_judged_counts(request_errors, behind ? 2 : 1, label);

  finish_after(owner, 0, plain_completion(owner, OP_ENQUEUE, 0));
  foreach (fillers[i]) finish_after(fillers[i], 0, plain_completion(fillers[i], OP_ENQUEUE, 2 + i));
  finish_after(fresh, 0, plain_completion(fresh, OP_ENQUEUE, 1));
  if (behind) begin
    finish_after(older, 0, plain_completion(older, OP_ENQUEUE, 0));
    threads.push_back(older);
  end
  threads.push_back(fresh);
  wait_all_released(threads, 2000);
  step(env.semchk.node_settle);
endtask

// A request that waits for held error grants keeps the judgement of its handshake
task automatic test_second_wait_judged();
  directed_mode();
  cfg.wdog_limit = 0;

  // Room for the errors of all six rounds
  cfg.max_errors = 70;
  adc_tb_report::max_errors = 70;
  bring_up();
  start_port_trace();
  start_grant_watch();
  for (int variant = 0; variant < 4; variant++) second_judged_refused_round(variant, variant);
  second_judged_turn_round(0, 0);
  second_judged_turn_round(1, 1);
  finish_traffic();
endtask

task automatic run_second_test(output bit found);
  found = 1;
  case (test_name)
    "second_many": test_second_many(0);
    "second_many_wdog_off": test_second_many(1);
    "second_many_mix": test_second_many_mix();
    "second_many_end": test_second_many_end();
    "second_wait_end": test_second_wait_end();
    "second_wait_judged": test_second_wait_judged();
    default: found = 0;
  endcase
endtask
