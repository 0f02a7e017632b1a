// A holder's release or completion placed cycle by cycle around the revoke of a flush

typedef enum {
  WINDOW_NONE,
  WINDOW_RELEASE,
  WINDOW_COMPLETION
} window_event_e;

typedef struct {
  cycle_t trigger;
  cycle_t handshake;
  cycle_t beat;
  int unsigned stale;
  int unsigned revoked;
  int unsigned late;
  int unsigned auto_released;
  bit          flushed;
  bit          completion_values;
} window_trial_t;

int unsigned window_domain = 1200;

function automatic int unsigned window_next_domain();
  window_domain = (window_domain + 1 >= NUM_DOMAINS) ? 1200 % NUM_DOMAINS : window_domain + 1;
  return window_domain;
endfunction

task automatic window_counts(output int unsigned counts[4]);
  logic [APB_DATA_W-1:0] data;
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_STALE, data);
  counts[0] = data;
  reg_read(REG_CNT_ERR + 4 * ERR_SEM_REVOKE, data);
  counts[1] = data;
  reg_read(REG_CNT_ERR + 4 * ERR_LATE, data);
  counts[2] = data;
  reg_read(REG_CNT_SEM_AUTO_RELEASE, data);
  counts[3] = data;
endtask

// One flushed holder of a semaphore, with or without a waiter of another domain behind it.
// The event lands `lead` cycles ahead of the cycle in which the drop's beat is expected,
// `expected` cycles after the trigger's push. With `stall` the record stream is held not
// ready from the trigger on, and the event lands while the drop waits in the arbiter.
task automatic window_trial(window_event_e kind, int lead, int unsigned expected, bit stall, bit with_waiter, sem_t sem,
                           output window_trial_t result);
  adc_packet holder;
  adc_packet waiter;
  adc_packet trigger;
  int unsigned domain;
  int unsigned id;
  int unsigned start_counts[4];
  int unsigned end_counts[4];
  int index;
  cycle_t at;
  completion_t cmp;

  result = '{default: 0};
  result.handshake = -1;
  domain = window_next_domain();
  semx_single(holder, domain);
  semx_hold(holder, sem, SEM_UNORDERED);
  semx_wait_grant(holder, sem, index);
  waiter = null;
  if (with_waiter) begin
    semx_single(waiter);
    semx_give(waiter, ACT_REQUEST, sem, SEM_UNORDERED, 2);
    wait_request(waiter, sem);
  end
  step(10);
  window_counts(start_counts);
  step(4);

  env.model.flush_domain[domain] = 1;
  if (!flip_domain_entry(domain)) begin
    finish_test("parity injection path not given");
    return;
  end
  if (stall) cfg.tready_pct = 0;
  result.trigger = cycle;
  id = env.source.push(CLASS_DATA, domain);
  quick_plan(id, 3);
  at = result.trigger + cycle_t'(expected) + (stall ? 24 : -cycle_t'(lead));

  // The completion rewrites the handle and length, so the drop shows whose values it took
  cmp = plain_completion(holder, OP_ENQUEUE, 5);
  cmp.handle = holder.desc.handle | HANDLE_REWRITE;
  cmp.length = holder.desc.length ^ 14'h1;
  case (kind)
    WINDOW_RELEASE: begin
      while (cycle < at - 2) step();
      env.cluster.raw_release(holder.thread, holder.seq, sem, SEM_RELEASE);
    end
    WINDOW_COMPLETION: complete_instead(holder, at, cmp);
    default: ;
  endcase
  wait_dispatch(id, trigger, 3000);
  env.model.log_exact(ERR_PARITY_DOMAIN, trigger.thread, domain);
  env.model.log_exact(ERR_FLUSH, trigger.thread, domain);
  if (stall) begin
    while (cycle < at + 8) step();
    if (holder.records_seen != 0)
      adc_tb_report::error($sformatf("%s left while the record stream was held not ready", holder.name()));
    cfg.tready_pct = 100;
  end

  wait_released(holder, 3000);
  if (waiter != null) wait_released(waiter, 3000);
  wait_released(trigger, 3000);
  if (kind != WINDOW_COMPLETION && !holder.flushed) adc_tb_report::error($sformatf("%s left without a flush drop", holder.name()));
  result.beat = holder.first_record_cycle;
  result.flushed = holder.flushed;
  case (kind)
    WINDOW_RELEASE: result.handshake = semx_release_cycle(holder, sem);
    WINDOW_COMPLETION: result.handshake = holder.handshake_cycle;
    default: ;
  endcase
  if (kind != WINDOW_NONE && result.handshake != at)
    adc_tb_report::error($sformatf("%s: handshake in cycle %0d, planned for %0d", holder.name(), result.handshake, at));
  result.completion_values = holder.flush_cmp_values;

  // Late completions and software releases have returned every thread by now
  step(120);
  window_counts(end_counts);
  result.stale = end_counts[0] - start_counts[0];
  result.revoked = end_counts[1] - start_counts[1];
  result.late = end_counts[2] - start_counts[2];
  result.auto_released = end_counts[3] - start_counts[3];
endtask

function automatic string window_line(window_trial_t trial);
  return $sformatf("beat_minus_handshake %0d flushed %0d stale %0d revoked %0d late %0d auto_released %0d completion_values %0d",
                   trial.beat - trial.handshake, trial.flushed, trial.stale, trial.revoked, trial.late, trial.auto_released,
                   trial.completion_values);
endfunction

// The first trial has no event and gives the cycles from the trigger to the holder's
// drop. The others place the event from ten cycles ahead of that beat to two after it,
// then twice while the stream holds the drop back. With the stream held, the waiter is
// granted after the revoke and before the event, so the model knows that the revoke came
// first. The last trial has no waiter, which leaves the outcome to the log.
task automatic window_sweep(window_event_e kind, string label);
  window_trial_t trial;
  int unsigned expected;
  int unsigned trials;
  int unsigned in_beat;
  directed_mode();
  cfg.wdog_limit = 0;
  bring_up();
  fork
    semx_watch();
  join_none

  window_trial(WINDOW_NONE, 0, 0, 0, 1, semx_sem(0), trial);
  expected = trial.beat - trial.trigger;
  measure($sformatf("%s_trigger_to_beat", label), $sformatf("%0d", expected));
  trials = 1;
  in_beat = 0;
  for (int lead = 10; lead >= -2; lead--) begin
    window_trial(kind, lead, expected, 0, 1, semx_sem(trials), trial);
    measure($sformatf("%s_trial%0d", label, trials), window_line(trial));
    if (trial.handshake == trial.beat) in_beat++;
    trials++;
  end
  for (int alone = 0; alone < 2; alone++) begin
    window_trial(kind, 0, expected, 1, !alone, semx_sem(trials), trial);
    measure($sformatf("%s_trial%0d_stalled%s", label, trials, alone ? "_alone" : ""), window_line(trial));
    if (trial.handshake >= trial.beat)
      adc_tb_report::error($sformatf("%s: the stalled trial's handshake in cycle %0d is not ahead of the beat in cycle %0d",
                                     label, trial.handshake, trial.beat));
    trials++;
  end
  if (in_beat == 0) adc_tb_report::error($sformatf("%s: no trial put its handshake in the cycle of the drop's beat", label));
  finish_traffic();
endtask

task automatic test_flush_release_window();
  window_sweep(WINDOW_RELEASE, "release");
endtask

task automatic test_flush_completion_window();
  window_sweep(WINDOW_COMPLETION, "completion");
endtask
