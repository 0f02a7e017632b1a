// Error, watchdog, semaphore, re-tag and reset tests

function automatic void hang_plan(int unsigned id);
  action_t steps[$];
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.plan(id, steps);
endfunction

function automatic void quick_plan(int unsigned id, int unsigned wait_cycles);
  action_t steps[$];
  steps.push_back(env.cluster.wait_action(wait_cycles));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
endfunction

function automatic int unsigned effective_limit(int unsigned limit);
  return (limit < 3) ? 3 : limit;
endfunction

// Completion one cycle before, in and one cycle after the expiry cycle
task automatic test_expire_vs_completion();
  int unsigned limits[3] = '{200, 37, 2};
  directed_mode();
  cfg.auto_quar_release = 0;
  bring_up();
  foreach (limits[l]) begin
    set_limit(limits[l]);
    step(8);
    for (int round = 0; round < 2; round++)
      for (int offset = -1; offset <= 1; offset++) begin
        int unsigned domain;
        int unsigned head_id;
        int unsigned next_id;
        adc_packet head;
        adc_packet next;
        action_t steps[$];
        domain = 40 + l * 8 + round * 3 + (offset + 1);
        head_id = env.source.push(CLASS_DATA, domain);
        next_id = env.source.push(CLASS_DATA, domain);
        steps.push_back(env.cluster.complete_after(int'(effective_limit(limits[l])) + offset));
        env.cluster.plan(head_id, steps);
        quick_plan(next_id, 1);
        wait_dispatch(head_id, head);
        wait_dispatch(next_id, next);
        wait_released(next);
        if (head.handshake_cycle != head.dispatch_cycle + int'(effective_limit(limits[l])) + offset)
          adc_tb_report::error($sformatf("completion of %s came at %0d, planned %0d", head.name(), head.handshake_cycle,
                                         head.dispatch_cycle + int'(effective_limit(limits[l])) + offset));
        if (head.timed_out != (offset > 0))
          adc_tb_report::error($sformatf("limit %0d, completion at expiry %0d: %s %s", limits[l], offset, head.name(),
                                         head.timed_out ? "timed out" : "completed"));
      end
  end
  finish_traffic();
endtask

// Successors of an expired head leave within 16 cycles of the expiry
task automatic test_expiry_latency();
  int unsigned worst;
  int unsigned limit;
  directed_mode();
  limit = 300;
  cfg.wdog_limit = limit;
  bring_up();
  worst = 0;

  // Single expiries
  for (int i = 0; i < 6; i++) begin
    int unsigned head_id;
    int unsigned next_id;
    adc_packet head;
    adc_packet next;
    head_id = env.source.push(CLASS_DATA, 600 + i);
    next_id = env.source.push(CLASS_DATA, 600 + i);
    hang_plan(head_id);
    quick_plan(next_id, $urandom_range(20, 0));
    wait_dispatch(head_id, head);
    wait_dispatch(next_id, next);
    wait_released(next, limit + 500);
    worst = note_expiry(head, next, worst, "single");
  end

  // Expiry while a long chain drains in another domain
  for (int trial = 0; trial < 3; trial++) begin
    adc_packet chain[$];
    int unsigned head_id;
    int unsigned next_id;
    adc_packet head;
    adc_packet next;
    fill_domain(700 + trial, 120, chain);
    head_id = env.source.push(CLASS_DATA, 710 + trial);
    next_id = env.source.push(CLASS_DATA, 710 + trial);
    hang_plan(head_id);
    quick_plan(next_id, 2);
    wait_dispatch(head_id, head);
    wait_dispatch(next_id, next);
    for (int i = 1; i < chain.size(); i++) finish_after(chain[i], $urandom_range(30, 0), plain_completion(chain[i], OP_ENQUEUE, 1));
    finish_at(chain[0], head.dispatch_cycle + limit - 20 - trial * 30, plain_completion(chain[0], OP_ENQUEUE, 1));
    wait_released(next, limit + 800);
    foreach (chain[i]) wait_released(chain[i]);
    worst = note_expiry(head, next, worst, "during a chain");
  end

  // Back-to-back expiries
  begin
    int unsigned head_ids[8];
    int unsigned next_ids[8];
    adc_packet heads[8];
    adc_packet nexts[8];
    foreach (head_ids[i]) begin
      head_ids[i] = env.source.push(CLASS_DATA, 800 + i);
      hang_plan(head_ids[i]);
    end
    foreach (next_ids[i]) begin
      next_ids[i] = env.source.push(CLASS_DATA, 800 + i);
      quick_plan(next_ids[i], 1);
    end
    foreach (heads[i]) wait_dispatch(head_ids[i], heads[i]);
    foreach (nexts[i]) wait_dispatch(next_ids[i], nexts[i]);
    for (int i = 1; i < 8; i++)
      if (heads[i].dispatch_cycle != heads[i-1].dispatch_cycle + 1)
        adc_tb_report::note("heads of the back-to-back case were not dispatched in consecutive cycles");
    foreach (nexts[i]) wait_released(nexts[i], limit + 500);
    foreach (heads[i]) worst = note_expiry(heads[i], nexts[i], worst, "back to back");
  end
  measure("expiry_release_max", $sformatf("%0d", worst));
  if (worst > 16) adc_tb_report::error($sformatf("successor released %0d cycles after an expiry, above 16", worst));
  finish_traffic();
endtask

function automatic int unsigned note_expiry(adc_packet head, adc_packet next, int unsigned worst, string label);
  int gap;
  if (!head.timed_out) begin
    adc_tb_report::error($sformatf("%s did not time out (%s)", head.name(), label));
    return worst;
  end
  if (head.expiry_cycle != head.dispatch_cycle + effective_limit(cfg.wdog_limit))
    adc_tb_report::error($sformatf("%s expired in cycle %0d, expected %0d", head.name(), head.expiry_cycle,
                                   head.dispatch_cycle + effective_limit(cfg.wdog_limit)));
  gap = int'(next.first_record_cycle - head.expiry_cycle);
  if (gap > int'(worst)) worst = gap;
  if (gap > 16) adc_tb_report::error($sformatf("%s released %0d cycles after its head expired (%s)", next.name(), gap, label));
  return worst;
endfunction

// Random hangs, late completions and register releases
task automatic test_hang_random();
  cfg.packets = 3000;
  cfg.domain_hi = 63;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 63;
  cfg.copies_pct = 20;
  cfg.run_min = 1;
  cfg.run_max = 200;
  cfg.hang_pct = 10;
  cfg.hang_forever_pct = 40;
  cfg.late_delay_max = 300;
  cfg.wdog_limit = 1200;
  cfg.tready_pct = 85;
  cfg.sem_pct = 20;
  bring_up();
  finish_traffic();
endtask

// Duplicate, unknown, stale, late and wrong-port completions
task automatic test_bad_completions();
  logic [APB_DATA_W-1:0] data;
  adc_packet first;
  adc_packet second;
  adc_packet third;
  int unsigned id;
  completion_t cmp;
  cfg.packets = 2500;
  cfg.domain_hi = 63;
  cfg.run_min = 1;
  cfg.run_max = 60;
  cfg.duplicate_pct = 10;
  cfg.unknown_pct = 5;
  cfg.stale_pct = 15;
  cfg.wrong_port_pct = 5;
  cfg.malformed_pct = 5;
  cfg.hang_pct = 5;
  cfg.wdog_limit = 800;
  cfg.tready_pct = 90;
  bring_up();
  drain();

  // Reuse of one thread, with its old completions coming back
  cfg.auto_cluster = 0;
  cfg.auto_source = 0;
  cfg.duplicate_pct = 0;
  cfg.unknown_pct = 0;
  cfg.stale_pct = 0;
  cfg.wrong_port_pct = 0;
  cfg.auto_quar_release = 0;
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, (w == 0) ? 32'h0000_0020 : 32'h0);
  step(10);
  id = env.source.push(CLASS_DATA, 900);
  wait_dispatch(id, first);
  finish_after(first, 3, plain_completion(first, OP_ENQUEUE, 4));
  wait_released(first);
  id = env.source.push(CLASS_DATA, 900);
  wait_dispatch(id, second);
  if (second.thread != first.thread) adc_tb_report::error("thread enable did not force reuse of thread 5");
  env.cluster.send_completion(first.thread[THREAD_W-1], first.cmp, cycle + 2);
  cmp = plain_completion(second, OP_ENQUEUE, 9);
  env.cluster.send_completion(!second.thread[THREAD_W-1], cmp, cycle + 4);
  step(20);
  if (second.state != PKT_RUNNING) adc_tb_report::error("a stale or wrong-port completion ended a running thread");
  finish_after(second, 0, plain_completion(second, OP_DROP, 0));
  wait_released(second);

  // A hang, a register release, reuse, then the late completion
  set_limit(100);
  id = env.source.push(CLASS_DATA, 901);
  wait_dispatch(id, third);
  step(150);
  if (!third.timed_out) adc_tb_report::error($sformatf("%s did not time out", third.name()));
  wait_released(third);
  reg_write(REG_QUAR_RELEASE, third.thread);
  id = env.source.push(CLASS_DATA, 902);
  wait_dispatch(id, second);
  cmp = plain_completion(third, OP_ENQUEUE, 2);
  env.cluster.send_completion(third.thread[THREAD_W-1], cmp, cycle + 2);
  step(10);
  if (second.state != PKT_RUNNING) adc_tb_report::error("a late completion after reuse ended the new packet");
  finish_after(second, 0, plain_completion(second, OP_ENQUEUE, 3));
  wait_released(second);
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, 32'hFFFF_FFFF);
  finish_traffic();
  if (env.model.log_read == 0) adc_tb_report::error("error log was empty after bad completions");
endtask

// A late completion or register release while the drop waits behind backpressure
task automatic quarantine_held(int unsigned mode);
  adc_packet head;
  adc_packet next;
  adc_packet fillers[$];
  adc_packet after;
  int unsigned head_id;
  int unsigned next_id;
  int unsigned after_id;
  int unsigned limit;
  directed_mode();
  cfg.auto_quar_release = 0;
  limit = 400;
  cfg.wdog_limit = limit;
  bring_up();
  cfg.tready_pct = 0;

  head_id = env.source.push(CLASS_DATA, 50);
  next_id = env.source.push(CLASS_DATA, 50);
  hang_plan(head_id);
  quick_plan(next_id, 1);
  wait_dispatch(head_id, head);
  wait_dispatch(next_id, next);

  // Enough finished packets to fill the release queue while TREADY is low
  for (int i = 0; i < 160; i++) begin
    int unsigned id;
    id = env.source.push(CLASS_DATA, 1000 + i);
    quick_plan(id, 2);
  end
  while (env.model.dispatch_count[0] < 162) step();
  step(limit);
  if (!head.timed_out) adc_tb_report::error($sformatf("%s did not time out", head.name()));

  // Only the hung thread may take the next packet
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, (w == head.thread / 32) ? (32'h1 << (head.thread % 32)) : 32'h0);
  after_id = env.source.push(CLASS_DATA, 51);
  quick_plan(after_id, 1);
  step(20);
  if (mode != 0) reg_write(REG_QUAR_RELEASE, head.thread);
  if (mode != 1) begin
    step(mode == 2 ? 10 : 0);
    env.cluster.send_completion(head.thread[THREAD_W-1], plain_completion(head, OP_ENQUEUE, 1), cycle + 2);
  end
  step(300);
  measure("dispatched_during_backpressure", $sformatf("%0d", env.model.by_id.exists(after_id) && env.model.by_id[after_id].dispatched));
  cfg.tready_pct = 100;
  wait_dispatch(after_id, after, 5000);
  wait_released(after);
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, 32'hFFFF_FFFF);
  if (head.records_seen != 1 || !head.timed_out) adc_tb_report::error($sformatf("%s: expected exactly one timeout drop", head.name()));
  finish_traffic();
endtask

// Murphi C1: a request for a semaphore the thread already holds
task automatic test_murphi_c1();
  adc_packet owner_packet;
  adc_packet other;
  action_t steps[$];
  int unsigned id;
  directed_mode();
  bring_up();
  for (int round = 0; round < 2; round++) begin
    steps.delete();
    id = env.source.push(CLASS_DATA, 110 + round);
    steps.push_back(env.cluster.sem_action(ACT_REQUEST_NOWAIT, 40, (round != 0) ? SEM_ORDERED : SEM_UNORDERED));
    steps.push_back(env.cluster.sem_action(ACT_REQUEST_NOWAIT, 40, (round != 0) ? SEM_ORDERED : SEM_UNORDERED));
    steps.push_back(env.cluster.wait_action(60));
    steps.push_back(env.cluster.sem_action(ACT_RELEASE, 40, SEM_UNORDERED));
    steps.push_back(env.cluster.simple(ACT_COMPLETE));
    env.cluster.plan(id, steps);
    wait_dispatch(id, owner_packet);
    step(20);
    steps.delete();
    id = env.source.push(CLASS_DATA, 120 + round);
    steps.push_back(env.cluster.sem_action(ACT_REQUEST, 40, SEM_UNORDERED));
    steps.push_back(env.cluster.sem_action(ACT_RELEASE, 40, SEM_UNORDERED));
    steps.push_back(env.cluster.simple(ACT_COMPLETE));
    env.cluster.plan(id, steps);
    wait_dispatch(id, other);
    wait_released(other, 2000);
    wait_released(owner_packet, 2000);
  end
  finish_traffic();
  if (env.semchk.grants_error[GNT_ERR_REQUEST] != 2 || env.semchk.grants_ok != 4)
    adc_tb_report::error($sformatf("double requests gave %0d GNT_OK and %0d GNT_ERR_REQUEST grants, expected 4 and 2",
                                   env.semchk.grants_ok, env.semchk.grants_error[GNT_ERR_REQUEST]));
endtask

// Semaphores at random, ordered and unordered, with fast thread reuse
task automatic test_sem_ordered(bit reuse);
  cfg.packets = reuse ? 5000 : 4000;
  cfg.domain_hi = reuse ? 3 : 15;
  cfg.run_min = 1;
  cfg.run_max = reuse ? 12 : 60;
  cfg.sem_pct = 70;
  cfg.sem_ordered_pct = 60;
  cfg.sem_skip_pct = 50;
  cfg.sem_count = 8;
  cfg.sem_second_pct = 30;
  cfg.sem_keep_pct = 10;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = cfg.domain_hi;
  cfg.gnt_ready_pct = 70;
  cfg.sem_idle_pct = 20;
  cfg.hang_pct = 2;
  cfg.wdog_limit = 3000;
  bring_up();
  finish_traffic();
  measure("ordered_grants", $sformatf("%0d", env.semchk.ordered_grants));
  if (env.semchk.ordered_grants == 0) adc_tb_report::error("no ordered grant was seen");
endtask

// Several ordered semaphores in turn, then an ordered request after passing
task automatic test_sem_ordered_multi();
  adc_packet first;
  adc_packet second;
  action_t steps[$];
  int unsigned id;
  directed_mode();
  bring_up();
  id = env.source.push(CLASS_DATA, 60);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 1, SEM_ORDERED));
  steps.push_back(env.cluster.wait_action(3));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 1, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 2, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 2, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 3, SEM_UNORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 3, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_SKIP));
  steps.push_back(env.cluster.wait_action(10));
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 4, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 5, SEM_UNORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 5, SEM_UNORDERED));
  steps.push_back(env.cluster.wait_action(5));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  steps.delete();
  id = env.source.push(CLASS_DATA, 60);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 1, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 1, SEM_ORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, second);
  wait_released(second, 2000);
  finish_traffic();
  if (env.semchk.grants_error[GNT_ERR_REQUEST] != 1)
    adc_tb_report::error($sformatf("%0d GNT_ERR_REQUEST grants, expected one", env.semchk.grants_error[GNT_ERR_REQUEST]));
  if (env.semchk.ordered_grants != 3) adc_tb_report::error($sformatf("%0d ordered grants, expected 3", env.semchk.ordered_grants));
