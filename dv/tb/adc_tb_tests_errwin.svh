// Error events of many kinds close together, into a log that is not read while they come

localparam int unsigned MIX_LIMIT = 300;
localparam int unsigned MIX_STRAYS = 80;
localparam int unsigned MIX_RELEASES = 6;

typedef enum {
  STRAY_WRONG_PORT,
  STRAY_UNKNOWN,
  STRAY_REQUEST,
  STRAY_RELEASE
} stray_kind_e;

typedef struct {
  cycle_t      at;
  stray_kind_e kind;
} stray_t;

int unsigned timed_events;

// Events of the reference model with a port cause go to the register model at their event
// cycle. In these tests every event must have one kind, one AUX and a source.
function automatic void take_timed_events();
  while (env.model.log_timed.size() != 0) begin
    adc_log_entry entry;
    entry = env.model.log_timed.pop_front();
    if (!entry.exact()) begin
      adc_tb_report::error($sformatf("error event %s from cycle %0d has no exact entry or no event cycle", entry.name(), entry.cycle));
      continue;
    end
    reg_model.add_event(entry.event_cycle(), entry.word(), entry.source);
    timed_events++;
  end
endfunction

// Completion of a hung thread, shown in cycle `at`
function automatic void complete_hung_at(adc_packet packet, cycle_t at, completion_t cmp);
  action_t steps[$];
  env.cluster.ctx[packet.thread].steps.delete();
  env.cluster.ctx[packet.thread].block = BLOCK_NONE;
  env.cluster.ctx[packet.thread].cmp = cmp;
  steps.push_back(env.cluster.complete_at(at));
  env.cluster.give(packet.thread, steps);
endfunction

// Sequence number whose stamp differs from the one the tracker holds for the thread
function automatic seq_t stale_seq(thread_t thread);
  seq_t seq;
  seq = $urandom();
  if (env.model.by_thread[thread] != null && seq[STAMP_W-1:0] == env.model.by_thread[thread].seq[STAMP_W-1:0]) seq[0] = !seq[0];
  return seq;
endfunction

function automatic void send_stray(stray_kind_e kind);
  thread_t thread;
  completion_t cmp;
  thread = thread_t'($urandom_range(NUM_THREADS - 1, 0));
  case (kind)
    STRAY_WRONG_PORT, STRAY_UNKNOWN: begin
      cmp = stray_completion(thread);
      cmp.seq = stale_seq(thread);
      env.cluster.send_completion((kind == STRAY_UNKNOWN) ? thread[THREAD_W-1] : !thread[THREAD_W-1], cmp, cycle + 1);
    end
    STRAY_REQUEST: env.cluster.raw_request(thread, stale_seq(thread), sem_t'($urandom_range(NUM_SEMS - 1, 0)), sem_mode_e'($urandom_range(1, 0)));
    STRAY_RELEASE: env.cluster.raw_release(thread, stale_seq(thread), sem_t'($urandom_range(NUM_SEMS - 1, 0)), sem_op_e'($urandom_range(1, 0)));
  endcase
endfunction

