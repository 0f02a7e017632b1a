// Finished heads held by re-tag streams and by a busy inserter

// Lone packets that fill the arbiter's queue, skid and output beat while the stream is held
localparam int unsigned BOUND_FILLERS = (NUM_THREADS >= 256) ? 16 : NUM_THREADS / 16;

// Counted cycles that a stream of re-tags runs past the bound it is meant to exceed
localparam int unsigned BOUND_MARGIN = 128;

function automatic int unsigned bound_domain(int unsigned number);
  return number % NUM_DOMAINS;
endfunction

function automatic completion_t retag_to(adc_packet packet, int unsigned target);
  completion_t cmp;
  cmp = plain_completion(packet, OP_ENQUEUE, packet.id % cfg.num_queues());
  cmp.retag = 1;
  cmp.retag_domain = domain_t'(target);
  return cmp;
endfunction

// One packet into each of `count` domains from `first` on, all dispatched
task automatic spread(int unsigned first, int unsigned count, ref adc_packet packets[$]);
  int unsigned ids[$];
  adc_packet packet;
  for (int i = 0; i < count; i++) ids.push_back(env.source.push(CLASS_DATA, bound_domain(first + i)));
  foreach (ids[i]) begin
    wait_dispatch(ids[i], packet);
    packets.push_back(packet);
  end
endtask

task automatic wait_all_released(adc_packet packets[$], int unsigned limit);
  foreach (packets[i]) wait_released(packets[i], limit);
endtask

// Descriptor into `domain` whose thread completes `delay` cycles after its dispatch, with a
// re-tag to `target` if `retag` is set; returns its packet id
function automatic int unsigned push_planned(int unsigned domain, bit retag, int unsigned target, int unsigned delay);
  int unsigned id;
  desc_t desc;
  completion_t cmp;
  action_t steps[$];
  id = env.source.push(CLASS_DATA, domain);
  desc = env.source.queued[CLASS_DATA][$];
  cmp = '0;
  cmp.op = OP_ENQUEUE;
  cmp.copies = 1;
  cmp.queues[0] = queue_t'(id % cfg.num_queues());
  cmp.handle = desc.handle;
  cmp.length = desc.length;
  cmp.retag = retag;
  cmp.retag_domain = domain_t'(target);
  env.cluster.planned_cmp[id] = cmp;
  steps.push_back(env.cluster.wait_action(delay));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.plan(id, steps);
  return id;
endfunction

// Descriptor into `domain` whose thread waits for the test, also beside background traffic
function automatic int unsigned push_held(int unsigned domain);
  int unsigned id;
  action_t steps[$];
  id = env.source.push(CLASS_DATA, domain);
  env.cluster.plan(id, steps);
  return id;
endfunction

// Unicast traffic of the core cluster in the domains from `first` up, beside the directed
// packets, so that the round-robin has many heads to go through
function automatic void background(int unsigned first, int unsigned count);
  cfg.packets = count;
  cfg.domain_lo = bound_domain(first);
  cfg.domain_hi = NUM_DOMAINS - 1;
  cfg.data_weight = 100;
  cfg.ctrl_weight = 0;
  cfg.timer_weight = 0;
  cfg.retag_pct = 0;
  cfg.copies_pct = 0;
  cfg.run_min = 8;
  cfg.run_max = 160;
  cfg.source_valid_pct = 70;
  cfg.auto_cluster = 1;
  cfg.auto_source = 1;
endfunction

// A head alone in domain 30 completes while the record stream is held and lone packets of
// other domains fill the arbiter, and eight younger re-tags into domain 30 complete before
// the stream is let go, so the head surely waits behind them
task automatic held_head();
  adc_packet head[$];
  adc_packet fillers[$];
  adc_packet stream[$];
  int unsigned hold;
  cycle_t start;
  spread(30, 1, head);
  spread(600, BOUND_FILLERS, fillers);
  spread(620, 8, stream);
  hold = BOUND_FILLERS + 6 + 8 * 3 + $urandom_range(16, 2);
  start = cycle + 8;
  foreach (fillers[i]) finish_at(fillers[i], start + 1 + i, plain_completion(fillers[i], OP_ENQUEUE, i % cfg.num_queues()));
  finish_at(head[0], start + BOUND_FILLERS + 4, plain_completion(head[0], OP_ENQUEUE, 1));
  foreach (stream[i]) finish_at(stream[i], start + BOUND_FILLERS + 6 + 3 * i, retag_to(stream[i], bound_domain(30)));
  wait_cycle(start - 1);
  cfg.tready_pct = 0;
  wait_cycle(start + hold - 1);
  cfg.tready_pct = 100;
  wait_released(head[0], 4 * HEAD_BOUND);
  wait_all_released(stream, 4 * HEAD_BOUND);
  wait_all_released(fillers, 4 * HEAD_BOUND);
  if (env.model.bound.wait_of.exists(head[0].id))
    measure("held_head_wait", $sformatf("%0d", env.model.bound.wait_of[head[0].id]));
  else
    adc_tb_report::error($sformatf("the wait of head %s was not measured", head[0].name()));
