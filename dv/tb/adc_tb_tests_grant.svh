// Grants around a thread end, and an expired head whose paired successor fails parity

// Windows in which these tests hold the grant port's ready low
cycle_t grant_low_from[$];
cycle_t grant_low_to[$];
bit     grant_watching;

// End offsets reached by the sweep, by end kind and port variant
bit     grant_offset_seen[2][3][int];

// Ready is low in every cycle from `from` up to but not including `to`
function automatic void grant_low(cycle_t from, cycle_t to);
  grant_low_from.push_back(from);
  grant_low_to.push_back(to);
endfunction

// Runs after the environment has sampled the cycle and sets ready for the next one
task automatic grant_watch();
  forever begin
    @(tick);
    for (int i = grant_low_from.size() - 1; i >= 0; i--)
      if (grant_low_to[i] <= cycle + 1) begin
        grant_low_from.delete(i);
        grant_low_to.delete(i);
      end
    foreach (grant_low_from[i])
      if (cycle + 1 >= grant_low_from[i] && cycle + 1 < grant_low_to[i]) env.cluster.gnt_ready = 1'b0;
  end
endtask

task automatic start_grant_watch();
  if (grant_watching) return;
  grant_watching = 1;
  fork
    semx_watch();
    grant_watch();
  join_none
endtask

task automatic wait_cycle(cycle_t at);
  while (cycle < at) step();
endtask

// Request of a packet whose handshake falls in cycle `at` on an idle channel
task automatic request_at(adc_packet packet, sem_t sem, cycle_t at);
  wait_cycle(at - 2);
  env.cluster.raw_request(packet.thread, packet.seq, sem, SEM_UNORDERED);
endtask