endtask

// A second pending request, and messages with a stale sequence number
task automatic test_sem_protocol();
  adc_packet holder;
  adc_packet waiter;
  adc_packet old;
  action_t steps[$];
  int unsigned id;
  logic [APB_DATA_W-1:0] stale_before;
  logic [APB_DATA_W-1:0] stale_after;
  directed_mode();
  bring_up();

  // The holder keeps semaphore 9 while the waiter asks twice
  id = env.source.push(CLASS_DATA, 70);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 9, SEM_UNORDERED));
  steps.push_back(env.cluster.wait_action(60));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 9, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, holder);
  step(10);
  steps.delete();
  id = env.source.push(CLASS_DATA, 71);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST_NOWAIT, 9, SEM_UNORDERED));
  steps.push_back(env.cluster.wait_action(8));
  steps.push_back(env.cluster.sem_action(ACT_REQUEST_NOWAIT, 10, SEM_UNORDERED));
  steps.push_back(env.cluster.wait_action(80));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 9, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, waiter);
  wait_released(waiter, 2000);
  wait_released(holder, 2000);
  if (env.semchk.grants_error[GNT_ERR_REQUEST] != 1)
    adc_tb_report::error($sformatf("second pending request: %0d GNT_ERR_REQUEST grants, expected one", env.semchk.grants_error[GNT_ERR_REQUEST]));

  // Old sequence numbers after the thread is reused
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_STALE, stale_before);
  old = waiter;
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, (w == old.thread / 32) ? (32'h1 << (old.thread % 32)) : 32'h0);
  steps.delete();
  id = env.source.push(CLASS_DATA, 72);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 11, SEM_ORDERED));
  steps.push_back(env.cluster.wait_action(200));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 11, SEM_ORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, waiter);
  if (waiter.thread != old.thread) adc_tb_report::error("thread enable did not force reuse");
  step(20);
  env.cluster.raw_request(old.thread, old.seq, 12, SEM_UNORDERED);
  env.cluster.raw_release(old.thread, old.seq, 11, SEM_RELEASE);
  env.cluster.raw_release(old.thread, old.seq, 0, SEM_SKIP);
  step(30);
  if (waiter.pass_cycle >= 0) adc_tb_report::error("a stale skip passed the new packet's turn");
  wait_released(waiter, 2000);
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, 32'hFFFF_FFFF);
  finish_traffic();
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_STALE, stale_after);
  if (stale_after - stale_before != 2)
    adc_tb_report::error($sformatf("ERR_SEM_STALE counted %0d stale release and skip messages, expected 2", stale_after - stale_before));