endtask

// After the held head, head H alone in domain D completes while packets of other domains,
// all younger than H, complete one every `gap` cycles with a re-tag into D, until well past
// the bound. Four cycles is the gap at which a head was seen held for the whole stream, so
// three seeds in four take it and the others take 3 to 6.
task automatic test_bound_retag_stream();
  adc_packet head[$];
  adc_packet stream[$];
  int unsigned domain;
  int unsigned gap;
  int unsigned offset;
  int unsigned count;
  cycle_t start;
  directed_mode();
  bring_up();
  env.model.bound.keep_waits = 1;

  held_head();

  gap = (seed % 4 != 3) ? 4 : $urandom_range(6, 3);
  offset = $urandom_range(40, 10);
  count = (offset + HEAD_BOUND + BOUND_MARGIN + gap - 1) / gap;
  if (count > NUM_THREADS - 8) count = NUM_THREADS - 8;
  domain = bound_domain(40);
  measure("bound_retag_stream_gap", $sformatf("%0d", gap));
  measure("bound_retag_stream_retags", $sformatf("%0d", count));
  spread(40, 1, head);
  spread(41, count, stream);
  start = cycle + 8;
  foreach (stream[i]) finish_at(stream[i], start + i * gap, retag_to(stream[i], domain));
  finish_at(head[0], start + offset, plain_completion(head[0], OP_ENQUEUE, 1));

  wait_released(head[0], 4 * HEAD_BOUND + count * gap);
  if (env.model.bound.wait_of.exists(head[0].id))
    measure("bound_retag_stream_head_wait", $sformatf("%0d", env.model.bound.wait_of[head[0].id]));
  else
    adc_tb_report::error($sformatf("the wait of head %s was not measured", head[0].name()));
  measure("bound_retag_stream_younger_retags_max", $sformatf("%0d", env.model.bound.insertions_max));
  finish_traffic();
endtask

