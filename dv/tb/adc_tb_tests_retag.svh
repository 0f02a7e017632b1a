// Random re-tag webs, re-tags racing expiries, and re-tagged chains

// Web of a few domains. The first WEB_TARGETS take most re-tags and pass some on to the
// next target, and each target owns the semaphore of its own number for ordered requests.
localparam int unsigned WEB_TARGETS = 4;
localparam int unsigned WEB_LIMIT = 2000;
localparam int unsigned WEB_LONG_MIN = 200;
localparam int unsigned WEB_LONG_MAX = 2600;

// An ordered request whose older domain mates have all passed is granted within this many
// cycles: the turn steps behind every other thread that owes one, then the join and grant
localparam int unsigned TURN_LIMIT = 4 * NUM_THREADS + 64;

int unsigned web_domains[$];
bit          web_ordered;
cycle_t      web_burst_at;

// Ordered requests of the web by serial number, with the older packets of their domain
adc_packet   turn_packet[int unsigned];
sem_t        turn_sem[int unsigned];
cycle_t      turn_request[int unsigned];
adc_packet   turn_olders[int unsigned][$];
int unsigned turn_next;
int unsigned turn_granted;
int unsigned turn_wait_max;

// Re-tag heads that completed while an older re-tag into their target was still open, with a
// younger packet of their own domain behind them
int unsigned web_parked;

function automatic int unsigned web_pick_target(int unsigned index);
  int unsigned pick;
  pick = $urandom_range(99, 0);
  if (pick < 15) return index;
  if (index + 1 < WEB_TARGETS && pick < 60) return index + 1;
  if (pick < 88) return $urandom_range(WEB_TARGETS - 1, 0);
  return $urandom_range(web_domains.size() - 1, 0);
endfunction

// Thread program: a hang, a long run past or short of the watchdog, or a short run with
// at most one semaphore, finishing on its own or with the next completion burst
function automatic void web_program(int unsigned index, ref action_t steps[$]);
  bit target;
  int unsigned pick;
  int unsigned run;
  int unsigned lead;
  target = index < WEB_TARGETS;
  pick = $urandom_range(999, 0);
  if (pick < (target ? 20 : 5)) begin
    steps.push_back(env.cluster.wait_action($urandom_range(20, 0)));
    steps.push_back(env.cluster.simple(ACT_HANG));
    return;
  end
  if (pick < (target ? 70 : 15)) begin
    steps.push_back(env.cluster.wait_action($urandom_range(WEB_LONG_MAX, WEB_LONG_MIN)));
    steps.push_back(env.cluster.simple(ACT_COMPLETE));
    return;
  end

  run = $urandom_range(60, 1);
  lead = $urandom_range(run, 0);
  steps.push_back(env.cluster.wait_action(lead));
  if (chance(25)) begin
    sem_t sem;
    sem_mode_e mode;
    if (web_ordered && target) begin
      sem = sem_t'(index);
      mode = SEM_ORDERED;
    end else begin
      sem = sem_t'($urandom_range(NUM_SEMS - 1, WEB_TARGETS));
      mode = SEM_UNORDERED;
    end
    steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem, mode));
    steps.push_back(env.cluster.wait_action($urandom_range(6, 0)));
    steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem, mode));
    if (mode == SEM_ORDERED && chance(50)) steps.push_back(env.cluster.sem_action(ACT_SKIP, sem, mode));
  end
  if (chance(30)) begin
    steps.push_back(env.cluster.complete_at(web_burst_at));
  end else begin
    steps.push_back(env.cluster.wait_action(run - lead));
    steps.push_back(env.cluster.simple(ACT_COMPLETE));
  end
endfunction

