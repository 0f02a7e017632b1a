// Directed cases at the ports: error grants, expiry successors, re-tag latency and hold, QUAR_RELEASE range

// Semaphore traffic seen at the ports, in handshake order
typedef struct {
  sem_req_t req;
  cycle_t   cycle;
} port_req_t;

typedef struct {
  sem_gnt_t gnt;
  cycle_t   cycle;
} port_gnt_t;

port_req_t port_reqs[$];
port_gnt_t port_gnts[$];
port_req_t port_open[NUM_THREADS][$];
bit        port_tracing;

// A free semaphore with a waiter is granted within this many cycles (semaphore unit, Unit
// testbench), and we hold a request that waits for the channel to the same figure
localparam int unsigned SEM_PROGRESS_LIMIT = 3000;

// Grants to one thread leave in the order of its requests. Only an error grant of a request
// for another semaphore may pass an older request of the thread that still waits.
task automatic port_trace();
  forever begin
    @(tick);
    if (!vif.rst_ni) continue;
    if (vif.sem_req_valid && vif.sem_req_ready) begin
      port_reqs.push_back('{req: vif.sem_req_data, cycle: cycle});
      port_open[vif.sem_req_data.thread].push_back('{req: vif.sem_req_data, cycle: cycle});
    end
    if (vif.sem_gnt_valid && vif.sem_gnt_ready) begin
      sem_gnt_t gnt;
      int index;
      gnt = vif.sem_gnt_data;
      port_gnts.push_back('{gnt: gnt, cycle: cycle});
      index = -1;
      foreach (port_open[gnt.thread][i])
        if (port_open[gnt.thread][i].req.seq == gnt.seq && port_open[gnt.thread][i].req.sem == gnt.sem) begin
          index = i;
          break;
        end
      if (index < 0) continue;
      for (int i = 0; i < index; i++) begin
        port_req_t older;
        older = port_open[gnt.thread][i];
        if (older.req.seq != gnt.seq) continue;
        if (gnt.status == GNT_OK || older.req.sem == gnt.sem)
          adc_tb_report::error($sformatf("grant %s of semaphore %0d to thread %0d (request of cycle %0d) left ahead of the grant of its request for semaphore %0d in cycle %0d",
                                         gnt.status.name(), gnt.sem, gnt.thread, port_open[gnt.thread][index].cycle, older.req.sem, older.cycle));
      end
      port_open[gnt.thread].delete(index);
    end
  end
endtask

task automatic start_port_trace();
  if (port_tracing) return;
  port_tracing = 1;
  fork
    port_trace();
  join_none
endtask

// Handshake cycle of the n-th grant to a packet for a semaphore with a status, or -1
function automatic cycle_t grant_seen(adc_packet packet, sem_t sem, gnt_status_e status, int unsigned nth = 0);
  int unsigned found;
  found = 0;
  foreach (port_gnts[i])
    if (port_gnts[i].gnt.thread == packet.thread && port_gnts[i].gnt.seq == packet.seq && port_gnts[i].gnt.sem == sem &&
        port_gnts[i].gnt.status == status) begin
      if (found == nth) return port_gnts[i].cycle;
      found++;
    end
  return -1;
endfunction

function automatic cycle_t request_seen(adc_packet packet, sem_t sem, int unsigned nth = 0);
  int unsigned found;
  found = 0;
  foreach (port_reqs[i])
    if (port_reqs[i].req.thread == packet.thread && port_reqs[i].req.seq == packet.seq && port_reqs[i].req.sem == sem) begin
      if (found == nth) return port_reqs[i].cycle;
      found++;
    end
  return -1;
endfunction

task automatic wait_grant(adc_packet packet, sem_t sem, gnt_status_e status, int unsigned limit, string label);
  cycle_t start;
  start = cycle;
  while (grant_seen(packet, sem, status) < 0) begin
    if (cycle - start > limit) begin
      finish_test($sformatf("%s: no %s of semaphore %0d to %s within %0d cycles", label, status.name(), sem, packet.name(), limit));
      return;
    end
    step();
  end
endtask

// Request planned for the handshake cycle `at`, checked against the cycle it was taken in
task automatic check_request_cycle(adc_packet packet, sem_t sem, int unsigned nth, cycle_t at, string label);
  if (request_seen(packet, sem, nth) != at)
    adc_tb_report::error($sformatf("%s: request %0d of %s for semaphore %0d taken in cycle %0d, planned %0d", label, nth, packet.name(),
                                   sem, request_seen(packet, sem, nth), at));
endtask

task automatic release_at(adc_packet packet, sem_t sem, cycle_t at);
  wait_cycle(at - 2);
  env.cluster.raw_release(packet.thread, packet.seq, sem, SEM_RELEASE);
endtask

// The grants of a packet in the order they left must be exactly `expected`
function automatic void expect_grants(adc_packet packet, sem_t sems[$], gnt_status_e expected[$], string label);
  sem_t seen_sems[$];
  gnt_status_e seen[$];
  string text;
  foreach (port_gnts[i])
    if (port_gnts[i].gnt.thread == packet.thread && port_gnts[i].gnt.seq == packet.seq) begin
      seen_sems.push_back(port_gnts[i].gnt.sem);
      seen.push_back(port_gnts[i].gnt.status);
    end
  text = "";
  foreach (seen[i]) text = $sformatf("%s %s(%0d)", text, seen[i].name(), seen_sems[i]);
  if (seen.size() != expected.size()) begin
    adc_tb_report::error($sformatf("%s: %s got %0d grants (%s), expected %0d", label, packet.name(), seen.size(), text, expected.size()));
    return;
  end
  foreach (expected[i])
    if (seen[i] != expected[i] || seen_sems[i] != sems[i]) begin
      adc_tb_report::error($sformatf("%s: grants of %s left as%s, expected %s(%0d) in place %0d", label, packet.name(), text,
                                     expected[i].name(), sems[i], i));
      return;
    end
endfunction

// Error grant of a second pending request against a later GNT_OK of the same thread. Thread C
// holds semaphore 1. A asks for 1 twice, B asks for 2 and then 3 while 2 is pending, one
// request per cycle from c. B gets 2, releases it in c + 13 and asks for 3 again in c + 14.
// B's error grant must leave before that GNT_OK, while C still holds 1.
task automatic test_sem_err_grant_order();
  adc_packet threads[$];
  adc_packet owner;
  adc_packet first;
  adc_packet second;
  cycle_t start;
  cycle_t error_grant;
  cycle_t late_grant;
  sem_t sems[$];
  gnt_status_e expected[$];
  directed_mode();
  bring_up();
  start_port_trace();
  spread(bound_domain(70), 3, threads);
  owner = threads[0];
  first = threads[1];
  second = threads[2];

  start = cycle + 4;
  request_at(owner, 1, start);
  wait_grant(owner, 1, GNT_OK, 100, "owner");
  step(8);

  start = cycle + 4;
  request_at(first, 1, start);
  request_at(first, 1, start + 1);
  request_at(second, 2, start + 2);
  request_at(second, 3, start + 3);
  release_at(second, 2, start + 13);
  request_at(second, 3, start + 14);
  wait_cycle(start + 60);
  check_request_cycle(first, 1, 0, start, "order");
  check_request_cycle(first, 1, 1, start + 1, "order");
  check_request_cycle(second, 2, 0, start + 2, "order");
  check_request_cycle(second, 3, 0, start + 3, "order");
  check_request_cycle(second, 3, 1, start + 14, "order");

  error_grant = grant_seen(second, 3, GNT_ERR_REQUEST);
  late_grant = grant_seen(second, 3, GNT_OK);
  measure("sem_err_grant_order_error_grant", $sformatf("%0d", error_grant < 0 ? -1 : error_grant - start));
  measure("sem_err_grant_order_later_ok", $sformatf("%0d", late_grant < 0 ? -1 : late_grant - start));
  if (late_grant < 0)
    adc_tb_report::error($sformatf("no GNT_OK of semaphore 3 to %s, requested in cycle %0d", second.name(), start + 14));
  if (error_grant < 0 || (late_grant >= 0 && error_grant > late_grant))
    adc_tb_report::error($sformatf("GNT_ERR_REQUEST of %s for its request of cycle %0d not shown before its GNT_OK of cycle %0d (%s)",
                                   second.name(), start + 3, late_grant, error_grant < 0 ? "not shown" : $sformatf("shown in cycle %0d", error_grant)));

  // The owner lets go, so A is granted and its own error grant follows
  release_at(owner, 1, cycle + 2);
  wait_grant(first, 1, GNT_OK, 200, "order");
  wait_grant(first, 1, GNT_ERR_REQUEST, 200, "order");
  wait_grant(second, 3, GNT_ERR_REQUEST, 200, "order");
  step(20);
  sems = '{1};
  expected = '{GNT_OK};
  expect_grants(owner, sems, expected, "order");
  sems = '{1, 1};
  expected = '{GNT_OK, GNT_ERR_REQUEST};
  expect_grants(first, sems, expected, "order");
  // The interface lets the error grant for semaphore 3 leave before or after the grant of the
  // request for 2 that was still pending, but never after the later GNT_OK for 3
  sems = '{2, 3, 3};
  expected = '{GNT_OK, GNT_ERR_REQUEST, GNT_OK};
  if (error_grant >= 0 && error_grant < grant_seen(second, 2, GNT_OK)) begin
    sems = '{3, 2, 3};
    expected = '{GNT_ERR_REQUEST, GNT_OK, GNT_OK};
  end
  expect_grants(second, sems, expected, "order");
  foreach (threads[i]) finish_after(threads[i], 0, plain_completion(threads[i], OP_ENQUEUE, i));
  finish_traffic();
endtask

// Several threads each queue behind the owner of semaphore 1 and then ask again. The owner then
// asks for semaphore 2 before it lets 1 go, with the watchdog off, so only the unit's own
// progress can answer it.
task automatic test_sem_err_grant_progress(int unsigned waiters);
  adc_packet threads[$];
  adc_packet owner;
  cycle_t start;
  cycle_t asked;
  cycle_t taken;
  cycle_t granted;
  sem_t sems[$];
  gnt_status_e expected[$];
  directed_mode();
  cfg.wdog_limit = 0;
  bring_up();
  start_port_trace();
  spread(bound_domain(80), waiters + 1, threads);
  owner = threads[0];

  start = cycle + 4;
  request_at(owner, 1, start);
  wait_grant(owner, 1, GNT_OK, 100, "progress");
  step(8);

  start = cycle + 4;
  for (int i = 1; i <= waiters; i++) begin
    request_at(threads[i], 1, start + 2 * (i - 1));
    request_at(threads[i], 1, start + 2 * (i - 1) + 1);
  end
  step(2);
  asked = cycle + 2;
  env.cluster.raw_request(owner.thread, owner.seq, 2, SEM_UNORDERED);
  while (grant_seen(owner, 2, GNT_OK) < 0 && cycle < asked + SEM_PROGRESS_LIMIT) step();
  taken = request_seen(owner, 2);
  granted = grant_seen(owner, 2, GNT_OK);
  measure("sem_err_grant_progress_taken", $sformatf("%0d", taken < 0 ? -1 : taken - asked));
  measure("sem_err_grant_progress_granted", $sformatf("%0d", granted < 0 ? -1 : granted - asked));
  if (granted < 0) begin
    finish_test($sformatf("request of %s for semaphore 2, presented from cycle %0d, %s and not granted within %0d cycles",
                          owner.name(), asked, taken < 0 ? "not taken" : $sformatf("taken in cycle %0d", taken), SEM_PROGRESS_LIMIT));
    return;
  end
  for (int i = 1; i <= waiters; i++) begin
    check_request_cycle(threads[i], 1, 0, start + 2 * (i - 1), "progress");
    check_request_cycle(threads[i], 1, 1, start + 2 * (i - 1) + 1, "progress");
  end

  // Each waiter in turn takes semaphore 1 as the one before it completes
  finish_after(owner, 0, plain_completion(owner, OP_ENQUEUE, 0));
  for (int i = 1; i <= waiters; i++) begin
    wait_grant(threads[i], 1, GNT_OK, SEM_PROGRESS_LIMIT, "progress");
    wait_grant(threads[i], 1, GNT_ERR_REQUEST, SEM_PROGRESS_LIMIT, "progress");
    finish_after(threads[i], 0, plain_completion(threads[i], OP_ENQUEUE, i));
  end
  step(20);
  sems = '{1, 2};
  expected = '{GNT_OK, GNT_OK};
  expect_grants(owner, sems, expected, "progress");
  sems = '{1, 1};
  expected = '{GNT_OK, GNT_ERR_REQUEST};
  for (int i = 1; i <= waiters; i++) expect_grants(threads[i], sems, expected, "progress");
  finish_traffic();
endtask

// Expired head E of domain 130 with finished successor S, while X of domain 131, younger than
// S, completes with a re-tag into 130 from three cycles before the expiry to four after it,
// and other packets complete two per cycle from then on. E runs on thread 0 and X on the last thread, so E
// takes the first expiry slot of the lowered limit and X, the last candidate, completes first.
localparam int unsigned EXPIRY_OTHERS = (NUM_THREADS - 3 < 64) ? NUM_THREADS - 3 : 64;

task automatic expiry_successor_round(int offset, ref int unsigned worst);
  thread_mask_t mask;
  adc_packet head;
  adc_packet successor;
  adc_packet mover;
  adc_packet others[$];
  adc_packet by_port[2][$];
  adc_apb_txn txn;
  int unsigned id;
  int gap;
  cycle_t expiry;
  cycle_t start;
  string label;
  label = $sformatf("X completing at x%s%0d", offset < 0 ? "" : "+", offset);
  set_limit(0);
  step(8);

  mask = '0;
  mask[0] = 1'b1;
  write_enables(mask);
  id = env.source.push(CLASS_DATA, 130);
  wait_dispatch(id, head);
  mask = '1;
  mask[0] = 1'b0;
  mask[NUM_THREADS-1] = 1'b0;
  write_enables(mask);
  id = env.source.push(CLASS_DATA, 130);
  wait_dispatch(id, successor);
  mask = '0;
  mask[NUM_THREADS-1] = 1'b1;
  write_enables(mask);
  id = env.source.push(CLASS_DATA, 131);
  wait_dispatch(id, mover);
  mask = '1;
  mask[0] = 1'b0;
  mask[NUM_THREADS-1] = 1'b0;
  write_enables(mask);
  spread(140, EXPIRY_OTHERS, others);
  if (head.thread != 0 || mover.thread != NUM_THREADS - 1)
    adc_tb_report::error($sformatf("%s: E on thread %0d and X on thread %0d, planned 0 and %0d", label, head.thread, mover.thread, NUM_THREADS - 1));

  finish_after(successor, 0, plain_completion(successor, OP_ENQUEUE, 1));
  while (successor.state != PKT_DONE) step();
  step(4);
  while (!env.apb.idle()) step();

  // The limit written in the access phase of cycle t + 2 is used from t + 6, when every thread
  // is due and thread 0 goes first
  start = cycle;
  expiry = start + 6;
  finish_at(mover, expiry + offset, retag_to(mover, 130));
  foreach (others[i]) by_port[others[i].thread[THREAD_W-1]].push_back(others[i]);
  for (int p = 0; p < 2; p++)
    foreach (by_port[p][i]) finish_at(by_port[p][i], expiry + offset + i, plain_completion(by_port[p][i], OP_ENQUEUE, i % cfg.num_queues()));
  txn = env.apb.post_now(1, REG_WDOG_LIMIT, 4, cycle);

  wait_released(successor, 2000);
  wait_released(head, 2000);
  wait_released(mover, 2000);
  wait_all_released(others, 2000);
  foreach (others[i]) while (others[i].timed_out && !others[i].late_seen) step();
  if (txn.done_cycle != start + 2)
    adc_tb_report::error($sformatf("%s: WDOG_LIMIT written in cycle %0d, planned %0d", label, txn.done_cycle, start + 2));
  if (!head.timed_out || head.expiry_cycle != expiry)
    adc_tb_report::error($sformatf("%s: %s expired in cycle %0d, planned %0d", label, head.name(), head.expiry_cycle, expiry));
  if (mover.timed_out || !mover.cmp_seen || mover.cmp_cycle != expiry + offset)
    adc_tb_report::error($sformatf("%s: %s completed in cycle %0d, planned %0d", label, mover.name(), mover.cmp_cycle, expiry + offset));

  gap = int'(successor.first_record_cycle - expiry);
  if (gap > int'(worst)) worst = gap;
  measure($sformatf("expiry_successor_offset%0d_cycles", offset), $sformatf("%0d", gap));
  if (gap > 16)
    adc_tb_report::error($sformatf("%s: successor %s left %0d cycles after %s expired, above 16", label, successor.name(), gap, head.name()));
  if (successor.first_record_cycle < head.first_record_cycle)
    adc_tb_report::error($sformatf("%s: successor %s left ahead of the drop of %s", label, successor.name(), head.name()));
  if (mover.first_record_cycle < successor.first_record_cycle)
    adc_tb_report::error($sformatf("%s: younger re-tag %s left ahead of %s in domain 130", label, mover.name(), successor.name()));

  // The hung head's core answers late, so its thread returns to the pool
  unhang(head, plain_completion(head, OP_ENQUEUE, 2));
  while (!head.late_seen) step();
  step(16);
  write_enables('1);
endtask

task automatic test_expiry_successor_retag();
  int unsigned worst;
  directed_mode();
  cfg.wdog_limit = 0;
  cfg.auto_quar_release = 0;
  bring_up();
  worst = 0;
  for (int offset = -3; offset <= 4; offset++) expiry_successor_round(offset, worst);
  measure("expiry_successor_max", $sformatf("%0d", worst));
  finish_traffic();
endtask

// Head H and successor S of one domain with nothing else in flight. S completes first with a
// re-tag to an empty domain (variant 0) or to its own (variant 1), then H completes in c. S is
// the second packet freed by that completion, so it must leave by c + 5.
task automatic test_retag_successor_latency();
  int unsigned gaps[6] = '{1, 2, 3, 5, 9, 20};
  int unsigned worst;
  directed_mode();
  bring_up();
  worst = 0;
  for (int variant = 0; variant < 2; variant++)
    foreach (gaps[g]) begin
      adc_packet pair[$];
      int unsigned domain;
      int unsigned target;
      cycle_t start;
      domain = 20 + variant * 8 + g;
      target = (variant == 0) ? 200 + variant * 8 + g : domain;
      fill_domain(domain, 2, pair);
      start = cycle + 4;
      finish_at(pair[1], start, retag_to(pair[1], target));
      finish_at(pair[0], start + gaps[g], plain_completion(pair[0], OP_ENQUEUE, 3));
      wait_all_released(pair, 2000);
      step(8);
      measure($sformatf("retag_successor_variant%0d_gap%0d_cycles", variant, gaps[g]),
              $sformatf("%0d %0d", pair[0].first_record_cycle - pair[0].cmp_cycle, pair[1].first_record_cycle - pair[0].cmp_cycle));
      if (pair[1].first_record_cycle <= pair[0].first_record_cycle)
        adc_tb_report::error($sformatf("re-tagged %s left ahead of its head %s", pair[1].name(), pair[0].name()));
      worst = note_latency(pair, worst);
    end
  measure("retag_successor_latency_max", $sformatf("%0d", worst));
  finish_traffic();
endtask

// G and X in domain H, then P and Z in domain D. G keeps running. X completes with a re-tag
// to the empty domain T and waits behind G. P, the head of D, then completes with a re-tag to
// T, and Z after it with none. P's move out of D must not wait for T, so Z leaves within the
// release bound of its completion, and T later takes X and then P.
task automatic test_retag_parked_hold();
  int unsigned spacing[3][2] = '{'{10, 3}, '{10, 1}, '{12, 6}};
  int unsigned worst;
  directed_mode();
  cfg.wdog_limit = 0;
  bring_up();
  worst = 0;
  foreach (spacing[r]) begin
    adc_packet holder;
    adc_packet mover;
    adc_packet parked;
    adc_packet follower;
    int unsigned ids[4];
    int unsigned old_domain;
    int unsigned domain;
    int unsigned target;
    cycle_t start;
    cycle_t deadline;
    int wait_cycles;
    old_domain = 50 + 4 * r;
    domain = 51 + 4 * r;
    target = 52 + 4 * r;
    ids[0] = env.source.push(CLASS_DATA, old_domain);
    ids[1] = env.source.push(CLASS_DATA, old_domain);
    ids[2] = env.source.push(CLASS_DATA, domain);
    ids[3] = env.source.push(CLASS_DATA, domain);
    wait_dispatch(ids[0], holder);
    wait_dispatch(ids[1], mover);
    wait_dispatch(ids[2], parked);
    wait_dispatch(ids[3], follower);

    start = cycle + 4;
    finish_at(mover, start, retag_to(mover, target));
    finish_at(parked, start + spacing[r][0], retag_to(parked, target));
    finish_at(follower, start + spacing[r][0] + spacing[r][1], plain_completion(follower, OP_ENQUEUE, 2));
    deadline = start + spacing[r][0] + spacing[r][1] + HEAD_BOUND + HEAD_PORT_SLACK;
    finish_at(holder, deadline + 200, plain_completion(holder, OP_ENQUEUE, 3));
    while (!follower.finished && cycle <= deadline) step();
    if (!follower.finished) begin
      adc_tb_report::error($sformatf("round %0d: %s, completed in cycle %0d, still held in cycle %0d behind %s in domain %0d",
                                     r, follower.name(), follower.cmp_cycle, cycle, parked.name(), domain));
    end

    wait_released(holder, 2000);
    wait_released(mover, 2000);
    wait_released(parked, 2000);
    wait_released(follower, 2000);
    wait_cycles = int'(follower.first_record_cycle - follower.cmp_cycle);
    if (wait_cycles > int'(worst)) worst = wait_cycles;
    measure($sformatf("retag_parked_round%0d_follower_wait", r), $sformatf("%0d", wait_cycles));
    if (wait_cycles > int'(HEAD_BOUND + HEAD_PORT_SLACK))
      adc_tb_report::error($sformatf("round %0d: %s left %0d cycles after its completion, above %0d", r, follower.name(), wait_cycles,
                                     HEAD_BOUND + HEAD_PORT_SLACK));
    if (follower.first_record_cycle >= holder.first_record_cycle)
      adc_tb_report::error($sformatf("round %0d: %s of domain %0d waited for %s of domain %0d", r, follower.name(), domain,
                                     holder.name(), old_domain));
    if (mover.first_record_cycle <= holder.first_record_cycle)
      adc_tb_report::error($sformatf("round %0d: %s left ahead of the head %s of its old domain", r, mover.name(), holder.name()));
    if (parked.first_record_cycle <= mover.first_record_cycle)
      adc_tb_report::error($sformatf("round %0d: %s left domain %0d ahead of the older re-tag %s", r, parked.name(), target, mover.name()));
  end
  measure("retag_parked_follower_wait_max", $sformatf("%0d", worst));
  finish_traffic();
endtask

// Threads 0, 5 and the last expire and stay quarantined. QUAR_RELEASE is then written with
// thread numbers the build does not have, whose low bits name each of them, and must change
// nothing. A descriptor that only those threads may take must wait.
task automatic test_quar_release_range();
  thread_mask_t mask;
  int unsigned quarantined[3];
  int unsigned values[3];
  adc_packet hung[3];
  adc_packet probe;
  logic [APB_DATA_W-1:0] expected;
  int unsigned probe_id;
  if (NUM_THREADS > 255) begin
    finish_test("every value of QUAR_RELEASE.THREAD names a thread of this build");
    return;
  end
  directed_mode();
  cfg.auto_quar_release = 0;
  cfg.wdog_limit = 200;
  bring_up();

  quarantined = '{0, 5, NUM_THREADS - 1};
  values = '{NUM_THREADS, NUM_THREADS + 5, 255};
  mask = '0;
  foreach (quarantined[i]) mask[quarantined[i]] = 1'b1;
  write_enables(mask);
  foreach (hung[i]) begin
    int unsigned id;
    id = env.source.push(CLASS_DATA, 60 + i);
    hang_plan(id);
    wait_dispatch(id, hung[i]);
  end
  foreach (hung[i]) wait_released(hung[i], 1000);
  foreach (hung[i])
    if (!hung[i].timed_out || hung[i].thread != quarantined[i])
      adc_tb_report::error($sformatf("%s was planned to expire on thread %0d", hung[i].name(), quarantined[i]));
  step(8);
  expected = '0;
  foreach (quarantined[i]) expected[quarantined[i] % 32] = 1'b1;
  reg_expect(REG_QUAR_STATUS, expected, "QUAR_STATUS0 before the writes");

  foreach (values[i]) begin
    reg_write(REG_QUAR_RELEASE, values[i]);
    step(4);
    reg_expect(REG_QUAR_STATUS, expected, $sformatf("QUAR_STATUS0 after QUAR_RELEASE.THREAD = %0d", values[i]));
    reg_expect(REG_QUAR_COUNT, 3, $sformatf("QUAR_COUNT after QUAR_RELEASE.THREAD = %0d", values[i]));
  end

  probe_id = env.source.push(CLASS_DATA, 63);
  quick_plan(probe_id, 2);
  step(200);
  if (env.model.by_id.exists(probe_id) && env.model.by_id[probe_id].dispatched)
    adc_tb_report::error($sformatf("%s dispatched while every enabled thread is quarantined", env.model.by_id[probe_id].name()));

  // Release in range: by register for thread 0 and the last, by a late completion for thread 5
  reg_write(REG_QUAR_RELEASE, quarantined[0]);
  env.cluster.ctx[quarantined[0]].busy = 0;
  wait_dispatch(probe_id, probe, 500);
  if (probe.thread != quarantined[0]) adc_tb_report::error($sformatf("%s dispatched on thread %0d, expected %0d", probe.name(), probe.thread, quarantined[0]));
  wait_released(probe);
  unhang(hung[1], plain_completion(hung[1], OP_ENQUEUE, 1));
  reg_write(REG_QUAR_RELEASE, quarantined[2]);
  env.cluster.ctx[quarantined[2]].busy = 0;
  step(16);
  reg_expect(REG_QUAR_STATUS, 0, "QUAR_STATUS0 after the releases");
  write_enables('1);
  finish_traffic();
endtask

task automatic run_ports_test(output bit found);
  found = 1;
  case (test_name)
    "sem_err_grant_order": test_sem_err_grant_order();
    "sem_err_grant_progress": test_sem_err_grant_progress(3);
    "sem_err_grant_progress_many": test_sem_err_grant_progress(8);
    "expiry_successor_retag": test_expiry_successor_retag();
    "retag_successor_latency": test_retag_successor_latency();
    "retag_parked_hold": test_retag_parked_hold();
    "quar_release_range": test_quar_release_range();
    default: found = 0;
  endcase
endtask