// Re-tag heads of many domains, each into a target whose older holder keeps running, so
// each must go through the inserter. One new re-tag joins the rival domains every `gap`
// cycles, as fast as the inserter can take them, so the inserter stays busy, and unicast
// background traffic keeps the round-robin long. Every hundred cycles or so new
// holders take over the targets and the old ones complete, so threads return to the pool.
// Two heads of interest, one in a domain numbered below the rivals and one above, re-tag
// into targets of their own. Each is done behind an older plain packet, so it reaches the
// mask when that packet completes, and a plain packet waits behind it.
task automatic test_bound_inserter_race();
  adc_packet holders[$];
  adc_packet interest_holders[$];
  adc_packet interest[2][$];
  adc_packet interest_first[2];
  int unsigned holder_ids[$];
  adc_packet retiring[$];
  int unsigned rivals;
  int unsigned targets;
  int unsigned gap;
  int unsigned epoch_cycles;
  int unsigned epoch;
  int unsigned next_rival;
  int unsigned refills;
  int unsigned interest_domain[2];
  cycle_t interest_cycle[2];
  cycle_t epoch_start;
  cycle_t next_refill;
  cycle_t stop;
  directed_mode();
  bring_up();
  env.model.bound.keep_waits = 1;

  held_head();

  rivals = $urandom_range(48, 24);
  if (rivals > NUM_THREADS / 4) rivals = NUM_THREADS / 4;
  targets = 8;
  gap = $urandom_range(4, 3);
  epoch_cycles = $urandom_range(160, 96);
  interest_domain[0] = bound_domain(150);
  interest_domain[1] = bound_domain(290);
  measure("bound_inserter_race_rivals", $sformatf("%0d", rivals));
  measure("bound_inserter_race_gap", $sformatf("%0d", gap));
  measure("bound_inserter_race_epoch_cycles", $sformatf("%0d", epoch_cycles));

  // Targets of interest, each held by an older running packet to the end
  spread(400, 2, interest_holders);
  for (int j = 0; j < 2; j++) begin
    adc_packet pair[$];
    fill_domain(interest_domain[j], 3, pair);
    interest_first[j] = pair.pop_front();
    interest[j] = pair;
    finish_after(interest[j][0], 0, retag_to(interest[j][0], bound_domain(400 + j)));
    finish_after(interest[j][1], 0, plain_completion(interest[j][1], OP_ENQUEUE, 2));
  end
  epoch = 0;
  spread(300, targets, holders);
  epoch_start = cycle;
  interest_cycle[0] = cycle + 60;
  interest_cycle[1] = interest_cycle[0] + epoch_cycles + epoch_cycles / 2;
  background(500, 3 * (interest_cycle[1] + 2 * HEAD_BOUND + 2 * BOUND_MARGIN - cycle) / 5);
  for (int i = 0; i < rivals; i++) void'(push_planned(bound_domain(200 + i), 1, bound_domain(300 + i % targets), 0));

  for (int j = 0; j < 2; j++) finish_at(interest_first[j], interest_cycle[j], plain_completion(interest_first[j], OP_ENQUEUE, 5));
  stop = interest_cycle[1] + 2 * HEAD_BOUND + 2 * BOUND_MARGIN;
  next_rival = 0;
  next_refill = cycle + gap;
  refills = 0;
  while (cycle < stop) begin
    step();

    // New holders first, so that every later re-tag is younger than its target's holder
    if (cycle >= epoch_start + epoch_cycles) begin
      epoch++;
      epoch_start = cycle;
      retiring = holders;
      holders.delete();
      holder_ids.delete();
      for (int t = 0; t < targets; t++) holder_ids.push_back(push_held(bound_domain(300 + (epoch % 2) * 16 + t)));
    end
    if (holder_ids.size() != 0 && env.model.by_id.exists(holder_ids[$]) && env.model.by_id[holder_ids[$]].dispatched) begin
      foreach (holder_ids[t]) holders.push_back(env.model.by_id[holder_ids[t]]);
      holder_ids.delete();
      foreach (retiring[i]) finish_after(retiring[i], 0, plain_completion(retiring[i], OP_ENQUEUE, 3));
      retiring.delete();
    end

    if (cycle >= next_refill) begin
      void'(push_planned(bound_domain(200 + next_rival), 1, bound_domain(300 + (epoch % 2) * 16 + next_rival % targets), 0));
      next_rival = (next_rival + 1) % rivals;
      next_refill = cycle + gap;
      refills++;
    end
  end
  measure("bound_inserter_race_refills", $sformatf("%0d", refills));

  while (holder_ids.size() != 0 && !(env.model.by_id.exists(holder_ids[$]) && env.model.by_id[holder_ids[$]].dispatched)) step();
  foreach (holder_ids[t]) holders.push_back(env.model.by_id[holder_ids[t]]);
  foreach (retiring[i]) finish_after(retiring[i], 0, plain_completion(retiring[i], OP_ENQUEUE, 3));
  foreach (holders[i]) finish_after(holders[i], 0, plain_completion(holders[i], OP_ENQUEUE, 3));
  foreach (interest_holders[i]) finish_after(interest_holders[i], 0, plain_completion(interest_holders[i], OP_ENQUEUE, 4));
  for (int j = 0; j < 2; j++) begin
    wait_all_released(interest[j], 8 * HEAD_BOUND);
    if (!env.model.bound.pair_wait_of.exists(interest[j][0].id))
      adc_tb_report::error($sformatf("the re-tag of %s was not measured against %s", interest[j][0].name(), interest[j][1].name()));
    else
      measure($sformatf("bound_inserter_race_interest%0d_leave_wait", j), $sformatf("%0d", env.model.bound.pair_wait_of[interest[j][0].id]));
  end
  measure("bound_inserter_race_busy_max", $sformatf("%0d", env.model.bound.busy_max));
  finish_traffic();
endtask

task automatic run_bound_test(output bit found);
  found = 1;
  case (test_name)
    "bound_retag_stream": test_bound_retag_stream();
    "bound_inserter_race": test_bound_inserter_race();
    default: found = 0;
  endcase
endtask