endtask

// Requests and releases from a thread that has already expired
task automatic test_sem_after_expiry();
  adc_packet hung;
  adc_packet other;
  action_t steps[$];
  int unsigned id;
  directed_mode();
  cfg.auto_quar_release = 0;
  cfg.wdog_limit = 150;
  bring_up();
  id = env.source.push(CLASS_DATA, 80);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 20, SEM_ORDERED));
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.plan(id, steps);
  wait_dispatch(id, hung);
  step(200);
  if (!hung.timed_out) adc_tb_report::error($sformatf("%s did not time out", hung.name()));
  env.cluster.raw_request(hung.thread, hung.seq, 21, SEM_UNORDERED);
  step(10);
  env.cluster.raw_request(hung.thread, hung.seq, 20, SEM_ORDERED);
  step(10);
  env.cluster.raw_release(hung.thread, hung.seq, 20, SEM_RELEASE);
  step(10);

  // Semaphore 20 must be free for another thread
  steps.delete();
  id = env.source.push(CLASS_DATA, 81);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 20, SEM_UNORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 20, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, other);
  wait_released(other, 1000);
  env.cluster.send_completion(hung.thread[THREAD_W-1], plain_completion(hung, OP_ENQUEUE, 1), cycle + 2);
  finish_traffic();
  if (env.semchk.grants_error[GNT_ERR_THREAD] != 2)
    adc_tb_report::error($sformatf("%0d GNT_ERR_THREAD grants after expiry, expected 2", env.semchk.grants_error[GNT_ERR_THREAD]));
endtask

// Expiry while holding an ordered semaphore, and while waiting for one
task automatic test_sem_timeout_holding();
  adc_packet holder;
  adc_packet younger;
  adc_packet stranger;
  adc_packet waiter;
  adc_packet blocker;
  adc_packet late;
  action_t steps[$];
  int unsigned id;
  directed_mode();
  cfg.auto_quar_release = 1;
  cfg.wdog_limit = 200;
  bring_up();

  // Holder takes 30 in order and hangs; a younger thread of its domain and a stranger wait
  id = env.source.push(CLASS_DATA, 90);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 30, SEM_ORDERED));
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.plan(id, steps);
  wait_dispatch(id, holder);
  step(20);
  steps.delete();
  id = env.source.push(CLASS_DATA, 90);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 30, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 30, SEM_ORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, younger);
  steps.delete();
  id = env.source.push(CLASS_DATA, 91);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 30, SEM_UNORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 30, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, stranger);
  wait_released(younger, 1000);
  wait_released(stranger, 1000);
  if (!holder.timed_out) adc_tb_report::error($sformatf("%s did not time out", holder.name()));

  // A waiter expires in the queue of 31, which a younger thread holds and never returns
  steps.delete();
  id = env.source.push(CLASS_DATA, 92);
  steps.push_back(env.cluster.wait_action(40));
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 31, SEM_ORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, waiter);
  steps.delete();
  id = env.source.push(CLASS_DATA, 93);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 31, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.plan(id, steps);
  wait_dispatch(id, blocker);
  step(450);
  if (!waiter.timed_out || !blocker.timed_out) adc_tb_report::error("the waiter or the blocker did not time out");
  steps.delete();
  id = env.source.push(CLASS_DATA, 94);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, 31, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, 31, SEM_ORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, late);
  wait_released(late, 1000);
  finish_traffic();
endtask

// A whole flow moves from A to B while B takes its own dispatches
task automatic test_retag_flow_busy();
  int unsigned pushed;
  cfg.auto_source = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.retag_pct = 0;
  cfg.copies_pct = 20;
  cfg.drop_pct = 10;
  cfg.tready_pct = 85;
  cfg.sem_pct = 20;
  cfg.sem_ordered_pct = 80;
  bring_up();
  pushed = 0;
  while (pushed < ((packets != 0) ? packets : 1500)) begin
    if (env.source.queued[0].size() < 4) begin
      int unsigned id;
      bit to_a;
      to_a = chance(50);
      id = env.source.push(CLASS_DATA, to_a ? 20 : 21);
      if (to_a) begin
        completion_t cmp;
        cmp = '0;
        cmp.op = chance(10) ? OP_DROP : OP_ENQUEUE;
        cmp.copies = 1;
        cmp.queues[0] = queue_t'($urandom_range(cfg.num_queues() - 1, 0));
        cmp.handle = handle_t'(id);
        cmp.length = length_t'(id);
        cmp.retag = 1;
        cmp.retag_domain = 21;
        env.cluster.planned_cmp[id] = cmp;
      end
      pushed++;
    end
    step();
  end
  finish_traffic();
endtask

// An older packet re-tagged into B holds back a younger packet of B
task automatic test_retag_hold();
  directed_mode();
  bring_up();
  for (int variant = 0; variant < 4; variant++) begin
    adc_packet head;
    adc_packet moving;
    adc_packet resident;
    adc_packet resident_head;
    int unsigned a;
    int unsigned b;
    int unsigned ids[4];
    completion_t cmp;
    cycle_t start;
    a = 30 + 2 * variant;
    b = 31 + 2 * variant;
    ids[0] = env.source.push(CLASS_DATA, a);
    ids[1] = env.source.push(CLASS_DATA, b);
    ids[2] = env.source.push(CLASS_DATA, a);
    ids[3] = env.source.push(CLASS_DATA, b);
    wait_dispatch(ids[0], head);
    wait_dispatch(ids[1], resident_head);
    wait_dispatch(ids[2], moving);
    wait_dispatch(ids[3], resident);
    start = cycle + 4;
    cmp = plain_completion(moving, OP_ENQUEUE, 1);
    cmp.retag = 1;
    cmp.retag_domain = domain_t'(b);
    finish_at(moving, start, cmp);
    finish_at(resident_head, start + ((variant == 1) ? 40 : 1), plain_completion(resident_head, OP_ENQUEUE, 2));
    finish_at(resident, (variant == 2) ? start - 1 : start + 3, plain_completion(resident, OP_ENQUEUE, 3));
    finish_at(head, start + ((variant == 3) ? 2 : 60), plain_completion(head, OP_ENQUEUE, 4));
    wait_released(resident, 2000);
    wait_released(moving, 2000);
    wait_released(head, 2000);
    if (variant != 2 && resident.first_record_cycle <= moving.first_record_cycle)
      adc_tb_report::error($sformatf("variant %0d: %s left before the older re-tagged %s", variant, resident.name(), moving.name()));
    if (moving.first_record_cycle <= resident_head.first_record_cycle)
      adc_tb_report::error($sformatf("variant %0d: re-tagged %s overtook older %s of its new domain", variant, moving.name(), resident_head.name()));
  end
  finish_traffic();
endtask

