// Tests of events that meet in one cycle: turns around a link, four thread ends, reset

// Cycles from the later of a request and its predecessor's pass to the grant. The unit
// grants a free semaphore five cycles after a request with the turn, and a turn handed on
// by a pass adds the tracker's turn step and the join, so this leaves ample room while
// staying far below any watchdog limit.
localparam int unsigned TURN_GRANT_BOUND = 24;

// A thread program replaced by the test: the thread stops waiting and completes in `at`
task automatic complete_instead(adc_packet packet, cycle_t at, completion_t cmp);
  action_t steps[$];
  env.cluster.ctx[packet.thread].steps.delete();
  env.cluster.ctx[packet.thread].block = BLOCK_NONE;
  env.cluster.ctx[packet.thread].cmp = cmp;
  steps.push_back(env.cluster.complete_at(at));
  env.cluster.give(packet.thread, steps);
endtask

function automatic bit holds(adc_packet packet, sem_t sem);
  foreach (env.cluster.ctx[packet.thread].held[i])
    if (env.cluster.ctx[packet.thread].held[i] == sem) return 1;
  return 0;
endfunction

task automatic wait_held(adc_packet packet, sem_t sem, int unsigned limit = 400);
  cycle_t start;
  start = cycle;
  while (!holds(packet, sem)) begin
    if (cycle - start > limit) begin
      finish_test($sformatf("%s was not granted semaphore %0d within %0d cycles", packet.name(), sem, limit));
      return;
    end
    step();
  end
endtask

// Cycles from a descriptor push to its dispatch with the engine idle
task automatic dispatch_lead(int unsigned domain, output cycle_t lead);
  adc_packet packet;
  cycle_t pushed;
  int unsigned id;
  pushed = cycle;
  id = env.source.push(CLASS_DATA, domain);
  wait_dispatch(id, packet);
  lead = packet.dispatch_cycle - pushed;
  finish_after(packet, 0, plain_completion(packet, OP_ENQUEUE, 0));
  wait_released(packet);
  step(8);
endtask