function automatic void web_push(int unsigned index);
  class_e cls;
  int unsigned id;
  int unsigned kind;
  desc_t desc;
  completion_t cmp;
  action_t steps[$];
  cls = env.source.random_class();
  id = env.source.push(cls, web_domains[index]);
  desc = env.source.queued[cls][$];

  cmp = '0;
  cmp.handle = desc.handle;
  cmp.length = desc.length;
  if (chance(20)) begin
    cmp.handle = desc.handle | HANDLE_REWRITE;
    cmp.length = length_t'($urandom_range(16383, 1));
  end
  cmp.op = OP_ENQUEUE;
  cmp.copies = 1;
  cmp.queues[0] = queue_t'($urandom_range(cfg.num_queues() - 1, 0));
  kind = $urandom_range(99, 0);
  if (kind < 8) begin
    cmp.op = OP_DROP;
  end else if (kind < 20 && cfg.build == BUILD_EGRESS) begin
    cmp.op = OP_COPIES;
    cmp.copies = NCOPIES_W'($urandom_range(4, 2));
    for (int i = 0; i < MAX_COPIES; i++) cmp.queues[i] = queue_t'($urandom_range(cfg.num_queues() - 1, 0));
  end
  if (chance((index < WEB_TARGETS) ? 30 : 45)) begin
    cmp.retag = 1;
    cmp.retag_domain = domain_t'(web_domains[web_pick_target(index)]);
  end
  env.cluster.planned_cmp[id] = cmp;
  web_program(index, steps);
  env.cluster.plan(id, steps);
endfunction

// Wait of each ordered request from the cycle in which it was taken, or in which the last
// older packet of its domain passed, whichever is later
function automatic cycle_t turn_start(int unsigned serial, output bit all_passed);
  cycle_t start;
  start = turn_request[serial];
  all_passed = 1;
  foreach (turn_olders[serial][i]) begin
    adc_packet older;
    older = turn_olders[serial][i];
    if (older.pass_cycle < 0) all_passed = 0;
    else if (older.pass_cycle > start) start = older.pass_cycle;
  end
  return start;
endfunction

function automatic void turn_forget(int unsigned serial);
  turn_packet.delete(serial);
  turn_sem.delete(serial);
  turn_request.delete(serial);
  turn_olders.delete(serial);
endfunction

function automatic void web_note_parked(completion_t cmp);
  adc_packet packet;
  int unsigned own;
  packet = env.model.by_thread[cmp.thread];
  if (packet == null || packet.seq != cmp.seq || !packet.cmp_seen || packet.cmp_cycle != cycle || !packet.retag) return;
  own = packet.domain();
  if (packet.retag_domain == own || env.model.domain_open[own][0] != packet || env.model.domain_open[own].size() < 2) return;
  if (env.model.bound.older_retag_open(packet.retag_domain, packet)) web_parked++;
endfunction

task automatic turn_watch();
  forever begin
    @(tick);
    if (!vif.rst_ni) continue;
    if (vif.sem_req_valid && vif.sem_req_ready && vif.sem_req_data.mode == SEM_ORDERED) begin
      sem_req_t req;
      adc_packet packet;
      req = vif.sem_req_data;
      packet = env.model.by_thread[req.thread];
      if (packet != null && packet.seq == req.seq && packet.state == PKT_RUNNING) begin
        int unsigned domain;
        domain = packet.domain();
        turn_packet[turn_next] = packet;
        turn_sem[turn_next] = req.sem;
        turn_request[turn_next] = cycle;
        turn_olders[turn_next] = {};
        if (env.model.domain_open.exists(domain))
          foreach (env.model.domain_open[domain][i])
            if (env.model.domain_open[domain][i].order < packet.order) turn_olders[turn_next].push_back(env.model.domain_open[domain][i]);
        turn_next++;
      end
    end
    for (int port = 0; port < 2; port++)
      if (port == 0 ? (vif.cmp0_valid && vif.cmp0_ready) : (vif.cmp1_valid && vif.cmp1_ready))
        web_note_parked(port == 0 ? vif.cmp0_data : vif.cmp1_data);
    if (vif.sem_gnt_valid && vif.sem_gnt_ready) begin
      sem_gnt_t gnt;
      gnt = vif.sem_gnt_data;
      foreach (turn_packet[serial])
        if (turn_packet[serial].thread == gnt.thread && turn_packet[serial].seq == gnt.seq && turn_sem[serial] == gnt.sem) begin
          bit all_passed;
          cycle_t start;
          start = turn_start(serial, all_passed);
          if (gnt.status == GNT_OK && all_passed) begin
            turn_granted++;
            if (cycle - start > turn_wait_max) turn_wait_max = cycle - start;
          end
          turn_forget(serial);
          break;
        end
    end

    // A request that its thread's end cancels needs no grant
    begin
      int unsigned done[$];
      foreach (turn_packet[serial]) begin
        adc_packet packet;
        bit all_passed;
        cycle_t start;
        packet = turn_packet[serial];
        if (packet.state != PKT_RUNNING || packet.cmp_seen || packet.expiry_cycle >= 0) begin
          done.push_back(serial);
          continue;
        end
        start = turn_start(serial, all_passed);
        if (all_passed && cycle - start > TURN_LIMIT) begin
          adc_tb_report::error($sformatf("ordered request of %s for semaphore %0d, taken in cycle %0d, not granted %0d cycles after its older domain mates passed",
                                         packet.name(), turn_sem[serial], turn_request[serial], cycle - start));
          done.push_back(serial);
        end
      end
      foreach (done[i]) turn_forget(done[i]);
    end
  end