// Pops, status reads and interrupt clears while the events come, each checked on its own
function automatic adc_apb_txn background_txn();
  int unsigned pick;
  pick = $urandom_range(9, 0);
  if (pick < 5) return make_txn(1, REG_ERRLOG_POP, $urandom(), 4'($urandom_range(15, 0)), $urandom_range(6, 0));
  if (pick < 7) return make_txn(0, REG_ERRLOG_STATUS, 0, '1, $urandom_range(6, 0));
  if (pick < 8) return make_txn(0, REG_ERRLOG_DATA, 0, '1, $urandom_range(6, 0));
  return make_txn(1, REG_IRQ_STATUS, $urandom(), '1, $urandom_range(6, 0));
endfunction

// A mix of wrong-port, unknown, malformed and late completions, expiries, requests and
// releases of threads that are not running, and releases of semaphores that are not held,
// at random spacing. Threads of group A hang and expire during the burst and then send a
// late completion. Threads of group B run through the burst, release semaphores they do
// not hold, and complete, some with a malformed outcome, before the watchdog would take
// them. Only the background transfers touch the log until the end, where every kept entry,
// the counters and the number of dropped events are read.
task automatic test_errlog_mix();
  adc_packet expiring[$];
  adc_packet running[$];
  int unsigned ids[$];
  stray_t strays[$];
  cycle_t releases[$];
  cycle_t start;
  cycle_t finish;
  adc_apb_txn background;
  int unsigned group_a;
  int unsigned group_b;
  int unsigned late_sent;
  int unsigned popped;
  int unsigned counted;
  int unsigned dropped;
  int unsigned left;
  bit late_planned[NUM_THREADS];

  regs_bring_up();
  cfg.auto_quar_release = 0;
  cfg.duplicate_pct = 0;
  cfg.unknown_pct = 0;
  env.model.keep_timed = 1;
  timed_events = 0;
  group_a = (NUM_THREADS >= 64) ? 12 : NUM_THREADS / 4;
  group_b = (NUM_THREADS >= 64) ? 16 : NUM_THREADS / 2;
  reg_rw(1, REG_WDOG_LIMIT, MIX_LIMIT, "watchdog limit");
  reg_rw(1, REG_IRQ_ENABLE, 32'h1_FFFF, "every interrupt enabled");

  // Group A dispatched over most of a limit, so that its expiries spread over the burst
  for (int i = 0; i < int'(group_a); i++) begin
    int unsigned id;
    adc_packet packet;
    id = env.source.push(CLASS_DATA, 200 + i);
    hang_plan(id);
    wait_dispatch(id, packet);
    expiring.push_back(packet);
    reg_step($urandom_range(2 * MIX_LIMIT / (3 * group_a), 4));
  end

  // Group B well behind the last of A, then the burst from the cycle after its dispatches
  reg_step(30);
  for (int i = 0; i < int'(group_b); i++) begin
    ids.push_back(env.source.push(class_e'($urandom_range(2, 0)), 220 + i));
    hang_plan(ids[i]);
  end
  foreach (ids[i]) begin
    adc_packet packet;
    wait_dispatch(ids[i], packet);
    running.push_back(packet);
  end
  start = cycle + 4;
  finish = running[0].dispatch_cycle + MIX_LIMIT - 20;
  if (expiring[$].dispatch_cycle + MIX_LIMIT > finish)
    adc_tb_report::error($sformatf("the last expiry falls in cycle %0d, after the burst ends in %0d",
                                   expiring[$].dispatch_cycle + MIX_LIMIT, finish));

  // Outcomes of group B and its releases of semaphores it does not hold
  foreach (running[i]) begin
    completion_t cmp;
    cycle_t at;
    at = $urandom_range(int'(finish - start), 40) + start;
    cmp = plain_completion(running[i], OP_ENQUEUE, $urandom_range(cfg.num_queues() - 1, 0));
    if (i % 2 == 0) cmp = env.cluster.malformed(cmp);
    complete_hung_at(running[i], at, cmp);
  end
  for (int i = 0; i < MIX_RELEASES; i++) releases.push_back(start + $urandom_range(30, 1));

  // Stray messages at random cycles of the burst, often several in one cycle
  for (int i = 0; i < MIX_STRAYS; i++)
    strays.push_back('{at: start + $urandom_range(int'(finish - start), 1), kind: stray_kind_e'($urandom_range(3, 0))});
  late_planned = '{default: 0};
  late_sent = 0;
  background = null;

  // The burst
  while (cycle < finish + 120 || late_sent < group_a) begin
    foreach (strays[i]) if (strays[i].at == cycle) send_stray(strays[i].kind);
    for (int i = releases.size() - 1; i >= 0; i--)
      if (releases[i] == cycle) begin
        adc_packet packet;
        packet = running[$urandom_range(running.size() - 1, 0)];
        if (packet.cmp_seen) releases[i]++;
        else begin
          env.cluster.raw_release(packet.thread, packet.seq, sem_t'($urandom_range(NUM_SEMS - 1, 0)), SEM_RELEASE);
          releases[i] = cycle + $urandom_range(60, 16);
          if (releases[i] > finish - 30) releases.delete(i);
        end
      end
    foreach (expiring[i])
      if (expiring[i].expiry_cycle >= 0 && !late_planned[expiring[i].thread]) begin
        late_planned[expiring[i].thread] = 1;
        late_sent++;
        complete_hung_at(expiring[i], expiring[i].expiry_cycle + $urandom_range(60, 2), plain_completion(expiring[i], OP_ENQUEUE, 0));
      end
    if (cycle < finish && background == null && chance(15)) begin
      background = background_txn();
      env.apb.queue.push_back(background);
    end
    reg_step();
    if (background != null && background.done) begin
      txn_done(background, "transfer during the burst");
      background = null;
    end
    if (cycle > start + cycle_t'(20 * MIX_LIMIT)) begin
      finish_test("burst did not end");
      return;
    end
  end
  if (background != null) begin
    while (!background.done) reg_step();
    txn_done(background, "transfer during the burst");
  end
  foreach (expiring[i])
    if (expiring[i].state != PKT_TIMEOUT || expiring[i].expiry_cycle < start)
      adc_tb_report::error($sformatf("%s did not expire in the burst", expiring[i].name()));
  reg_step(16);

  // Every kept entry in order, then the counters
  popped = reg_model.popped_entries;
  begin
    adc_apb_txn txns[$];
    txns.push_back(make_txn(0, REG_ERRLOG_STATUS, 0));
    txns.push_back(make_txn(0, REG_IRQ_STATUS, 0));
    run_txns(txns, "log after the burst");
    left = txns[0].rdata[5:0];
  end
  read_log_down(0, "entries kept");
  counted = 0;
  for (int k = 0; k < ERR_KINDS; k++) begin
    adc_apb_txn txns[$];
    txns.push_back(make_txn(0, REG_CNT_ERR + 4 * k, 0));
    run_txns(txns, $sformatf("CNT_ERR[%0d] after the burst", k));
    counted += txns[0].rdata;
  end

  // Dropped events from the registers: counted, but neither popped in the burst nor left
  dropped = counted - left - popped;
  if (counted != timed_events)
    adc_tb_report::error($sformatf("CNT_ERR adds up to %0d, the model gave %0d events", counted, timed_events));
  if (dropped != reg_model.lost_events)
    adc_tb_report::error($sformatf("%0d events dropped from the log, the model drops %0d", dropped, reg_model.lost_events));
  if (reg_model.lost_events == 0) adc_tb_report::error("the burst never found the log full");
  measure("errlog_events", $sformatf("%0d", timed_events));
  measure("errlog_kept", $sformatf("%0d (%0d popped in the burst, %0d read at the end)", reg_model.kept_events, popped, left));
  measure("errlog_dropped", $sformatf("%0d", reg_model.lost_events));
  measure("errlog_meets", $sformatf("%0d mixed into full, %0d split at the last place, %0d pop of a full log",
                                    reg_model.meet_mixed_full, reg_model.meet_last_place, reg_model.meet_pop_full));
`ifndef ADC_TB_NETLIST
  cov_on_log_meets(reg_model.meet_mixed_full, reg_model.meet_last_place, reg_model.meet_pop_full);
`endif
  for (int k = 0; k < ERR_KINDS; k++) begin
    err_kind_e kind;
    kind = err_kind_e'(k);
    if (env.model.error_exact[k] != 0) measure($sformatf("events_%s", kind.name()), $sformatf("%0d", env.model.error_exact[k]));
  end

  drain();
  if (env.model.log_timed.size() != 0)
    adc_tb_report::error($sformatf("%0d error events after the log was read out", env.model.log_timed.size()));
  env.model.check_drained();
  env.semchk.check_drained();
  reg_expect(REG_QUAR_COUNT, 0, "QUAR_COUNT after the late completions");
  measure("reads_checked", $sformatf("%0d", reads_checked));
  measure("cycles", $sformatf("%0d", cycle));
endtask

task automatic run_errwin_test(output bit found);
  found = 1;
  case (test_name)
    "errlog_mix": test_errlog_mix();
    default: found = 0;
  endcase
endtask
