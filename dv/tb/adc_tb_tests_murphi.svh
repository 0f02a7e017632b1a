// Directed tests from the model-checking counterexamples

function automatic void only_threads(ref thread_mask_t mask, input int unsigned first, input int unsigned last);
  mask = '0;
  for (int t = first; t <= last; t++) mask[t] = 1'b1;
endfunction

task automatic write_enables(thread_mask_t mask);
  for (int w = 0; w < THREAD_WORDS; w++) reg_write(REG_THREAD_EN + 4 * w, 32'(mask >> (w * 32)));
endtask

function automatic completion_t retag_completion(adc_packet packet, int unsigned domain);
  completion_t cmp;
  cmp = plain_completion(packet, OP_ENQUEUE, 1);
  cmp.retag = 1;
  cmp.retag_domain = domain_t'(domain);
  return cmp;
endfunction

// C3: a head blocked by an older pending re-tag must not starve the mask.
// The watchdog is off while the three packets are dispatched and is then set to
// its minimum, so the younger head Y on thread 0 expires one cycle before W.
task automatic test_murphi_c3();
  thread_mask_t mask;
  adc_packet older;
  adc_packet moving;
  adc_packet blocked;
  int unsigned ids[3];
  int unsigned worst;
  directed_mode();
  cfg.auto_quar_release = 1;
  cfg.wdog_limit = 0;
  bring_up();
  set_limit(0);
  worst = 0;
  for (int round = 0; round < 3; round++) begin
    int unsigned a;
    int unsigned b;
    a = 130 + 2 * round;
    b = 131 + 2 * round;
    only_threads(mask, 1, NUM_THREADS - 1);
    write_enables(mask);
    ids[0] = env.source.push(CLASS_DATA, a);
    ids[1] = env.source.push(CLASS_DATA, a);
    hang_plan(ids[0]);
    wait_dispatch(ids[0], older);
    wait_dispatch(ids[1], moving);
    only_threads(mask, 0, 0);
    write_enables(mask);
    ids[2] = env.source.push(CLASS_DATA, b);
    hang_plan(ids[2]);
    wait_dispatch(ids[2], blocked);
    if (blocked.thread != 0) adc_tb_report::error("the blocked head did not land on thread 0");
    finish_after(moving, 0, retag_completion(moving, b));
    step(20);
    set_limit(3);
    wait_released(blocked, 2000);
    wait_released(moving, 2000);
    set_limit(0);
    if (!(older.first_record_cycle < moving.first_record_cycle && moving.first_record_cycle <= blocked.first_record_cycle))
      adc_tb_report::error($sformatf("round %0d: order %0d, %0d, %0d, expected W's drop, then X, then Y's drop", round,
                                     older.first_record_cycle, moving.first_record_cycle, blocked.first_record_cycle));
    if (moving.first_record_cycle - older.first_record_cycle > worst) worst = int'(moving.first_record_cycle - older.first_record_cycle);
    only_threads(mask, 0, NUM_THREADS - 1);
    write_enables(mask);
    step(100);
  end
  measure("c3_retag_after_old_head_cycles", $sformatf("%0d", worst));
  if (worst > 8) adc_tb_report::error($sformatf("re-tagged packet left %0d cycles after its old head", worst));
  set_limit(2000);
  finish_traffic();
endtask

// V2 and V3: a re-tag lands at B's tail while a new packet of B links
task automatic test_murphi_v2();
  directed_mode();
  bring_up();
  for (int offset = -4; offset <= 10; offset++) begin
    adc_packet resident;
    adc_packet moving;
    adc_packet newcomer;
    int unsigned a;
    int unsigned b;
    int unsigned id;
    cycle_t base;
    a = 1300 + 2 * (offset + 4);
    b = a + 1;
    id = env.source.push(CLASS_DATA, b);
    wait_dispatch(id, resident);
    id = env.source.push(CLASS_DATA, a);
    wait_dispatch(id, moving);
    step(4);
    base = cycle + 8;
    finish_at(moving, base + offset, retag_completion(moving, b));
    step(6);
    id = env.source.push(CLASS_DATA, b);
    wait_dispatch(id, newcomer);
    finish_after(newcomer, 2, plain_completion(newcomer, OP_ENQUEUE, 3));
    step(20);
    finish_after(resident, 0, plain_completion(resident, OP_ENQUEUE, 4));
    wait_released(newcomer, 2000);
    wait_released(moving, 2000);
    if (!(resident.first_record_cycle < moving.first_record_cycle && moving.first_record_cycle < newcomer.first_record_cycle))
      adc_tb_report::error($sformatf("offset %0d: B's order broken (%0d, %0d, %0d)", offset, resident.first_record_cycle,
                                     moving.first_record_cycle, newcomer.first_record_cycle));
  end
  finish_traffic();
endtask

// V4 and V11: the turn moves on from a head that has already passed
task automatic test_murphi_v4();
  int unsigned worst;
  directed_mode();
  cfg.auto_quar_release = 1;
  cfg.wdog_limit = 300;
  bring_up();
  worst = 0;
  for (int variant = 0; variant < 8; variant++) begin
    adc_packet first;
    adc_packet second;
    adc_packet third;
    action_t steps[$];
    int unsigned ids[3];
    int unsigned domain;
    cycle_t handover;
    domain = 1400 + variant;
    ids[0] = env.source.push(CLASS_DATA, domain);
    if (variant >= 2) hang_plan(ids[0]);
    wait_dispatch(ids[0], first);
    if (variant >= 2) step(100);
    ids[1] = env.source.push(CLASS_DATA, domain);
    ids[2] = env.source.push(CLASS_DATA, domain);
    steps.push_back(env.cluster.sem_action(ACT_REQUEST, 50, SEM_ORDERED));
    steps.push_back(env.cluster.sem_action(ACT_RELEASE, 50, SEM_ORDERED));
    steps.push_back(env.cluster.simple(ACT_COMPLETE));
    env.cluster.plan(ids[2], steps);
    wait_dispatch(ids[1], second);
    wait_dispatch(ids[2], third);
    steps.delete();
    if (variant < 2) begin
      // V4: the second thread skips, then the head completes
      steps.push_back(env.cluster.simple(ACT_SKIP));
      steps.push_back(env.cluster.wait_action(250));
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      env.cluster.give(second.thread, steps);
      step(10);
      finish_after(first, variant, plain_completion(first, OP_ENQUEUE, 1));
      wait_released(first);
      handover = first.first_record_cycle;
    end else begin
      // V11: the second thread skips around the cycle the head's drop leaves
      while (!first.timed_out) step();
      step(variant - 2);
      steps.push_back(env.cluster.simple(ACT_SKIP));
      steps.push_back(env.cluster.wait_action(50));
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      env.cluster.give(second.thread, steps);
      wait_released(first);
      handover = (second.pass_cycle > first.first_record_cycle) ? second.pass_cycle : first.first_record_cycle;
      while (second.pass_cycle < 0) step();
      handover = (second.pass_cycle > first.first_record_cycle) ? second.pass_cycle : first.first_record_cycle;
    end
    wait_released(third, 2000);
    if (env.semchk.grant_cycle[third.thread] - handover > worst) worst = int'(env.semchk.grant_cycle[third.thread] - handover);
    while (second.handshake_cycle < 0) step();
    if (env.semchk.grant_cycle[third.thread] >= second.handshake_cycle)
      adc_tb_report::error($sformatf("variant %0d: %s got its ordered grant only after %s completed", variant, third.name(), second.name()));
    wait_released(second, 2000);
  end
  measure("turn_handover_grant_cycles", $sformatf("%0d", worst));
  if (worst > 12) adc_tb_report::error($sformatf("ordered grant came %0d cycles after the turn reached a passed thread", worst));
  finish_traffic();
endtask

// V5: a stale request from an expired thread arrives after the thread is reused
task automatic test_murphi_v5();
  thread_mask_t mask;
  adc_packet hung;
  adc_packet reused;
  action_t steps[$];
  int unsigned id;
  directed_mode();
  cfg.auto_quar_release = 0;
  cfg.wdog_limit = 80;
  bring_up();
  only_threads(mask, 7, 7);
  write_enables(mask);
  id = env.source.push(CLASS_DATA, 1500);
  hang_plan(id);
  wait_dispatch(id, hung);
  while (!hung.timed_out) step();
  env.cluster.send_completion(hung.thread[THREAD_W-1], plain_completion(hung, OP_ENQUEUE, 1), cycle + 2);
  wait_released(hung);
  id = env.source.push(CLASS_DATA, 1501);
  steps.push_back(env.cluster.wait_action(60));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  wait_dispatch(id, reused);
  if (reused.thread != hung.thread) adc_tb_report::error("the thread was not reused");
  env.cluster.raw_request(hung.thread, hung.seq, 51, SEM_ORDERED);
  wait_released(reused);
  only_threads(mask, 0, NUM_THREADS - 1);
  write_enables(mask);
  finish_traffic();
  if (env.semchk.grants_error[GNT_ERR_THREAD] != 1 || env.semchk.grants_ok != 0)
    adc_tb_report::error($sformatf("stale request: %0d GNT_ERR_THREAD and %0d GNT_OK grants, expected 1 and 0",
                                   env.semchk.grants_error[GNT_ERR_THREAD], env.semchk.grants_ok));
endtask

// V6: a re-tag into B while B's hung head leaves and a new packet links
task automatic test_murphi_v6();
  directed_mode();
  cfg.auto_quar_release = 1;
  cfg.wdog_limit = 100;
  bring_up();
  for (int offset = -6; offset <= 6; offset++) begin
    adc_packet hung;
    adc_packet moving;
    adc_packet blocker;
    adc_packet newcomer;
    int unsigned a;
    int unsigned b;
    int unsigned ids[3];
    cycle_t expiry;
    a = 1600 + 2 * (offset + 6);
    b = a + 1;
    ids[0] = env.source.push(CLASS_DATA, b);
    ids[1] = env.source.push(CLASS_DATA, a);
    ids[2] = env.source.push(CLASS_DATA, a);
    hang_plan(ids[0]);
    wait_dispatch(ids[0], hung);
    wait_dispatch(ids[1], blocker);
    wait_dispatch(ids[2], moving);
    expiry = hung.dispatch_cycle + 100;
    finish_after(blocker, 0, plain_completion(blocker, OP_ENQUEUE, 2));
    finish_at(moving, expiry + offset, retag_completion(moving, b));
    while (cycle < expiry + offset - 4) step();
    begin
      int unsigned id;
      id = env.source.push(CLASS_DATA, b);
      quick_plan(id, 3);
      wait_dispatch(id, newcomer);
    end
    wait_released(newcomer, 2000);
    wait_released(moving, 2000);
    if (!(hung.first_record_cycle <= moving.first_record_cycle && moving.first_record_cycle < newcomer.first_record_cycle))
      adc_tb_report::error($sformatf("offset %0d: order %0d, %0d, %0d, expected Q's drop, X, Z", offset, hung.first_record_cycle,
                                     moving.first_record_cycle, newcomer.first_record_cycle));
  end
  finish_traffic();
endtask

// V8: an expired packet waits for an older packet re-tagged into its domain
task automatic test_murphi_v8();
  directed_mode();
  cfg.auto_quar_release = 1;
  cfg.wdog_limit = 120;
  bring_up();
  for (int round = 0; round < 3; round++) begin
    adc_packet first;
    adc_packet moving;
    adc_packet hung;
    int unsigned a;
    int unsigned b;
    int unsigned ids[3];
    a = 1700 + 2 * round;
    b = a + 1;
    ids[0] = env.source.push(CLASS_DATA, b);
    ids[1] = env.source.push(CLASS_DATA, b);
    ids[2] = env.source.push(CLASS_DATA, a);
    hang_plan(ids[2]);
    wait_dispatch(ids[0], first);
    wait_dispatch(ids[1], moving);
    wait_dispatch(ids[2], hung);
    finish_after(moving, 5 + round, retag_completion(moving, a));
    finish_at(first, hung.dispatch_cycle + 120 + 30 * round, plain_completion(first, OP_ENQUEUE, 1));
    wait_released(hung, 2000);
    wait_released(moving, 2000);
    if (hung.first_record_cycle < moving.first_record_cycle)
      adc_tb_report::error($sformatf("round %0d: %s left before the older re-tagged %s", round, hung.name(), moving.name()));
  end
  finish_traffic();
endtask

task automatic run_murphi_test(output bit found);
  found = 1;
  case (test_name)
    "murphi_c3_blocked_head": test_murphi_c3();
    "murphi_v2_retag_tail_link": test_murphi_v2();
    "murphi_v4_turn_handover": test_murphi_v4();
    "murphi_v5_stale_request": test_murphi_v5();
    "murphi_v6_retag_expired_head": test_murphi_v6();
    "murphi_v8_retag_hold_expiry": test_murphi_v8();
    default: found = 0;
  endcase
endtask