endtask

// Traffic in 8 to 16 domains with most re-tags into a few targets, chained re-tags, hangs,
// long heads, completion bursts and ordered semaphores on the targets from a third of the run
task automatic test_retag_web();
  int unsigned count;
  int unsigned base;
  directed_mode();
  cfg.packets = 3000;
  cfg.tready_pct = 90;
  cfg.source_valid_pct = 90;
  cfg.wdog_limit = WEB_LIMIT;
  cfg.late_delay_max = 300;
  env.model.bound.retag_moves = 1;
  bring_up();

  count = $urandom_range(16, 8);
  base = $urandom_range(NUM_DOMAINS - count, 0);
  for (int i = 0; i < count; i++) web_domains.push_back(base + i);
  web_domains.shuffle();
  measure("web_domains", $sformatf("%0d from %0d", count, base));
  fork
    turn_watch();
  join_none

  web_burst_at = cycle + 100;
  while (env.source.generated < cfg.packets) begin
    if (cycle + 30 > web_burst_at) web_burst_at = cycle + $urandom_range(300, 100);
    web_ordered = env.source.generated >= cfg.packets / 3;
    while (env.source.generated < cfg.packets &&
           env.source.queued[0].size() + env.source.queued[1].size() + env.source.queued[2].size() < 3) begin
      web_push(chance(40) ? $urandom_range(WEB_TARGETS - 1, 0) : $urandom_range(count - 1, WEB_TARGETS));
      env.source.generated++;
    end
    step();
  end
  finish_traffic();
  measure("web_ordered_grants", $sformatf("%0d, turn wait up to %0d cycles", turn_granted, turn_wait_max));
  measure("web_retag_heads_behind_older_retag", $sformatf("%0d", web_parked));
endtask

// Expiry of each head the limit makes due in x0, in the order of the watchdog rule. Threads
// with a planned completion leave the candidates once their end has reached the watchdog.
function automatic void race_slots(cycle_t x0, adc_packet due[$], cycle_t ends[int unsigned], ref cycle_t slots[int unsigned]);
  adc_packet left[$];
  cycle_t at;
  left = due;
  left.sort() with (item.thread);
  slots.delete();
  at = x0;
  while (left.size() != 0) begin
    int pick;
    pick = -1;
    foreach (left[i])
      if (!ends.exists(left[i].id) || ends[left[i].id] + 3 >= at) begin
        pick = i;
        break;
      end
    if (pick < 0) break;
    slots[left[pick].id] = at;
    for (int i = pick; i >= 0; i--) left.delete(i);
    at++;
  end
endfunction

// Results of the expiry races
int unsigned race_checked;
int unsigned race_exempt;
int unsigned race_close;
int unsigned race_worst;
int unsigned race_exempt_worst;
int unsigned race_next_domain;

function automatic int unsigned race_domain();
  return bound_domain(1500 + race_next_domain++);
endfunction

// A hung head and behind it a mover into the lane's domain, in a domain of their own
function automatic void push_blocked(int unsigned lane, ref int unsigned blocker_ids[int unsigned], ref int unsigned held_ids[int unsigned]);
  int unsigned domain;
  domain = race_domain();
  blocker_ids[lane] = push_held(domain);
  hang_plan(blocker_ids[lane]);
  held_ids[lane] = push_held(domain);
endfunction