// One request against the end of its own thread. The end is the completion handshake (kind
// 0) or the expiry (kind 1) in cycle e, the request handshake is planned for e - offset.
// Variant 0 leaves the grant port ready, variant 1 holds ready low over the grant, and
// variant 2 holds the grant behind a stalled grant of another thread.
task automatic grant_end_round(int unsigned kind, int unsigned variant, int offset, int unsigned limit, int unsigned round);
  adc_packet packet;
  adc_packet blocker;
  sem_t sem;
  sem_t blocker_sem;
  cycle_t ended;
  cycle_t request;
  cycle_t taken;
  string label;
  sem = semx_sem(2 * round);
  blocker_sem = semx_sem(2 * round + 1);
  label = $sformatf("%s at offset %0d, variant %0d", kind ? "expiry" : "completion", offset, variant);
  semx_mark();
  if (variant == 2 && !kind) semx_single(blocker);
  semx_single(packet);

  ended = kind ? packet.dispatch_cycle + effective_limit(limit) : cycle + 24;
  request = ended - offset;
  if (request < cycle + 14) begin
    finish_test($sformatf("%s: set-up took until cycle %0d, past the planned request in %0d", label, cycle, request));
    return;
  end
  if (!kind) finish_at(packet, ended, plain_completion(packet, OP_ENQUEUE, 1));

  if (variant == 2) begin
    if (kind) begin
      wait_cycle(request - 40);
      semx_single(blocker);
    end
    grant_low(request - 8, request + 14);
    request_at(blocker, blocker_sem, request - 8);
    finish_after(blocker, 60, plain_completion(blocker, OP_ENQUEUE, 1));
  end else if (variant == 1) begin
    grant_low(request + 3, request + 16);
  end
  request_at(packet, sem, request);
  semx_wait_request(packet, sem, taken, 40);

  if (kind) begin
    while (!packet.timed_out) begin
      if (cycle > ended + 20) begin
        finish_test($sformatf("%s: %s did not expire", label, packet.name()));
        return;
      end
      step();
    end
    unhang(packet, plain_completion(packet, OP_ENQUEUE, 1));
  end
  wait_released(packet, 2000);
  if (variant == 2) wait_released(blocker, 2000);
  wait_cycle(ended + env.semchk.node_settle + 8);

  // The offset comes from the cycles the ports showed, not from the plan
  ended = kind ? packet.expiry_cycle : packet.cmp_cycle;
  if (taken >= 0 && ended >= 0) grant_offset_seen[kind][variant][int'(ended - taken)] = 1;
  if (ended - taken >= -1 && !env.semchk.exact_packets.exists(packet.id))
    adc_tb_report::error($sformatf("%s: the request of %s in cycle %0d was not predicted exactly", label, packet.name(), taken));
  if (ended - taken <= -2 && semx_grant_index(packet, sem) < 0)
    adc_tb_report::error($sformatf("%s: no GNT_ERR_THREAD for the request after the end", label));
endtask

// Every offset of the end against a request, from the request after the end to a grant
// shown before it, for completions and expiries, on a free and a held grant port
task automatic test_grant_end_sweep();
  int unsigned limit;
  int unsigned round;
  directed_mode();
  cfg.auto_quar_release = 0;
  limit = 200;
  cfg.wdog_limit = limit;
  bring_up();
  start_grant_watch();
  round = 0;
  for (int kind = 0; kind < 2; kind++)
    for (int variant = 0; variant < 3; variant++)
      for (int offset = -3; offset <= 6; offset++) begin
        grant_end_round(kind, variant, offset, limit, round);
        round++;
      end
  for (int kind = 0; kind < 2; kind++)
    for (int variant = 0; variant < 3; variant++)
      for (int offset = -3; offset <= 6; offset++)
        if (!grant_offset_seen[kind][variant].exists(offset))
          adc_tb_report::error($sformatf("%s variant %0d: offset %0d not reached", kind ? "expiry" : "completion", variant, offset));
  measure("grant_end_exact_requests", $sformatf("%0d", env.semchk.exact_checked));
  finish_traffic();
endtask

// The ended thread is dispatched again at once while a grant of its old packet is still on
// the port or its old request still sits in a queue. Each new packet takes and releases a
// semaphore and stays running as the old packet of the next round. Kinds: 0 old grant made in the end
// cycle and held on the port while the new packet asks for the same semaphore, 1 the same
// with another semaphore, 2 old request queued behind a holder when the thread ends, 3 old
// request dropped at the perform stage.
task automatic test_grant_end_reuse();
  adc_packet old;
  adc_packet holder;
  sem_t held;
  int index;
  directed_mode();
  bring_up();
  start_grant_watch();

  semx_single(old);
  semx_single(holder);
  held = semx_sem(1);
  env.cluster.raw_request(holder.thread, holder.seq, held, SEM_UNORDERED);
  semx_wait_grant(holder, held, index);

  // The holder stays busy, so every new descriptor waits for the old packet's thread
  for (int w = 0; w < THREAD_WORDS; w++) begin
    logic [31:0] mask;
    mask = '0;
    if (old.thread / 32 == w) mask[old.thread % 32] = 1'b1;
    if (holder.thread / 32 == w) mask[holder.thread % 32] = 1'b1;
    reg_write(REG_THREAD_EN + 4 * w, mask);
  end
  step(env.semchk.node_settle);

  for (int round = 0; round < 8; round++) begin
    adc_packet fresh;
    action_t steps[$];
    sem_t sem;
    sem_t fresh_sem;
    cycle_t request;
    cycle_t ended;
    cycle_t taken;
    int old_index;
    int fresh_index;
    int unsigned id;
    int unsigned kind;
    string label;
    kind = round % 4;
    sem = (kind == 2) ? held : semx_sem(2 + round % 3);
    fresh_sem = (kind == 1) ? semx_sem(5 + round % 3) : sem;
    label = $sformatf("reuse round %0d (kind %0d)", round, kind);
    semx_mark();

    request = cycle + 8;
    ended = request + ((kind == 2) ? 12 : (kind == 3) ? 1 : 2);
    finish_at(old, ended, plain_completion(old, OP_ENQUEUE, 1));
    if (kind < 2) grant_low(request + 3, ended + 60);

    id = env.source.push(CLASS_DATA, (1700 + round) % NUM_DOMAINS);
    steps.push_back(env.cluster.sem_action(ACT_REQUEST, fresh_sem, SEM_UNORDERED));
    steps.push_back(env.cluster.wait_action(4));
    steps.push_back(env.cluster.sem_action(ACT_RELEASE, fresh_sem, SEM_UNORDERED));
    env.cluster.plan(id, steps);

    request_at(old, sem, request);
    semx_wait_request(old, sem, taken, 40);
    wait_dispatch(id, fresh, 400);
    if (fresh == null) return;
    if (fresh.thread != old.thread) adc_tb_report::error($sformatf("%s: %s did not reuse thread %0d", label, fresh.name(), old.thread));

    // The holder lets the queue move once the old node could have gone
    if (kind == 2) begin
      step(40);
      env.cluster.raw_release(holder.thread, holder.seq, held, SEM_RELEASE);
    end
    semx_wait_grant(fresh, fresh_sem, fresh_index, 600);
    old_index = semx_grant_index(old, sem);
    if (kind == 0 || kind == 1) begin
      if (old_index < 0) adc_tb_report::error($sformatf("%s: the grant made in the end cycle of %s was not delivered", label, old.name()));
      else if (fresh_index >= 0) begin
        if (semx_grants[old_index].gnt.status != GNT_OK || semx_grants[old_index].gnt.seq != old.seq)
          adc_tb_report::error($sformatf("%s: old grant %s seq %0d, expected GNT_OK with seq %0d", label,
                                         semx_grants[old_index].gnt.status.name(), semx_grants[old_index].gnt.seq, old.seq));
        if (old_index > fresh_index) adc_tb_report::error($sformatf("%s: the new packet's grant left before the old one", label));
        if (semx_grants[old_index].taken <= fresh.dispatch_cycle)
          adc_tb_report::error($sformatf("%s: the old grant was taken before the thread was dispatched again", label));
      end
    end else if (old_index >= 0) begin
      adc_tb_report::error($sformatf("%s: %s was granted after its end", label, old.name()));
    end
    if (fresh_index >= 0 && (semx_grants[fresh_index].gnt.status != GNT_OK || semx_grants[fresh_index].gnt.seq != fresh.seq))
      adc_tb_report::error($sformatf("%s: grant %s seq %0d to %s, expected GNT_OK", label,
                                     semx_grants[fresh_index].gnt.status.name(), semx_grants[fresh_index].gnt.seq, fresh.name()));
    semx_wait_release(fresh, fresh_sem, taken, 600);
    wait_released(old, 2000);

    // The holder takes its semaphore back for the next round
    if (kind == 2) begin
      semx_mark();
      env.cluster.raw_request(holder.thread, holder.seq, held, SEM_UNORDERED);
      semx_wait_grant(holder, held, index);
    end
    old = fresh;
    step(env.semchk.node_settle + 8);
  end

  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, 32'hFFFF_FFFF);
  finish_after(holder, 0, plain_completion(holder, OP_ENQUEUE, 1));
  finish_after(old, 0, plain_completion(old, OP_ENQUEUE, 1));
  finish_traffic();
endtask

// An expired head whose successor is finished but has a broken record. The pair does not
// form: the head leaves alone as a timeout drop with its descriptor, and the flush starts
// at the successor, which is logged as the thread of both flush entries.
task automatic test_pair_record_parity();
  int unsigned limit;
  directed_mode();
  cfg.auto_quar_release = 0;
  limit = 300;
  cfg.wdog_limit = limit;
  bring_up();
  start_release_watch();
  for (int round = 0; round < 8; round++) begin
    adc_packet head;
    adc_packet next;
    adc_packet third;
    adc_packet tail;
    int unsigned ids[4];
    int unsigned domain;
    string label;
    domain = rel_domain(1800 + round);
    label = $sformatf("pair round %0d", round);

    ids[0] = env.source.push(CLASS_DATA, domain);
    hang_plan(ids[0]);
    wait_dispatch(ids[0], head);
    step(100);
    for (int i = 1; i < 4; i++) ids[i] = env.source.push(CLASS_DATA, domain);
    if (round % 2) hang_plan(ids[3]);
    wait_dispatch(ids[1], next);
    wait_dispatch(ids[2], third);
    wait_dispatch(ids[3], tail);
    finish_after(next, $urandom_range(10, 0), any_outcome(next, round % 4 >= 2));
    finish_after(third, $urandom_range(10, 0), any_outcome(third, 1));
    if (!(round % 2)) finish_after(tail, $urandom_range(10, 0), any_outcome(tail, 0));
    while (next.state != PKT_DONE || third.state != PKT_DONE || (!(round % 2) && tail.state != PKT_DONE)) step();
    step(4);

    if (!flip_record_entry(next.thread)) begin
      finish_test("parity injection path not given");
      return;
    end
    env.model.flush_domain[domain] = 1;
    env.model.flush_from[domain] = next.order;
    env.model.log_exact(ERR_PARITY_RECORD, next.thread, domain);
    env.model.log_exact(ERR_FLUSH, next.thread, domain);

    wait_released(head, 2000);
    wait_released(next, 2000);
    wait_released(third, 2000);
    wait_released(tail, 2000);
    unhang(head, plain_completion(head, OP_ENQUEUE, 1));
    if (round % 2) unhang(tail, plain_completion(tail, OP_ENQUEUE, 1));
    step(2);

    if (!head.timed_out || head.flushed || head.records_seen != 1 || rel_first_record[head.id].status != REC_DROP_TIMEOUT)
      adc_tb_report::error($sformatf("%s: %s left as %s, expected one timeout drop", label, head.name(), rel_first_record[head.id].status.name()));
    measure($sformatf("pair_round%0d_expiry_to_head_beat", round), $sformatf("%0d", head.first_record_cycle - head.expiry_cycle));
    expect_flush_drop(next, 0, label);
    expect_flush_drop(third, 1, label);
    expect_flush_drop(tail, !(round % 2), label);
    begin
      adc_packet order[$];
      order = '{head, next, third, tail};
      expect_list_order(order, label);
    end
    step(40);
  end
  finish_traffic();
endtask

task automatic run_grant_test(output bit found);
  found = 1;
  case (test_name)
    "grant_end_sweep": test_grant_end_sweep();
    "grant_end_reuse": test_grant_end_reuse();
    "pair_record_parity": test_pair_record_parity();
    default: found = 0;
  endcase
endtask