// Ordered request at once from a new thread whose predecessor passes around its link.
// Variant 0: the head holds the semaphore and completes. Variant 1: the head released it
// and skips. The pass is swept from ten cycles before the new dispatch to three after, which
// takes in the link's check and write cycles four and three cycles before the dispatch.
task automatic test_sem_turn_link();
  cycle_t lead;
  int unsigned worst;
  bit covered[2][int];
  directed_mode();
  bring_up();
  dispatch_lead(NUM_DOMAINS - 1, lead);
  measure("sem_turn_link_dispatch_lead", $sformatf("%0d", lead));
  worst = 0;
  for (int variant = 0; variant < 2; variant++)
    for (int offset = -10; offset <= 3; offset++) begin
      adc_packet head;
      adc_packet next;
      action_t steps[$];
      int unsigned domain;
      int unsigned id;
      sem_t sem;
      cycle_t pass_at;
      cycle_t push_at;
      cycle_t pass_seen;
      cycle_t req_at;
      cycle_t gnt_at;
      cycle_t start;
      domain = 64 + variant * 16 + (offset + 10);
      sem = sem_t'(1 + (offset + 10) % (NUM_SEMS - 1));

      // Head of the domain takes the semaphore in order
      id = env.source.push(CLASS_DATA, domain);
      wait_dispatch(id, head);
      steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem, SEM_ORDERED));
      env.cluster.give(head.thread, steps);
      wait_held(head, sem);
      if (variant == 1) begin
        steps.delete();
        steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem, SEM_ORDERED));
        env.cluster.give(head.thread, steps);
        while (env.cluster.ctx[head.thread].steps.size() != 0) step();
      end

      // The new thread asks for the same semaphore in order as soon as it runs
      pass_at = cycle + lead + 16;
      push_at = pass_at - offset - lead;
      if (variant == 0) finish_at(head, pass_at, plain_completion(head, OP_ENQUEUE, 1));
      pass_seen = -1;
      req_at = -1;
      gnt_at = -1;
      next = null;
      id = 0;
      start = cycle;
      while (gnt_at < 0) begin
        if (cycle == push_at) begin
          id = env.source.push(CLASS_DATA, domain);
          steps.delete();
          steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem, SEM_ORDERED));
          steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem, SEM_ORDERED));
          steps.push_back(env.cluster.simple(ACT_COMPLETE));
          env.cluster.plan(id, steps);
        end

        // A skip queued now is taken two cycles later
        if (variant == 1 && cycle == pass_at - 2) env.cluster.raw_release(head.thread, head.seq, sem, SEM_SKIP);
        step();
        if (variant == 1 && vif.sem_rel_valid && vif.sem_rel_ready && vif.sem_rel_data.thread == head.thread &&
            vif.sem_rel_data.op == SEM_SKIP)
          pass_seen = cycle;
        if (variant == 0 && head.cmp_seen) pass_seen = head.cmp_cycle;
        if (next == null && id != 0 && env.model.by_id.exists(id) && env.model.by_id[id].dispatched) next = env.model.by_id[id];
        if (next != null && vif.sem_req_valid && vif.sem_req_ready && vif.sem_req_data.thread == next.thread && req_at < 0)
          req_at = cycle;
        if (next != null && vif.sem_gnt_valid && vif.sem_gnt_data.thread == next.thread) begin
          gnt_at = cycle;
          if (vif.sem_gnt_data.status != GNT_OK)
            adc_tb_report::error($sformatf("ordered request of %s answered with %s", next.name(), vif.sem_gnt_data.status.name()));
        end
        if (cycle - start > 400) begin
          finish_test($sformatf("variant %0d offset %0d: no grant to the new thread of domain %0d within 400 cycles", variant, offset, domain));
          return;
        end
      end

      if (pass_seen < 0 || req_at < 0) begin
        adc_tb_report::error($sformatf("variant %0d offset %0d: pass or request not seen", variant, offset));
      end else begin
        int unsigned wait_cycles;
        cycle_t from;
        from = (req_at > pass_seen) ? req_at : pass_seen;
        wait_cycles = int'(gnt_at - from);
        if (wait_cycles > worst) worst = wait_cycles;
        covered[variant][int'(pass_seen - next.dispatch_cycle)] = 1;
        if (req_at != next.dispatch_cycle + 1)
          adc_tb_report::error($sformatf("%s made its request %0d cycles after its dispatch, not in the next cycle",
                                         next.name(), req_at - next.dispatch_cycle));
        if (wait_cycles > TURN_GRANT_BOUND)
          adc_tb_report::error($sformatf("variant %0d offset %0d: grant to %s came %0d cycles after the pass and the request",
                                         variant, offset, next.name(), wait_cycles));
      end
      if (variant == 1) finish_after(head, 0, plain_completion(head, OP_ENQUEUE, 2));
      wait_released(head);
      wait_released(next);
      step(8);
    end

  // Every intended pass cycle relative to the dispatch was met
  for (int variant = 0; variant < 2; variant++)
    for (int offset = -10; offset <= 3; offset++)
      if (!covered[variant].exists(offset))
        adc_tb_report::error($sformatf("variant %0d: no pass %0d cycles from the new dispatch", variant, offset));
  measure("sem_turn_link_grant_wait_max", $sformatf("%0d", worst));
  finish_traffic();
  if (env.semchk.ordered_grants != 4 * 14)
    adc_tb_report::error($sformatf("%0d ordered grants, expected %0d", env.semchk.ordered_grants, 4 * 14));
endtask

// Four thread ends in one cycle: completions on both ports, an expiry and a flush revoke,
// each thread holding or waiting for a semaphore, with waiters behind them
`ifndef ADC_TB_NETLIST
function automatic bit four_ends_now();
  for (int s = 0; s < END_SLOTS; s++)
    if (!tb_top.u_dut.u_sem.thread_end_i[s].valid) return 0;
  return 1;
endfunction
`else
function automatic bit four_ends_now();
  return 0;
endfunction
`endif

int unsigned four_end_cycles;
int unsigned four_ends_domain = 150;

// Domains of the threads around the flush, kept clear of the flushed ones
function automatic int unsigned next_plain_domain();
  four_ends_domain = (four_ends_domain + 1 >= NUM_DOMAINS) ? 150 : four_ends_domain + 1;
  return four_ends_domain;
endfunction

task automatic watch_four_ends();
  forever begin
    @(tick);
    if (vif.rst_ni && four_ends_now()) begin
      four_end_cycles++;
      adc_tb_report::note("four thread ends reach the semaphore unit in one cycle");
    end
  end
endtask

task automatic four_ends_trial(int unsigned trial, int unsigned limit, int trigger_lead, output cycle_t record_lead);
  adc_packet expirer;
  adc_packet revoked;
  adc_packet ender[2];
  adc_packet waiter[3];
  adc_packet trigger;
  adc_packet spare[$];
  action_t steps[$];
  int unsigned flush_domain;
  int unsigned id;
  int unsigned trigger_id;
  cycle_t expiry;
  cycle_t trigger_push;
  sem_t sems[3];
  flush_domain = 100 + trial;
  foreach (sems[i]) sems[i] = sem_t'((3 * trial + i) % NUM_SEMS);

  // The thread that expires is dispatched first, so it is the first to become due
  id = env.source.push(CLASS_DATA, next_plain_domain());
  wait_dispatch(id, expirer);
  expiry = expirer.dispatch_cycle + limit;
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sems[0], SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.give(expirer.thread, steps);

  id = env.source.push(CLASS_DATA, flush_domain);
  wait_dispatch(id, revoked);
  steps.delete();
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sems[1], SEM_UNORDERED));
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.give(revoked.thread, steps);

  // One thread of each completion port
  ender = '{null, null};
  while (ender[0] == null || ender[1] == null) begin
    int unsigned ids[$];
    for (int i = 0; i < 4; i++) ids.push_back(env.source.push(CLASS_DATA, next_plain_domain()));
    foreach (ids[i]) begin
      adc_packet packet;
      wait_dispatch(ids[i], packet);
      if (ender[packet.thread[THREAD_W-1]] == null) ender[packet.thread[THREAD_W-1]] = packet;
      else spare.push_back(packet);
    end
  end
  foreach (spare[i]) finish_after(spare[i], 0, plain_completion(spare[i], OP_DROP, 0));
  wait_held(expirer, sems[0]);
  wait_held(revoked, sems[1]);
  steps.delete();
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sems[2], SEM_UNORDERED));
  env.cluster.give(ender[0].thread, steps);
  wait_held(ender[0], sems[2]);
  steps.delete();
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sems[0], SEM_UNORDERED));
  env.cluster.give(ender[1].thread, steps);

  // Waiters that take each semaphore once it is freed
  foreach (waiter[i]) begin
    id = env.source.push(CLASS_DATA, next_plain_domain());
    wait_dispatch(id, waiter[i]);
    steps.delete();
    steps.push_back(env.cluster.sem_action(ACT_REQUEST, sems[i], SEM_UNORDERED));
    steps.push_back(env.cluster.sem_action(ACT_RELEASE, sems[i], SEM_UNORDERED));
    steps.push_back(env.cluster.simple(ACT_COMPLETE));
    env.cluster.give(waiter[i].thread, steps);
  end
  step(12);
  if (cycle + trigger_lead + 8 > expiry) begin
    finish_test($sformatf("trial %0d: set-up ran to cycle %0d, too late for the expiry in %0d", trial, cycle, expiry));
    return;
  end

  // Both completions land in the expiry cycle; the flush is started so that its revoke
  // comes near them
  complete_instead(ender[0], expiry, plain_completion(ender[0], OP_ENQUEUE, 3));
  complete_instead(ender[1], expiry, plain_completion(ender[1], OP_ENQUEUE, 4));
  env.model.flush_domain[flush_domain] = 1;
  if (!flip_domain_entry(flush_domain)) begin
    finish_test("parity injection path not given");
    return;
  end
  trigger_push = expiry - trigger_lead;
  while (cycle < trigger_push) step();
  trigger_push = cycle;
  trigger_id = env.source.push(CLASS_DATA, flush_domain);
  quick_plan(trigger_id, 3);
  wait_dispatch(trigger_id, trigger, 3000);
  env.model.log_exact(ERR_PARITY_DOMAIN, trigger.thread, flush_domain);
  env.model.log_exact(ERR_FLUSH, trigger.thread, flush_domain);

  wait_released(revoked, 3000);
  wait_released(expirer, 3000);
  foreach (ender[i]) wait_released(ender[i], 3000);
  foreach (waiter[i]) wait_released(waiter[i], 3000);
  wait_released(trigger, 3000);
  if (!revoked.flushed) adc_tb_report::error($sformatf("trial %0d: %s was not flushed", trial, revoked.name()));
  if (!expirer.timed_out || expirer.expiry_cycle != expiry)
    adc_tb_report::error($sformatf("trial %0d: %s did not expire in cycle %0d", trial, expirer.name(), expiry));
  foreach (ender[i])
    if (!ender[i].cmp_seen || ender[i].cmp_cycle != expiry)
      adc_tb_report::error($sformatf("trial %0d: %s did not complete in cycle %0d", trial, ender[i].name(), expiry));
  record_lead = revoked.first_record_cycle - trigger_push;
  measure($sformatf("four_ends_trial%0d_revoke_record_minus_expiry", trial), $sformatf("%0d", revoked.first_record_cycle - expiry));
  step(80);
endtask

task automatic test_sem_four_ends();
  int unsigned limit;
  cycle_t lead;
  cycle_t ignored;
  int unsigned trials;
  directed_mode();
  limit = 600;
  cfg.wdog_limit = limit;
  bring_up();
  four_end_cycles = 0;
  fork
    watch_four_ends();
  join_none

  // The first trial starts its flush early and gives the cycles from the trigger to the
  // revoked thread's drop; the others sweep the trigger around that lead
  four_ends_trial(0, limit, 200, lead);
  measure("four_ends_trigger_to_drop", $sformatf("%0d", lead));
  trials = 1;
  for (int shift = -6; shift <= 6; shift++) begin
    four_ends_trial(trials, limit, int'(lead) + shift, ignored);
    trials++;
  end
  measure("four_ends_cycles", $sformatf("%0d", four_end_cycles));
`ifdef ADC_TB_NETLIST
  adc_tb_report::error("the four-ends check needs the semaphore unit's end port, which a netlist does not keep");
`else
  if (four_end_cycles == 0) adc_tb_report::error("no cycle brought four thread ends to the semaphore unit");
`endif
  finish_traffic();

  // Neither the expired nor the revoked thread ever releases its semaphore, so each trial
  // revokes two, whatever the cycle of the flush's revoke
  reg_expect(REG_CNT_ERR + 4 * ERR_SEM_REVOKE, 2 * trials, "CNT_ERR semaphore revokes");
endtask

// Reset with at least half the threads busy and every port active in the cycles before
// it, registers written just before, then the reset values read during initialization
function automatic void note_ports(ref cycle_t seen[11]);
  bit active[11];
  active = '{vif.s_data_tvalid, vif.s_ctrl_tvalid, vif.s_tmr_tvalid, vif.dsp_valid, vif.cmp0_valid, vif.cmp1_valid,
             vif.sem_req_valid, vif.sem_rel_valid, vif.sem_gnt_valid, vif.m_enq_tvalid, vif.apb_psel};
  foreach (active[p]) if (active[p]) seen[p] = cycle;