// One round: K domains each with a hung head E and a finished successor S, lone hung heads
// and hung heads with successors elsewhere, and movers that re-tag into the K domains. Older
// movers are dispatched ahead of E, alone or behind a hung head of their own domain, and
// younger ones after S. The limit is then lowered so that every thread but the younger
// movers is due at once, and the movers complete around the expiry of their target's head.
task automatic race_round(int unsigned round);
  int unsigned lanes;
  int unsigned lone;
  int unsigned used;
  int unsigned limit;
  int unsigned domains[$];
  adc_packet heads[$];
  adc_packet successors[$];
  adc_packet others[$];
  adc_packet due[$];
  int unsigned head_ids[$];
  int unsigned next_ids[$];
  int unsigned free_ids[int unsigned];
  int unsigned held_ids[int unsigned];
  int unsigned blocker_ids[int unsigned];
  bit between[int unsigned];
  int unsigned younger_count[$];
  int unsigned successor_retags[$];
  adc_packet free_movers[int unsigned];
  adc_packet held_movers[int unsigned];
  adc_packet younger[$];
  int unsigned younger_lane[$];
  int unsigned lone_ids[$];
  int unsigned pair_ids[$];
  cycle_t ends[int unsigned];
  cycle_t slots[int unsigned];
  int offsets[int unsigned];
  cycle_t newest;
  cycle_t start;
  cycle_t x0;
  adc_apb_txn txn;

  // Quarantines of the last round gone, watchdog off
  set_limit(0);
  while (1) begin
    bit held;
    held = 0;
    foreach (env.model.by_thread[t])
      if (env.model.by_thread[t] != null && env.model.by_thread[t].state == PKT_TIMEOUT && !env.model.by_thread[t].late_seen) held = 1;
    if (!held && env.model.open_packets == 0) break;
    step(8);
  end

  lanes = (NUM_THREADS >= 256) ? $urandom_range(10, 6) : $urandom_range(3, 2);
  used = 0;
  for (int i = 0; i < lanes; i++) begin
    domains.push_back(race_domain());
    younger_count.push_back($urandom_range((NUM_THREADS >= 256) ? 3 : 2, (i % 2 == 0) ? 1 : 0));
    successor_retags.push_back(chance(10));
    used += 2 + younger_count[i];
  end

  // Dispatch order: free older movers, held older movers, heads, held movers between a head
  // and its successor, successors, then the lone and paired heads elsewhere
  for (int i = 0; i < lanes; i++) begin
    if (chance(25)) begin
      free_ids[i] = push_held(race_domain());
      used++;
    end
    if (chance(25)) begin
      between[i] = chance(50);
      used += 2;
    end
  end
  foreach (between[i]) if (!between[i]) push_blocked(i, blocker_ids, held_ids);
  for (int i = 0; i < lanes; i++) begin
    head_ids.push_back(push_held(domains[i]));
    hang_plan(head_ids[i]);
  end
  foreach (between[i]) if (between[i]) push_blocked(i, blocker_ids, held_ids);
  for (int i = 0; i < lanes; i++) next_ids.push_back(push_held(domains[i]));
  lone = (NUM_THREADS > used + 8) ? NUM_THREADS - used - 8 : 0;
  lone = (NUM_THREADS >= 256) ? $urandom_range(lone < 140 ? lone : 140, lone / 2) : $urandom_range(lone, lone / 2);
  while (used + 1 <= NUM_THREADS - 4 && lone != 0) begin
    int unsigned domain;
    domain = race_domain();
    lone_ids.push_back(push_held(domain));
    hang_plan(lone_ids[$]);
    used++;
    lone--;
    if (used + 1 <= NUM_THREADS - 4 && lone != 0 && chance(40)) begin
      pair_ids.push_back(push_held(domain));
      used++;
      lone--;
    end
  end

  // Everything dispatched, then the held movers complete ahead of the successors
  foreach (free_ids[i]) begin
    adc_packet packet;
    wait_dispatch(free_ids[i], packet);
    free_movers[i] = packet;
  end
  foreach (held_ids[i]) begin
    adc_packet packet;
    wait_dispatch(held_ids[i], packet);
    held_movers[i] = packet;
    wait_dispatch(blocker_ids[i], packet);
    others.push_back(packet);
  end
  foreach (head_ids[i]) begin
    adc_packet packet;
    wait_dispatch(head_ids[i], packet);
    heads.push_back(packet);
    wait_dispatch(next_ids[i], packet);
    successors.push_back(packet);
  end
  foreach (lone_ids[i]) begin
    adc_packet packet;
    wait_dispatch(lone_ids[i], packet);
    others.push_back(packet);
  end
  foreach (pair_ids[i]) begin
    adc_packet packet;
    wait_dispatch(pair_ids[i], packet);
    finish_after(packet, $urandom_range(8, 0), plain_completion(packet, OP_ENQUEUE, packet.id % cfg.num_queues()));
    others.push_back(packet);
  end
  foreach (held_movers[i]) finish_after(held_movers[i], 0, retag_to(held_movers[i], domains[i]));
  foreach (held_movers[i]) while (held_movers[i].state != PKT_DONE) step();
  step(2);
  foreach (successors[i])
    finish_after(successors[i], $urandom_range(4, 0), successor_retags[i] ? retag_to(successors[i], race_domain()) :
                 plain_completion(successors[i], OP_ENQUEUE, successors[i].id % cfg.num_queues()));
  foreach (successors[i]) while (successors[i].state != PKT_DONE) step();

  // Every packet so far is older than the limit by x0, and the younger movers stay short of it
  newest = 0;
  foreach (env.model.by_thread[t])
    if (env.model.by_thread[t] != null && env.model.by_thread[t].state == PKT_RUNNING && env.model.by_thread[t].dispatch_cycle > newest)
      newest = env.model.by_thread[t].dispatch_cycle;
  limit = NUM_THREADS + 100 + $urandom_range(50, 0);
  wait_cycle(newest + limit);
  for (int i = 0; i < lanes; i++)
    for (int j = 0; j < int'(younger_count[i]); j++) begin
      int unsigned id;
      adc_packet packet;
      id = push_held(race_domain());
      wait_dispatch(id, packet);
      younger.push_back(packet);
      younger_lane.push_back(i);
    end
  while (!env.apb.idle()) step();

  // The limit written in the access phase of start + 2 applies from x0 = start + 6. The free
  // movers are due too, so their completions move the slots of higher threads.
  start = cycle;
  x0 = start + 6;
  foreach (env.model.by_thread[t])
    if (env.model.by_thread[t] != null && env.model.by_thread[t].state == PKT_RUNNING && env.model.by_thread[t].dispatch_cycle + limit <= x0)
      due.push_back(env.model.by_thread[t]);
  foreach (free_movers[i]) offsets[free_movers[i].id] = $urandom_range(10, 0) - 4;
  for (int pass = 0; pass < 4; pass++) begin
    race_slots(x0, due, ends, slots);
    foreach (free_movers[i]) begin
      cycle_t at;
      at = (slots.exists(heads[i].id) ? slots[heads[i].id] : x0) + offsets[free_movers[i].id];
      ends[free_movers[i].id] = (at < start + 2) ? start + 2 : at;
    end
  end
  foreach (free_movers[i]) finish_at(free_movers[i], ends[free_movers[i].id], retag_to(free_movers[i], domains[i]));
  foreach (younger[j]) begin
    cycle_t at;
    at = (slots.exists(heads[younger_lane[j]].id) ? slots[heads[younger_lane[j]].id] : x0) + $urandom_range(10, 0) - 4;
    finish_at(younger[j], (at < start + 2) ? start + 2 : at, retag_to(younger[j], domains[younger_lane[j]]));
  end
  txn = env.apb.post_now(1, REG_WDOG_LIMIT, limit, cycle);

  wait_all_released(heads, 4000);
  wait_all_released(successors, 4000);
  wait_all_released(younger, 4000);
  wait_all_released(others, 4000);
  foreach (free_movers[i]) wait_released(free_movers[i], 4000);
  foreach (held_movers[i]) wait_released(held_movers[i], 4000);
  if (txn.done_cycle != start + 2)
    adc_tb_report::error($sformatf("round %0d: WDOG_LIMIT written in cycle %0d, planned %0d", round, txn.done_cycle, start + 2));

  // The 16-cycle rule holds for a successor without a re-tag that finished before its head
  // expired, with no older re-tag into the domain that may be pending in the 16 cycles
  foreach (heads[i]) begin
    adc_packet head;
    adc_packet next;
    bit exempt;
    bit close;
    int gap;
    string why;
    head = heads[i];
    next = successors[i];
    if (!head.timed_out) begin
      adc_tb_report::error($sformatf("round %0d: %s did not expire", round, head.name()));
      continue;
    end
    if (!slots.exists(head.id) || head.expiry_cycle != slots[head.id])
      adc_tb_report::note($sformatf("round %0d: %s expired in cycle %0d, planned %0d", round, head.name(), head.expiry_cycle,
                                    slots.exists(head.id) ? slots[head.id] : -1));
    exempt = 0;
    why = "";
    if (next.retag) begin
      exempt = 1;
      why = "successor re-tags";
    end
    if (free_movers.exists(i) && free_movers[i].cmp_seen && free_movers[i].retag &&
        free_movers[i].cmp_cycle <= head.expiry_cycle + 16 && free_movers[i].first_record_cycle >= head.expiry_cycle - 1) begin
      exempt = 1;
      why = $sformatf("older %s completed in cycle %0d", free_movers[i].name(), free_movers[i].cmp_cycle);
    end
    if (held_movers.exists(i) && held_movers[i].first_record_cycle >= head.expiry_cycle - 1) begin
      exempt = 1;
      why = $sformatf("older %s pending", held_movers[i].name());
    end
    if (held_movers.exists(i) && held_movers[i].order > head.order) begin
      exempt = 1;
      why = $sformatf("%s moved in between", held_movers[i].name());
    end
    close = 0;
    foreach (younger[j])
      if (younger_lane[j] == i && younger[j].cmp_seen) begin
        int offset;
        offset = int'(younger[j].cmp_cycle - head.expiry_cycle);
        if (offset >= -4 && offset <= 4) close = 1;
        measure($sformatf("race_round%0d_lane%0d_younger_offset", round, i), $sformatf("%0d", offset));
      end
    if (close && !exempt) race_close++;
    gap = int'(next.first_record_cycle - head.expiry_cycle);
    measure($sformatf("race_round%0d_lane%0d_successor_cycles", round, i), $sformatf("%0d%s", gap, exempt ? {" (", why, ")"} : ""));
    if (exempt) begin
      race_exempt++;
      if (gap > int'(race_exempt_worst)) race_exempt_worst = gap;
      continue;
    end
    race_checked++;
    if (gap > int'(race_worst)) race_worst = gap;
    if (gap > 16)
      adc_tb_report::error($sformatf("round %0d: %s left %0d cycles after %s expired, above 16", round, next.name(), gap, head.name()));
  end
endtask

task automatic test_expiry_retag_race();
  int unsigned rounds;
  directed_mode();
  cfg.wdog_limit = 0;
  bring_up();
  rounds = 10;
  for (int round = 0; round < int'(rounds); round++) race_round(round);
  measure("expiry_retag_race_successors", $sformatf("%0d checked, %0d with a younger re-tag within 4 cycles of the expiry, %0d exempt",
                                                    race_checked, race_close, race_exempt));
  measure("expiry_successor_max", $sformatf("%0d", race_worst));
  measure("expiry_successor_exempt_max", $sformatf("%0d", race_exempt_worst));
  set_limit(0);
  finish_traffic();
endtask

// A head and 1 to 10 finished successors in an idle engine, about half of the successors
// with a re-tag to an empty domain or to their own. The head's completion frees them all.
task automatic test_retag_chain_latency();
  int unsigned worst;
  int unsigned retags;
  int unsigned next_domain;
  directed_mode();
  bring_up();
  worst = 0;
  retags = 0;
  next_domain = 0;
  for (int trial = 0; trial < 48; trial++) begin
    adc_packet chain[$];
    int unsigned domain;
    domain = bound_domain(2000 + next_domain++);
    fill_domain(domain, $urandom_range(11, 2), chain);
    for (int i = 1; i < chain.size(); i++) begin
      completion_t cmp;
      cmp = plain_completion(chain[i], chance(15) ? OP_DROP : OP_ENQUEUE, chain[i].id % cfg.num_queues());
      if (chance(50)) begin
        cmp.retag = 1;
        if (chance(30)) begin
          cmp.retag_domain = domain_t'(domain);
        end else begin
          cmp.retag_domain = domain_t'(bound_domain(2000 + next_domain));
          next_domain++;
        end
        retags++;
      end
      finish_after(chain[i], $urandom_range(20, 0), cmp);
    end
    for (int i = 1; i < chain.size(); i++) while (chain[i].state != PKT_DONE) step();
    step($urandom_range(12, 4));
    finish_after(chain[0], 0, plain_completion(chain[0], OP_ENQUEUE, 3));
    wait_all_released(chain, 2000);
    step(8);
    worst = note_latency(chain, worst);
  end
  measure("retag_chain_latency_max", $sformatf("%0d over %0d re-tagged successors", worst, retags));
  finish_traffic();
endtask

task automatic run_retag_test(output bit found);
  found = 1;
  case (test_name)
    "retag_web": test_retag_web();
    "expiry_retag_race": test_expiry_retag_race();
    "retag_chain_latency": test_retag_chain_latency();
    default: found = 0;
  endcase
endtask