// A long chain yields to another releasable head
task automatic test_chain_limit();
  int unsigned worst;
  directed_mode();
  bring_up();
  worst = 0;
  for (int trial = 0; trial < 6; trial++) begin
    adc_packet chain[$];
    adc_packet lone[$];
    int gap;
    fill_domain(1100 + trial, 48, chain);
    fill_domain(1200 + trial, 1, lone);
    for (int i = 1; i < chain.size(); i++) finish_after(chain[i], $urandom_range(10, 0), plain_completion(chain[i], OP_ENQUEUE, 1));
    step(30);
    finish_after(chain[0], 0, plain_completion(chain[0], OP_ENQUEUE, 2));
    step(6 + trial * 3);
    finish_after(lone[0], 0, plain_completion(lone[0], OP_ENQUEUE, 3));
    wait_released(lone[0]);
    foreach (chain[i]) wait_released(chain[i]);
    gap = int'(lone[0].first_record_cycle - lone[0].cmp_cycle);
    if (gap > int'(worst)) worst = gap;
    if (lone[0].first_record_cycle > chain[chain.size() - 1].first_record_cycle)
      adc_tb_report::error($sformatf("%s waited for the whole chain of 48", lone[0].name()));
    if (gap > 4 + CHAIN_LIMIT + 2)
      adc_tb_report::error($sformatf("%s waited %0d cycles beside a chain, above %0d", lone[0].name(), gap, 4 + CHAIN_LIMIT + 2));
  end
  measure("chain_limit_wait_max", $sformatf("%0d", worst));
  finish_traffic();
endtask

// Limit lowered, raised, disabled and restored in mid-traffic
task automatic test_wdog_limit_lower();
  cfg.packets = 4000;
  cfg.domain_hi = 63;
  cfg.run_min = 1;
  cfg.run_max = 400;
  cfg.hang_pct = 6;
  cfg.hang_forever_pct = 50;
  cfg.wdog_limit = 3000;
  cfg.sem_pct = 20;
  cfg.tready_pct = 90;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 63;
  bring_up();
  while (env.model.dispatch_count[0] < 800) step();
  cfg.wdog_limit = 120;
  set_limit(120);
  step(1500);
  cfg.wdog_limit = 2500;
  set_limit(2500);
  step(1500);
  cfg.wdog_limit = 0;
  set_limit(0);
  step(1500);
  cfg.wdog_limit = 400;
  set_limit(400);
  finish_traffic();
endtask

// Reset under full traffic, then a register access, a descriptor and a completion in the first cycle
task automatic test_reset_traffic();
  cfg.packets = 6000;
  cfg.domain_hi = 63;
  cfg.run_min = 20;
  cfg.run_max = 400;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 63;
  cfg.copies_pct = 20;
  cfg.sem_pct = 30;
  cfg.tready_pct = 80;
  cfg.hang_pct = 2;
  cfg.wdog_limit = 2000;
  bring_up();
  for (int round = 0; round < 2; round++) begin
    adc_apb_txn access;
    completion_t cmp;
    logic [APB_DATA_W-1:0] data;
    while (busy_count() < NUM_THREADS - 8) step();
    step($urandom_range(50, 0));
    measure($sformatf("reset%0d_busy_threads", round), $sformatf("%0d", busy_count()));
    reset_dut($urandom_range(6, 1));
    cmp = '0;
    cmp.thread = thread_t'($urandom_range(NUM_THREADS - 1, 0));
    cmp.seq = 32'h1234;
    cmp.op = OP_ENQUEUE;
    cmp.copies = 1;
    env.cluster.cmp_current[cmp.thread[THREAD_W-1]] = '{thread: cmp.thread, generation: 0, real_one: 0, at: 0, cmp: cmp};
    env.cluster.cmp_shown[cmp.thread[THREAD_W-1]] = 1;
    if (!env.source.shown[0]) begin
      desc_t desc;
      void'(env.source.make(CLASS_DATA, 5, desc));
      env.source.current[0] = desc;
      env.source.shown[0] = 1;
    end
    access = env.apb.post_now(1, REG_WDOG_LIMIT, 32'd2000, cycle);
    while (!access.done) step();
    measure($sformatf("reset%0d_first_access_wait_states", round), $sformatf("%0d", access.wait_states));
    reg_read(REG_WDOG_LIMIT, data);
    if (data != 2000) adc_tb_report::error($sformatf("WDOG_LIMIT written in the first cycle after reset reads %0d", data));
    env.model.set_limit(2000, access.done_cycle);
    wait_init();
  end
  finish_traffic();
endtask

// Every outcome, hangs, bad completions, semaphores and backpressure
task automatic test_long();
  cfg.packets = 20000;
  cfg.domain_hi = 255;
  cfg.hot_domain = 7;
  cfg.hot_pct = 10;
  cfg.run_min = 1;
  cfg.run_max = 300;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 255;
  cfg.copies_pct = 20;
  cfg.drop_pct = 10;
  cfg.malformed_pct = 2;
  cfg.junk_field_pct = 5;
  cfg.hang_pct = 2;
  cfg.wdog_limit = 2500;
  cfg.duplicate_pct = 2;
  cfg.unknown_pct = 1;
  cfg.stale_pct = 2;
  cfg.wrong_port_pct = 1;
  cfg.sem_pct = 30;
  cfg.sem_count = 16;
  cfg.tready_pct = 85;
  cfg.dsp_ready_pct = 95;
  cfg.gnt_ready_pct = 90;
  cfg.source_valid_pct = 95;
  cfg.stall_limit = 40000;
  bring_up();
  finish_traffic();
endtask

// Few domains, heavy re-tagging, every outcome and heavy backpressure
task automatic test_torture();
  cfg.packets = 4000;
  cfg.domain_hi = 3;
  cfg.retag_pct = 40;
  cfg.retag_domain_hi = 3;
  cfg.run_min = 1;
  cfg.run_max = 40;
  cfg.copies_pct = 30;
  cfg.drop_pct = 10;
  cfg.malformed_pct = 3;
  cfg.junk_field_pct = 10;
  cfg.hang_pct = 3;
  cfg.wdog_limit = 600;
  cfg.duplicate_pct = 5;
  cfg.unknown_pct = 3;
  cfg.stale_pct = 5;
  cfg.wrong_port_pct = 3;
  cfg.sem_pct = 50;
  cfg.sem_count = 4;
  cfg.tready_pct = 25;
  cfg.dsp_ready_pct = 60;
  cfg.gnt_ready_pct = 50;
  cfg.cmp_idle_pct = 20;
  bring_up();
  finish_traffic();
endtask

// Thread run lengths around a short watchdog limit, so completions meet expiries
task automatic test_expiry_storm();
  cfg.packets = 4000;
  cfg.domain_hi = 31;
  cfg.retag_pct = 15;
  cfg.retag_domain_hi = 31;
  cfg.wdog_limit = 40;
  cfg.run_min = 30;
  cfg.run_max = 50;
  cfg.late_delay_max = 30;
  cfg.copies_pct = 20;
  cfg.sem_pct = 20;
  cfg.sem_ordered_pct = 70;
  cfg.sem_hold_max = 3;
  cfg.tready_pct = 80;
  cfg.hang_pct = 5;
  cfg.duplicate_pct = 5;
  bring_up();
  finish_traffic();
endtask

// Register map, counters, interrupt and error log
task automatic test_regs();
  logic [APB_DATA_W-1:0] data;
  bit slverr;
  completion_t cmp;
  directed_mode();
  cfg.check_log = 0;
  bring_up();

  reg_expect(REG_CTRL, 32'h1, "CTRL");
  reg_expect(REG_QUAR_COUNT, 0, "QUAR_COUNT");
  reg_expect(REG_STARVE_LIMIT, 32'h8, "STARVE_LIMIT");
  reg_expect(REG_WDOG_LIMIT, 32'h10000, "WDOG_LIMIT");
  reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
  reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  reg_expect(REG_ERRLOG_DATA, 0, "ERRLOG_DATA");
  reg_expect(REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS");
  reg_expect(REG_QUAR_RELEASE, 0, "QUAR_RELEASE");
  for (int w = 0; w < 8; w++) begin
    logic [31:0] present;
    for (int i = 0; i < 32; i++) present[i] = (w * 32 + i < NUM_THREADS);
    reg_expect(REG_THREAD_EN + 4 * w, present, $sformatf("THREAD_EN%0d", w));
    reg_expect(REG_QUAR_STATUS + 4 * w, 0, $sformatf("QUAR_STATUS%0d", w));
  end

  // Widths, byte strobes and read-only registers
  reg_write(REG_STARVE_LIMIT, 32'hFFFF_FF3C);
  reg_expect(REG_STARVE_LIMIT, 32'h3C, "STARVE_LIMIT after a wide write");
  reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  reg_expect(REG_IRQ_ENABLE, 32'h1_FFFF, "IRQ_ENABLE after a wide write");
  reg_write(REG_IRQ_ENABLE, 0);
  begin
    adc_apb_txn txn;
    txn = env.apb.post(1, REG_WDOG_LIMIT, 32'hAAAA_AA55, 4'b0001);
    while (!txn.done) step();
  end
  reg_expect(REG_WDOG_LIMIT, 32'h10055, "WDOG_LIMIT after a byte write");
  set_limit(32'h10000);
  reg_write(REG_STATUS, 0);
  reg_expect(REG_STATUS, 1, "STATUS after a write");
  reg_write(REG_BUILD, 0);
  reg_expect(REG_BUILD, {16'(cfg.num_queues()), 8'(cfg.max_copies()), 7'b0, cfg.build == BUILD_EGRESS}, "BUILD after a write");
  for (int i = 0; i < 4; i++) begin
    logic [APB_ADDR_W-1:0] addresses[4];
    addresses = '{12'h034, 12'h0FC, 12'h200, 12'hFFC};
    reg_access(0, addresses[i], 0, data, slverr);
    if (!slverr || data != 0) adc_tb_report::error($sformatf("unmapped read at %h: PSLVERR %0d data %h", addresses[i], slverr, data));
    reg_access(1, addresses[i], 32'hFFFF_FFFF, data, slverr);
    if (!slverr) adc_tb_report::error($sformatf("unmapped write at %h without PSLVERR", addresses[i]));
  end
  reg_write(REG_CNT_RETAG, 123);
  reg_expect(REG_CNT_RETAG, 123, "CNT_RETAG after a write");
  reg_write(REG_CNT_RETAG, 0);

  // One unknown completion: counter, status bit, interrupt and log entry
  cmp = '0;
  cmp.thread = thread_t'(17 % PORT_THREADS);
  cmp.seq = 32'h8000_0001;
  cmp.op = OP_ENQUEUE;
  cmp.copies = 1;
  env.cluster.send_completion(0, cmp, cycle + 2);
  step(20);
  reg_expect(REG_CNT_ERR + 4 * ERR_UNKNOWN, 1, "CNT_ERR unknown");
  reg_read(REG_IRQ_STATUS, data);
  if (data != (32'h1 << ERR_UNKNOWN)) adc_tb_report::error($sformatf("IRQ_STATUS %h after one unknown completion", data));
  if (vif.irq) adc_tb_report::error("irq_o high with IRQ_ENABLE clear");
  reg_write(REG_IRQ_ENABLE, 32'h1 << ERR_UNKNOWN);
  step(2);
  if (!vif.irq) adc_tb_report::error("irq_o low with the status bit enabled");
  reg_write(REG_IRQ_STATUS, 32'h1 << ERR_UNKNOWN);
  step(2);
  if (vif.irq) adc_tb_report::error("irq_o high after the status bit was cleared");
  reg_expect(REG_ERRLOG_STATUS, 1, "ERRLOG_STATUS with one entry");
  reg_read(REG_ERRLOG_DATA, data);
  if (data[31:28] != ERR_UNKNOWN || data[23:16] != cmp.thread)
    adc_tb_report::error($sformatf("log entry %h for an unknown completion of thread %0d", data, cmp.thread));
  reg_write(REG_ERRLOG_POP, 0);
  reg_expect(REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS after a pop");
  reg_expect(REG_ERRLOG_DATA, 0, "ERRLOG_DATA when empty");

  // Overflow of the 32-entry log
  for (int i = 0; i < 40; i++) begin
    cmp.thread = thread_t'(i % PORT_THREADS);
    env.cluster.send_completion(0, cmp, cycle + 2 + i);
  end
  step(80);
  reg_expect(REG_ERRLOG_STATUS, 32'h100 | 32, "ERRLOG_STATUS after 40 events");
  reg_read(REG_IRQ_STATUS, data);
  if (!data[16]) adc_tb_report::error("IRQ_STATUS.LOG_OVERFLOW not set");
  reg_write(REG_ERRLOG_STATUS, 32'h100);
  reg_expect(REG_ERRLOG_STATUS, 32, "ERRLOG_STATUS after clearing overflow");
  for (int i = 0; i < 32; i++) reg_write(REG_ERRLOG_POP, 0);
  reg_expect(REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS after 32 pops");
  reg_write(REG_IRQ_STATUS, 32'h1_FFFF);
  reg_write(REG_IRQ_ENABLE, 0);

  // Dispatch enable
  reg_write(REG_CTRL, 0);
  step(4);
  begin
    int unsigned id;
    int unsigned before_count;
    adc_packet packet;
    before_count = env.model.dispatch_count[0];
    id = env.source.push(CLASS_DATA, 3);
    quick_plan(id, 1);
    step(200);
    if (env.model.dispatch_count[0] != before_count) adc_tb_report::error("dispatch with DISPATCH_EN clear");
    reg_write(REG_CTRL, 1);
    wait_dispatch(id, packet);
    wait_released(packet);
  end
  finish_traffic();
endtask

`include "adc_tb_tests_murphi.svh"
`include "adc_tb_parity.svh"

// Parity error in a domain-table entry while other domains keep their traffic. The revoked
// threads are freed by their late completions alone, so that each one is sent.
task automatic test_parity_domain();
  adc_packet victims[$];
  adc_packet trigger;
  int unsigned domain;
  int unsigned id;
  logic [APB_DATA_W-1:0] count;
  cfg.auto_quar_release = 0;
  cfg.packets = 1500;
  cfg.domain_lo = 0;
  cfg.domain_hi = 63;
  cfg.retag_pct = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.wdog_limit = 3000;
  bring_up();
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < 300) step();

  // Domain 100 lies outside the random traffic; three entries stay running in it
  domain = 100;
  for (int i = 0; i < 3; i++) begin
    adc_packet packet;
    id = env.source.push(CLASS_DATA, domain);
    hang_plan(id);
    wait_dispatch(id, packet);
    victims.push_back(packet);
  end
  env.model.flush_domain[domain] = 1;
  if (!flip_domain_entry(domain)) begin
    finish_test("parity injection path not given");
    return;
  end

  // The next dispatch into the domain reads the bad entry
  id = env.source.push(CLASS_DATA, domain);
  quick_plan(id, 5);
  wait_dispatch(id, trigger, 20000);
  env.model.log_exact(ERR_PARITY_DOMAIN, trigger.thread, domain);
  env.model.log_exact(ERR_FLUSH, trigger.thread, domain);
  foreach (victims[i]) begin
    wait_released(victims[i], 5000);
    if (victims[i].records_seen != 1 || !victims[i].flushed)
      adc_tb_report::error($sformatf("%s: expected one flush drop", victims[i].name()));
    unhang(victims[i], plain_completion(victims[i], OP_ENQUEUE, 1));
  end
  wait_released(trigger, 5000);
  for (int i = 1; i < victims.size(); i++)
    if (victims[i].first_record_cycle <= victims[i-1].first_record_cycle)
      adc_tb_report::error($sformatf("flush drops out of list order: %s before %s", victims[i].name(), victims[i-1].name()));
  reg_read(REG_CNT_ERR + 4 * ERR_PARITY_DOMAIN, count);
  if (count == 0) adc_tb_report::error("CNT_ERR parity domain is 0 after a domain-table parity error");
  finish_traffic();
endtask

// Parity error in the record of a domain's head entry, with running entries behind it.
// The entry completes behind an older running packet, so its record is read from the
// RAM when the older one leaves and the entry becomes the head. As above, only the late
// completions free the revoked threads.
task automatic test_parity_head();
  adc_packet older;
  adc_packet head;
  adc_packet behind[$];
  int unsigned domain;
  int unsigned id;
  logic [APB_DATA_W-1:0] count;
  cfg.auto_quar_release = 0;
  cfg.packets = 1500;
  cfg.domain_hi = 63;
  cfg.retag_pct = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.wdog_limit = 3000;
  bring_up();
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < 300) step();

  domain = 101;
  id = env.source.push(CLASS_DATA, domain);
  hang_plan(id);
  wait_dispatch(id, older);
  id = env.source.push(CLASS_DATA, domain);
  wait_dispatch(id, head);
  for (int i = 0; i < 2; i++) begin
    adc_packet packet;
    id = env.source.push(CLASS_DATA, domain);
    hang_plan(id);
    wait_dispatch(id, packet);
    behind.push_back(packet);
  end
  finish_after(head, 0, plain_completion(head, OP_ENQUEUE, 7));
  while (head.state != PKT_DONE) step();
  step(10);
  env.model.flush_domain[domain] = 1;
  if (!flip_record_entry(head.thread)) begin
    finish_test("parity injection path not given");
    return;
  end
  env.model.log_exact(ERR_PARITY_RECORD, head.thread, domain);
  env.model.log_exact(ERR_FLUSH, head.thread, domain);
  unhang(older, plain_completion(older, OP_ENQUEUE, 6));
  wait_released(head, 5000);
  foreach (behind[i]) begin
    wait_released(behind[i], 5000);
    unhang(behind[i], plain_completion(behind[i], OP_ENQUEUE, 1));
  end
  if (older.flushed) adc_tb_report::error($sformatf("%s, ahead of the bad record, was flushed", older.name()));
  if (!head.flushed) adc_tb_report::error($sformatf("%s left with status other than flush after its record failed parity", head.name()));
  foreach (behind[i]) if (!behind[i].flushed) adc_tb_report::error($sformatf("%s behind the bad head was not flushed", behind[i].name()));
  if (!(older.first_record_cycle < head.first_record_cycle && head.first_record_cycle < behind[0].first_record_cycle &&
        behind[0].first_record_cycle < behind[1].first_record_cycle))
    adc_tb_report::error("records of the flushed domain left out of list order");
  reg_read(REG_CNT_ERR + 4 * ERR_PARITY_RECORD, count);
  if (count == 0) adc_tb_report::error("CNT_ERR parity record is 0 after a record parity error");
  finish_traffic();
endtask

// Waits for irq_o, checks IRQ_STATUS against the kinds expected, and clears them
task automatic expect_interrupt(logic [APB_DATA_W-1:0] kinds, string label);
  logic [APB_DATA_W-1:0] status;
  cycle_t start;
  start = cycle;
  while (!vif.irq && cycle - start < 40) step();
  if (!vif.irq) adc_tb_report::error($sformatf("irq_o stayed low after %s", label));
  reg_read(REG_IRQ_STATUS, status);
  if (status != kinds) adc_tb_report::error($sformatf("IRQ_STATUS %h after %s, expected %h", status, label, kinds));
  reg_write(REG_IRQ_STATUS, status);
  step(2);
  if (vif.irq) adc_tb_report::error($sformatf("irq_o high after IRQ_STATUS was cleared (%s)", label));
endtask

// Parity error in the context entry of an expired head. Its drop leaves with the flush
// status, its successor follows, and the domain is not flushed.
task automatic test_parity_context();
  adc_packet head;
  adc_packet next;
  int unsigned domain;
  int unsigned head_id;
  int unsigned next_id;
  cfg.packets = 1500;
  cfg.domain_hi = 63;
  cfg.retag_pct = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.wdog_limit = 400;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1 << ERR_PARITY_CONTEXT);
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < 300) step();

  domain = 102;
  head_id = env.source.push(CLASS_DATA, domain);
  next_id = env.source.push(CLASS_DATA, domain);
  hang_plan(head_id);
  quick_plan(next_id, 2);
  wait_dispatch(head_id, head, 20000);
  wait_dispatch(next_id, next, 20000);
  step(10);
  if (!flip_context_entry(head.thread)) begin
    finish_test("parity injection path not given");
    return;
  end
  head.context_bad = 1;
  env.model.log_exact(ERR_PARITY_CONTEXT, head.thread, domain);
  wait_released(head, 2000);
  wait_released(next, 2000);
  if (!head.timed_out || head.records_seen != 1) adc_tb_report::error($sformatf("%s: expected one drop after its expiry", head.name()));
  if (next.first_record_cycle < head.first_record_cycle)
    adc_tb_report::error($sformatf("%s left ahead of its expired head", next.name()));
  expect_interrupt((32'h1 << ERR_PARITY_CONTEXT) | (32'h1 << ERR_TIMEOUT), "a context parity error");
  reg_write(REG_IRQ_ENABLE, 0);
  finish_traffic();
endtask

// Parity error in the entry of a held semaphore with a waiter. The waiter gets
// GNT_ERR_PARITY, the former owner is not told, and the semaphore serves the next request.
task automatic test_parity_sem();
  adc_packet holder;
  adc_packet waiter;
  adc_packet later;
  action_t steps[$];
  int unsigned id;
  int unsigned victim;
  cfg.packets = 1500;
  cfg.domain_hi = 63;
  cfg.retag_pct = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.sem_pct = 30;
  cfg.sem_count = NUM_SEMS / 2;
  cfg.wdog_limit = 3000;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1 << ERR_PARITY_SEM);
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < 300) step();

  victim = NUM_SEMS - 1;
  id = env.source.push(CLASS_DATA, 103);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem_t'(victim), SEM_UNORDERED));
  steps.push_back(env.cluster.wait_action(400));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, holder, 20000);
  while (env.semchk.owner[victim] == null || env.semchk.owner[victim].packet != holder) step();
  steps.delete();
  id = env.source.push(CLASS_DATA, 104);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem_t'(victim), SEM_UNORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem_t'(victim), SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, waiter, 20000);
  step(30);

  if (!flip_sem_entry(victim)) begin
    finish_test("parity injection path not given");
    return;
  end
  env.semchk.on_parity(sem_t'(victim));
  env.model.log_exact(ERR_PARITY_SEM, '0, victim);
  wait_released(waiter, 2000);
  if (env.semchk.grants_error[GNT_ERR_PARITY] != 1)
    adc_tb_report::error($sformatf("%0d GNT_ERR_PARITY grants, expected one for the waiter", env.semchk.grants_error[GNT_ERR_PARITY]));
  expect_interrupt(32'h1 << ERR_PARITY_SEM, "a semaphore parity error");

  // The reset semaphore is free for a new owner
  steps.delete();
  id = env.source.push(CLASS_DATA, 105);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem_t'(victim), SEM_UNORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem_t'(victim), SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, later, 20000);
  wait_released(later, 2000);
  wait_released(holder, 2000);
  if (env.semchk.owner[victim] == null || env.semchk.owner[victim].packet != later)
    adc_tb_report::error("the semaphore was not granted again after its parity reset");
  reg_write(REG_IRQ_ENABLE, 0);
  finish_traffic();
endtask

// Hands a hung or waiting thread a new program
task automatic resume(adc_packet packet, action_t steps[$]);
  env.cluster.ctx[packet.thread].steps.delete();
  env.cluster.ctx[packet.thread].block = BLOCK_NONE;
  env.cluster.give(packet.thread, steps);
endtask

function automatic bit request_taken(adc_packet packet, sem_t sem);
  foreach (env.semchk.pending[i])
    if (env.semchk.pending[i].packet == packet && env.semchk.pending[i].req.sem == sem) return 1;
  return 0;
endfunction

task automatic wait_request(adc_packet packet, sem_t sem, int unsigned limit = 2000);
  cycle_t start;
  start = cycle;
  while (!request_taken(packet, sem)) begin
    if (cycle - start > limit) begin
      finish_test($sformatf("request of %s for semaphore %0d not taken within %0d cycles", packet.name(), sem, limit));
      return;
    end
    step();
  end
endtask

// Waits for the handshake of a GNT_ERR_PARITY grant and returns it
task automatic wait_parity_grant(output sem_gnt_t gnt, input string label);
  cycle_t start;
  start = cycle;
  gnt = '0;
  while (!(vif.sem_gnt_valid && vif.sem_gnt_ready && vif.sem_gnt_data.status == GNT_ERR_PARITY)) begin
    if (cycle - start > 2000) begin
      finish_test($sformatf("no GNT_ERR_PARITY grant within 2000 cycles of %s", label));
      return;
    end
    step();
  end
  gnt = vif.sem_gnt_data;
endtask

// Parity error in the stored sequence number of an ordered request that waits for its
// turn. Its grant goes out as GNT_ERR_PARITY to the right thread, the semaphore goes to
// the next waiter, and the background traffic on other semaphores carries on. The second
// case breaks the number of a request that a skip then cancels.
task automatic test_parity_seq();
  adc_packet holder;
  adc_packet older;
  adc_packet requester;
  adc_packet waiter;
  action_t steps[$];
  int unsigned id;
  sem_t victim;
  sem_gnt_t gnt;
  cycle_t parity_cycle;
  int unsigned request_errors;
  int unsigned skip_aux[$];
  int unsigned grants_before;
  cfg.packets = 2500;
  cfg.source_valid_pct = 50;
  cfg.domain_hi = 63;
  cfg.retag_pct = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.sem_pct = 30;
  cfg.sem_count = NUM_SEMS / 2;
  cfg.wdog_limit = 3000;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1 << ERR_PARITY_SEM);
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < 300) step();
  victim = sem_t'(NUM_SEMS - 1);

  // The holder keeps the semaphore until told to release it
  id = env.source.push(CLASS_DATA, 107);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, victim, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.plan(id, steps);
  wait_dispatch(id, holder, 20000);
  while (env.semchk.owner[victim] == null || env.semchk.owner[victim].packet != holder) step();

  // An older packet of domain 106 runs, so the ordered request behind it waits for its turn
  steps.delete();
  id = env.source.push(CLASS_DATA, 106);
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.plan(id, steps);
  wait_dispatch(id, older, 20000);
  steps.delete();
  id = env.source.push(CLASS_DATA, 106);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, victim, SEM_ORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, victim, SEM_ORDERED));
  steps.push_back(env.cluster.wait_action(20));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, requester, 20000);
  wait_request(requester, victim);

  // The number is written in the cycle after the request is checked
  step(10);
  if (!request_taken(requester, victim)) adc_tb_report::error($sformatf("the ordered request of %s was answered before its turn", requester.name()));
  if (!flip_seq_entry(requester.thread)) begin
    finish_test("parity injection path not given");
    return;
  end
  env.semchk.parity_injected = 1;
  env.model.log_exact(ERR_PARITY_SEM, '0, victim);

  // The turn reaches the requester, which joins the queue behind the holder
  steps.delete();
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.ctx[older.thread].cmp = plain_completion(older, OP_ENQUEUE, 1);
  resume(older, steps);
  wait_released(older, 2000);
  step(20);

  // A second waiter from another domain queues behind the requester
  steps.delete();
  id = env.source.push(CLASS_DATA, 108);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, victim, SEM_UNORDERED));
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, victim, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, waiter, 20000);
  wait_request(waiter, victim);
  step(10);

  // The holder releases, and the grant to the requester reads the bad number
  steps.delete();
  steps.push_back(env.cluster.sem_action(ACT_RELEASE, victim, SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.ctx[holder.thread].cmp = plain_completion(holder, OP_ENQUEUE, 2);
  resume(holder, steps);
  wait_parity_grant(gnt, "the holder's release");
  parity_cycle = cycle;
  grants_before = env.semchk.grants_ok;
  if (gnt.thread != requester.thread || gnt.sem != victim || gnt.seq != requester.seq)
    adc_tb_report::error($sformatf("GNT_ERR_PARITY went to thread %0d seq %0d semaphore %0d, expected %s on semaphore %0d",
                                   gnt.thread, gnt.seq, gnt.sem, requester.name(), victim));
  expect_interrupt(32'h1 << ERR_PARITY_SEM, "a sequence RAM parity error");

  // The semaphore is free again and goes to the next waiter
  wait_released(waiter, 2000);
  wait_released(requester, 2000);
  wait_released(holder, 2000);
  if (env.semchk.grants_error[GNT_ERR_PARITY] != 1)
    adc_tb_report::error($sformatf("%0d GNT_ERR_PARITY grants, expected one", env.semchk.grants_error[GNT_ERR_PARITY]));
  if (env.semchk.owner[victim] == null || env.semchk.owner[victim].packet != waiter)
    adc_tb_report::error($sformatf("%s was not granted the semaphore after the parity error", waiter.name()));
  else measure("parity_seq_next_grant_cycles", $sformatf("%0d", env.semchk.owner[victim].grant_cycle - parity_cycle));
  if (env.semchk.grants_ok <= grants_before)
    adc_tb_report::error("no semaphore was granted after the parity error");
  else measure("parity_seq_grants_after", $sformatf("%0d", env.semchk.grants_ok - grants_before));

  // A skip cancels an ordered request that waits for its turn. The owed error grant reads
  // the bad number and goes out as GNT_ERR_PARITY in place of GNT_ERR_REQUEST.
  steps.delete();
  id = env.source.push(CLASS_DATA, 109);
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.plan(id, steps);
  wait_dispatch(id, older, 20000);
  steps.delete();
  id = env.source.push(CLASS_DATA, 109);
  steps.push_back(env.cluster.sem_action(ACT_REQUEST_NOWAIT, victim, SEM_ORDERED));
  steps.push_back(env.cluster.wait_action(40));
  steps.push_back(env.cluster.sem_action(ACT_SKIP, sem_t'(1), SEM_UNORDERED));
  steps.push_back(env.cluster.wait_action(60));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, requester, 20000);
  wait_request(requester, victim);
  step(10);
  if (requester.skip_cycle >= 0) adc_tb_report::error($sformatf("%s skipped before the injection", requester.name()));
  if (!flip_seq_entry(requester.thread)) begin
    finish_test("parity injection path not given");
    return;
  end
  request_errors = env.semchk.grants_error[GNT_ERR_REQUEST];
  env.model.log_exact(ERR_PARITY_SEM, '0, victim);

  // The skip's own semaphore field is not used, so the entry names the cancelled request's
  skip_aux.push_back(victim);
  env.model.log_event(1 << ERR_SEM_REQUEST, requester.thread, skip_aux);
  wait_parity_grant(gnt, "a skip that cancels a waiting request");
  if (gnt.thread != requester.thread || gnt.sem != victim || gnt.seq != requester.seq)
    adc_tb_report::error($sformatf("GNT_ERR_PARITY went to thread %0d seq %0d semaphore %0d, expected %s on semaphore %0d",
                                   gnt.thread, gnt.seq, gnt.sem, requester.name(), victim));
  if (requester.skip_cycle < 0) adc_tb_report::error($sformatf("GNT_ERR_PARITY to %s came before its skip", requester.name()));
  expect_interrupt((32'h1 << ERR_PARITY_SEM) | (32'h1 << ERR_SEM_REQUEST), "a sequence RAM parity error on an owed grant");
  steps.delete();
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.ctx[older.thread].cmp = plain_completion(older, OP_ENQUEUE, 3);
  resume(older, steps);
  wait_released(older, 2000);
  wait_released(requester, 2000);
  if (env.semchk.grants_error[GNT_ERR_PARITY] != 2)
    adc_tb_report::error($sformatf("%0d GNT_ERR_PARITY grants, expected two", env.semchk.grants_error[GNT_ERR_PARITY]));
  if (env.semchk.grants_error[GNT_ERR_REQUEST] != request_errors)
    adc_tb_report::error("the cancelled request also got GNT_ERR_REQUEST");
  reg_write(REG_IRQ_ENABLE, 0);
  finish_traffic();
endtask

// A domain-table entry that names a thread of the domain other than its tail, with good
// parity. The next dispatch into the domain logs ERR_TAIL and flushes it. Round 0 names
// the running head, round 1 a finished entry behind it. The revoked threads are freed by
// their late completions alone.
task automatic test_tail_error();
  cfg.auto_quar_release = 0;
  cfg.packets = 2000;
  cfg.domain_hi = 63;
  cfg.retag_pct = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.wdog_limit = 3000;
  bring_up();
  reg_write(REG_IRQ_ENABLE, (32'h1 << ERR_TAIL) | (32'h1 << ERR_FLUSH));
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < 300) step();

  for (int round = 0; round < 2; round++) begin
    adc_packet entries[$];
    adc_packet trigger;
    action_t steps[$];
    int unsigned domain;
    int unsigned id;
    thread_t named;
    logic [THREAD_W:0] old_data;
    domain = 112 + round;
    for (int i = 0; i < 3; i++) begin
      adc_packet packet;
      id = env.source.push(CLASS_DATA, domain);
      if (i == 1) quick_plan(id, 2);
      else hang_plan(id);
      wait_dispatch(id, packet, 20000);
      entries.push_back(packet);
    end
    while (entries[1].state != PKT_DONE) step();
    step(10);

    named = entries[round].thread;
    env.model.flush_domain[domain] = 1;
    if (!write_domain_tail(domain, named, old_data)) begin
      finish_test("domain-table entry not found or not laid out as valid and tail");
      return;
    end
    if (old_data != {1'b1, entries[2].thread})
      adc_tb_report::error($sformatf("domain %0d table entry held valid %0d tail %0d before the write, expected tail %0d",
                                     domain, old_data[THREAD_W], old_data[THREAD_W-1:0], entries[2].thread));
    env.model.log_exact(ERR_TAIL, named, domain);
    env.model.log_exact(ERR_FLUSH, named, domain);

    // The dispatch that reads the entry waits for the flush, then starts the domain afresh
    id = env.source.push(CLASS_DATA, domain);
    quick_plan(id, 5);
    wait_dispatch(id, trigger, 20000);
    foreach (entries[i]) begin
      wait_released(entries[i], 5000);
      if (entries[i].records_seen != 1 || !entries[i].flushed)
        adc_tb_report::error($sformatf("%s: expected one flush drop", entries[i].name()));
    end
    wait_released(trigger, 5000);
    if (trigger.flushed) adc_tb_report::error($sformatf("%s, dispatched after the flush started, was flushed", trigger.name()));
    for (int i = 1; i < entries.size(); i++)
      if (entries[i].first_record_cycle <= entries[i-1].first_record_cycle)
        adc_tb_report::error($sformatf("flush drops out of list order: %s before %s", entries[i].name(), entries[i-1].name()));
    if (trigger.first_record_cycle <= entries[2].first_record_cycle)
      adc_tb_report::error($sformatf("%s left ahead of the flush drops of its domain", trigger.name()));
    expect_interrupt((32'h1 << ERR_TAIL) | (32'h1 << ERR_FLUSH), $sformatf("a tail error (round %0d)", round));

    // Late completions of the revoked threads, then their status bits are cleared
    unhang(entries[0], plain_completion(entries[0], OP_ENQUEUE, 1));
    unhang(entries[2], plain_completion(entries[2], OP_ENQUEUE, 1));
    while (!entries[0].late_seen || !entries[2].late_seen) step();
    step(10);
    reg_write(REG_IRQ_STATUS, 32'h1 << ERR_LATE);
  end
  reg_write(REG_IRQ_ENABLE, 0);
  finish_traffic();
endtask

// A domain-table parity error in a domain with nothing in flight: the flush finds no head.
// Round 0 uses a domain whose packets have all left, round 1 one not used since reset.
task automatic test_flush_empty();
  cfg.packets = 1500;
  cfg.domain_hi = 63;
  cfg.retag_pct = 0;
  cfg.run_min = 1;
  cfg.run_max = 80;
  cfg.wdog_limit = 3000;
  bring_up();
  reg_write(REG_IRQ_ENABLE, (32'h1 << ERR_PARITY_DOMAIN) | (32'h1 << ERR_FLUSH));
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < 300) step();

  for (int round = 0; round < 2; round++) begin
    adc_packet trigger;
    int unsigned domain;
    int unsigned id;
    domain = 114 + round;
    if (round == 0) begin
      adc_packet earlier[2];
      int unsigned ids[2];
      foreach (ids[i]) begin
        ids[i] = env.source.push(CLASS_DATA, domain);
        quick_plan(ids[i], 2);
      end
      foreach (ids[i]) wait_dispatch(ids[i], earlier[i], 20000);
      foreach (earlier[i]) wait_released(earlier[i]);
      step(10);
    end
    env.model.flush_domain[domain] = 1;
    if (!flip_domain_entry(domain)) begin
      finish_test("parity injection path not given");
      return;
    end
    id = env.source.push(CLASS_DATA, domain);
    quick_plan(id, 5);
    wait_dispatch(id, trigger, 20000);
    env.model.log_exact(ERR_PARITY_DOMAIN, trigger.thread, domain);
    env.model.log_exact(ERR_FLUSH, trigger.thread, domain);
    wait_released(trigger, 5000);
    if (trigger.flushed) adc_tb_report::error($sformatf("%s was flushed from a domain that was empty", trigger.name()));
    expect_interrupt((32'h1 << ERR_PARITY_DOMAIN) | (32'h1 << ERR_FLUSH), $sformatf("a parity error in an empty domain (round %0d)", round));
  end
  reg_write(REG_IRQ_ENABLE, 0);
  finish_traffic();
endtask

// Data descriptors wait behind control and timer ones for at most STARVE_LIMIT dispatches
task automatic test_starvation();
  int unsigned limits[3] = '{4, 0, 8};
  int unsigned worst_all;
  cfg.auto_source = 0;
  cfg.run_min = 1;
  cfg.run_max = 30;
  cfg.retag_pct = 0;
  bring_up();
  env.model.keep_class_log = 1;
  worst_all = 0;
  foreach (limits[l]) begin
    int unsigned run;
    int unsigned worst;
    int unsigned start;
    reg_write(REG_STARVE_LIMIT, limits[l]);
    start = env.model.class_log.size();
    while (env.model.class_log.size() < start + 600) begin
      for (int c = 0; c < 3; c++)
        while (env.source.queued[c].size() < 3) void'(env.source.push(class_e'(c), $urandom_range(NUM_DOMAINS - 1, 0)));
      step();
    end

    // Skip the first dispatches after the limit changed
    run = 0;
    worst = 0;
    for (int i = start + 20; i < env.model.class_log.size(); i++) begin
      if (env.model.class_log[i] == CLASS_DATA) run = 0;
      else run++;
      if (run > worst) worst = run;
    end
    measure($sformatf("starve_limit%0d_other_dispatches_max", limits[l]), $sformatf("%0d", worst));
    if (worst > limits[l] + 1)
      adc_tb_report::error($sformatf("data waited behind %0d other dispatches with STARVE_LIMIT %0d", worst, limits[l]));
    if (limits[l] == 8 && worst < 8)
      adc_tb_report::error($sformatf("data never waited for the limit: control and timer priority missing (%0d)", worst));
  end
  env.model.keep_class_log = 0;
  for (int c = 0; c < 3; c++) env.source.queued[c].delete();
  reg_write(REG_STARVE_LIMIT, 8);
  finish_traffic();
endtask

// The core with the most free threads takes the next packet, lowest thread first
task automatic test_load_balance();
  int unsigned ids[$];
  adc_packet packets[$];
  directed_mode();
  bring_up();
  for (int i = 0; i < NUM_THREADS; i++) ids.push_back(env.source.push(CLASS_DATA, i));
  foreach (ids[i]) begin
    adc_packet packet;
    wait_dispatch(ids[i], packet);
    packets.push_back(packet);
  end
  for (int round = 0; round < THREADS_PER_CORE; round++) begin
    bit seen[NUM_CORES];
    seen = '{default: 0};
    for (int i = round * NUM_CORES; i < (round + 1) * NUM_CORES; i++) begin
      int unsigned core;
      core = packets[i].thread / THREADS_PER_CORE;
      if (seen[core]) adc_tb_report::error($sformatf("dispatch %0d went to core %0d twice in round %0d", i, core, round));
      seen[core] = 1;
      if (packets[i].thread % THREADS_PER_CORE != round)
        adc_tb_report::error($sformatf("dispatch %0d took thread %0d, not the lowest free thread of its core", i, packets[i].thread));
    end
  end

  // Free two threads of one core: that core is now the only one with free threads
  finish_after(packets[5], 0, plain_completion(packets[5], OP_ENQUEUE, 1));
  wait_released(packets[5]);
  begin
    adc_packet next;
    int unsigned id;
    id = env.source.push(CLASS_DATA, 300);
    wait_dispatch(id, next);
    if (next.thread != packets[5].thread) adc_tb_report::error($sformatf("dispatch took thread %0d, the only free one is %0d", next.thread, packets[5].thread));
    finish_after(next, 0, plain_completion(next, OP_DROP, 0));
  end
  foreach (packets[i]) if (i != 5) finish_after(packets[i], $urandom_range(50, 0), plain_completion(packets[i], OP_ENQUEUE, 2));
  finish_traffic();
endtask

// Dispatch stops when an old packet would fall half the stamp range behind
task automatic test_stamp_guard();
  int unsigned hung_id;
  adc_packet hung;
  cycle_t last_dispatch;
  int unsigned last_count;
  int unsigned stalled_at;
  cfg.auto_source = 0;
  cfg.wdog_limit = 0;
  cfg.run_min = 1;
  cfg.run_max = 6;
  cfg.retag_pct = 0;
  cfg.copies_pct = 0;
  cfg.tready_pct = 100;
  cfg.stall_limit = 1000000;
  bring_up();
  set_limit(0);
  hung_id = env.source.push(CLASS_DATA, NUM_DOMAINS - 1);
  hang_plan(hung_id);
  wait_dispatch(hung_id, hung);
  last_dispatch = cycle;
  last_count = 0;
  stalled_at = 0;
  while (cycle - last_dispatch < 2000) begin
    int unsigned count;
    while (env.source.queued[0].size() < 3) void'(env.source.push(CLASS_DATA, $urandom_range(NUM_DOMAINS - 2, 0)));
    step();
    count = env.model.dispatch_count[0];
    if (count != last_count) begin
      last_count = count;
      last_dispatch = cycle;
    end
    if (count > (1 << 17) + 4096) break;
  end
  stalled_at = env.model.dispatch_count[0];
  measure("stamp_guard_stall_after_dispatches", $sformatf("%0d", stalled_at));
  if (stalled_at != (1 << (STAMP_W - 1)))
    adc_tb_report::error($sformatf("dispatch stalled after %0d dispatches, expected %0d", stalled_at, 1 << (STAMP_W - 1)));
  env.source.queued[0].delete();
  unhang(hung, plain_completion(hung, OP_ENQUEUE, 1));
  wait_released(hung, 5000);
  for (int i = 0; i < 300; i++) begin
    while (env.source.queued[0].size() < 3) void'(env.source.push(CLASS_DATA, $urandom_range(NUM_DOMAINS - 2, 0)));
    step();
  end
  if (env.model.dispatch_count[0] < stalled_at + 100) adc_tb_report::error("dispatch did not resume after the old packet left");
  env.source.queued[0].delete();
  finish_traffic();
endtask

task automatic run_error_test(output bit found);
  found = 1;
  case (test_name)
    "expire_vs_completion": test_expire_vs_completion();
    "expiry_latency": test_expiry_latency();
    "hang_random": test_hang_random();
    "bad_completions": test_bad_completions();
    "quar_late_backpressure": quarantine_held(0);
    "quar_sw_release": quarantine_held(1);
    "murphi_c1_double_request": test_murphi_c1();
    "murphi_c2_late_after_release": quarantine_held(2);
    "sem_ordered": test_sem_ordered(0);
    "sem_ordered_reuse": test_sem_ordered(1);
    "sem_ordered_multi": test_sem_ordered_multi();
    "sem_protocol": test_sem_protocol();
    "sem_after_expiry": test_sem_after_expiry();
    "sem_timeout_holding": test_sem_timeout_holding();
    "retag_flow_busy": test_retag_flow_busy();
    "retag_hold": test_retag_hold();
    "chain_limit": test_chain_limit();
    "wdog_limit_lower": test_wdog_limit_lower();
    "reset_traffic": test_reset_traffic();
    "long": test_long();
    "regs": test_regs();
    "starvation": test_starvation();
    "parity_domain": test_parity_domain();
    "parity_head": test_parity_head();
    "parity_context": test_parity_context();
    "parity_sem": test_parity_sem();
    "parity_seq": test_parity_seq();
    "tail_error": test_tail_error();
    "flush_empty": test_flush_empty();
    "torture": test_torture();
    "expiry_storm": test_expiry_storm();
    "load_balance": test_load_balance();
    "stamp_guard": test_stamp_guard();
    "flush_release_window": test_flush_release_window();
    "flush_completion_window": test_flush_completion_window();
    default: run_murphi_test(found);
  endcase
endtask