endfunction

task automatic test_reset_every_port();
  string port_names[11];
  port_names = '{"data", "control", "timer", "dispatch", "completion 0", "completion 1", "semaphore request",
                 "semaphore release", "grant", "record", "APB"};
  cfg.packets = 6000;
  cfg.domain_hi = 63;
  cfg.data_weight = 60;
  cfg.ctrl_weight = 20;
  cfg.timer_weight = 20;
  cfg.run_min = 20;
  cfg.run_max = 300;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 63;
  cfg.copies_pct = 20;
  cfg.sem_pct = 40;
  cfg.tready_pct = 80;
  cfg.gnt_ready_pct = 80;
  cfg.hang_pct = 2;
  cfg.wdog_limit = 2000;
  bring_up();
  for (int round = 0; round < 3; round++) begin
    cycle_t seen[11];
    cycle_t start;
    logic [APB_DATA_W-1:0] data;
    int unsigned busy;
    bit ready;
    foreach (seen[p]) seen[p] = -1000;
    start = cycle;
    ready = 0;
    while (!ready) begin
      // Register traffic of its own: the starvation limit and the interrupt enables,
      // which the reset must bring back
      if (env.apb.idle() && chance(30)) begin
        if (chance(50)) void'(env.apb.post(1, REG_STARVE_LIMIT, 32'($urandom_range(20, 1))));
        else void'(env.apb.post(1, REG_IRQ_ENABLE, 32'h1_FFFF));
      end
      step();
      note_ports(seen);
      busy = busy_count();
      ready = busy >= NUM_THREADS / 2 && cycle - start > 200;
      foreach (seen[p]) if (cycle - seen[p] > 16) ready = 0;
      if (cycle - start > 40000) begin
        string missing;
        missing = "";
        foreach (seen[p]) if (cycle - seen[p] > 16) missing = {missing, " ", port_names[p]};
        finish_test($sformatf("round %0d: %0d threads busy, ports idle in the last 16 cycles:%s", round, busy, missing));
        return;
      end
    end
    measure($sformatf("reset%0d_busy_threads", round), $sformatf("%0d", busy));
    measure($sformatf("reset%0d_apb_busy", round), env.apb.idle() ? "0" : "1");
    reset_dut($urandom_range(6, 1));

    // Reset values while the domain table initializes
    if (vif.irq) adc_tb_report::error("irq_o high after reset");
    reg_expect(REG_STATUS, 0, "STATUS during initialization");
    reg_expect(REG_CTRL, 1, "CTRL after reset");
    reg_expect(REG_STARVE_LIMIT, 8, "STARVE_LIMIT after reset");
    reg_expect(REG_WDOG_LIMIT, 32'h1_0000, "WDOG_LIMIT after reset");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    reg_expect(REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS after reset");
    reg_expect(REG_ERRLOG_DATA, 0, "ERRLOG_DATA after reset");
    reg_expect(REG_THREADS, 32'(NUM_THREADS) << 16, "THREADS after reset");
    reg_expect(REG_QUAR_COUNT, 0, "QUAR_COUNT after reset");
    reg_expect(REG_CNT_DISPATCH, 0, "CNT_DISPATCH_DATA after reset");
    reg_expect(REG_CNT_REC, 0, "CNT_REC_ENQUEUE after reset");
    reg_expect(REG_CNT_SEM_GRANT, 0, "CNT_SEM_GRANT after reset");
    for (int k = 0; k < ERR_KINDS; k++) reg_expect(REG_CNT_ERR + 4 * k, 0, $sformatf("CNT_ERR kind %0d after reset", k));
    if (env.init_cycles > 64 && cycle >= env.ready_allowed_cycle)
      adc_tb_report::error("the reset values were read after initialization had ended");
    set_limit(cfg.wdog_limit);
    wait_init();
  end
  finish_traffic();
endtask

// Error log filled past its 32 entries with the reader stopped. The first 32 events stay in
// order, later ones are counted and dropped with OVERFLOW set, and each pop makes room for
// one more. The events are wrong-port completions of running threads, spaced so that their
// order in the log is their handshake order.
localparam int unsigned LOG_DEPTH = 32;

function automatic logic [APB_DATA_W-1:0] log_word(adc_packet packet);
  return {4'(ERR_WRONG_PORT), 4'b0, 8'(packet.thread), 16'(packet.domain())};
endfunction

task automatic wrong_port_events(adc_packet runners[$], int unsigned count, ref adc_packet sent[$]);
  for (int i = 0; i < count; i++) begin
    adc_packet packet;
    packet = runners[sent.size() % runners.size()];
    env.cluster.send_completion(!packet.thread[THREAD_W-1], plain_completion(packet, OP_ENQUEUE, 0), cycle + 1);
    sent.push_back(packet);
    step(8);
  end
  step(16);
endtask

task automatic read_log_entries(int unsigned count, adc_packet expected[$], string label);
  for (int i = 0; i < count; i++) begin
    logic [APB_DATA_W-1:0] data;
    err_log_t entry;
    reg_read(REG_ERRLOG_DATA, data);
    if (data !== log_word(expected[i]))
      adc_tb_report::error($sformatf("%s: log entry %0d reads %h, expected %h (%s)", label, i, data, log_word(expected[i]),
                                     expected[i].name()));
    entry.kind = err_kind_e'(data[31:28]);
    entry.reserved = data[27:24];
    entry.thread = thread_t'(data[23:16]);
    entry.aux = data[15:0];
    env.model.on_log_entry(entry, cycle);
    reg_write(REG_ERRLOG_POP, 0);
  end
endtask

task automatic test_errlog_full();
  adc_packet runners[$];
  adc_packet sent[$];
  adc_packet kept[$];
  logic [APB_DATA_W-1:0] overflow_irq;
  directed_mode();
  cfg.check_log = 0;
  bring_up();
  for (int i = 0; i < 8; i++) fill_domain(40 + i, 1, runners);
  reg_expect(REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS before the events");
  overflow_irq = (32'h1 << ERR_WRONG_PORT) | (32'h1 << 16);

  // Forty events into an empty log: 32 stay, 8 are dropped
  wrong_port_events(runners, LOG_DEPTH + 8, sent);
  reg_expect(REG_ERRLOG_STATUS, 32'h100 | LOG_DEPTH, "ERRLOG_STATUS after 40 events");
  reg_expect(REG_CNT_ERR + 4 * ERR_WRONG_PORT, LOG_DEPTH + 8, "CNT_ERR wrong port after 40 events");
  reg_expect(REG_IRQ_STATUS, overflow_irq, "IRQ_STATUS after the overflow");

  // Two pops make room for two of the next three events
  for (int i = 0; i < 2; i++) kept.push_back(sent[i]);
  read_log_entries(2, kept, "first two");
  reg_expect(REG_ERRLOG_STATUS, 32'h100 | (LOG_DEPTH - 2), "ERRLOG_STATUS after two pops");
  wrong_port_events(runners, 3, sent);
  reg_expect(REG_ERRLOG_STATUS, 32'h100 | LOG_DEPTH, "ERRLOG_STATUS after three more events");
  kept.delete();
  for (int i = 2; i < LOG_DEPTH; i++) kept.push_back(sent[i]);
  kept.push_back(sent[LOG_DEPTH + 8]);
  kept.push_back(sent[LOG_DEPTH + 9]);
  read_log_entries(LOG_DEPTH, kept, "full log");

  // Empty log: DATA reads 0, a pop does nothing, OVERFLOW stays until cleared
  reg_expect(REG_ERRLOG_STATUS, 32'h100, "ERRLOG_STATUS with the log read out");
  reg_expect(REG_ERRLOG_DATA, 0, "ERRLOG_DATA of the empty log");
  reg_write(REG_ERRLOG_POP, 0);
  reg_write(REG_ERRLOG_STATUS, 32'h100);
  reg_expect(REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS after OVERFLOW was cleared");
  reg_write(REG_IRQ_STATUS, overflow_irq);
  reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing");

  // The nine dropped events are the only ones the model still holds
  kept.delete();
  for (int i = LOG_DEPTH; i < LOG_DEPTH + 8; i++) kept.push_back(sent[i]);
  kept.push_back(sent[LOG_DEPTH + 10]);
  foreach (kept[i]) begin
    int found;
    err_log_t entry;
    entry.kind = ERR_WRONG_PORT;
    entry.reserved = '0;
    entry.thread = kept[i].thread;
    entry.aux = 16'(kept[i].domain());
    found = -1;
    foreach (env.model.log_expected[j]) if (found < 0 && env.model.log_expected[j].fits(entry)) found = j;
    if (found < 0) adc_tb_report::error($sformatf("dropped event of %s is not among the unread events", kept[i].name()));
    else env.model.log_expected.delete(found);
  end
  if (env.model.log_expected.size() != 0)
    adc_tb_report::error($sformatf("%0d unread events besides the 9 dropped", env.model.log_expected.size()));
  measure("errlog_entries_read", $sformatf("%0d", env.model.log_read));
  foreach (runners[i]) finish_after(runners[i], 0, plain_completion(runners[i], OP_ENQUEUE, 1));
  finish_traffic();
endtask
