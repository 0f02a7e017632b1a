// Semaphore tests at the top level: grant cycles, ordered and unordered contention, ends

// Cycles from a request handshake to its GNT_OK on the port, for a free semaphore with an
// empty queue and nothing else competing: checked c + 1, appended c + 2, selected c + 3,
// performed c + 4, shown c + 5 (semaphore chapter, Timing summary)
localparam int unsigned SEM_REQUEST_TO_GRANT = 5;

// Release handshake to the next waiter's grant: checked c + 1, selected c + 2, shown c + 4
localparam int unsigned SEM_RELEASE_TO_GRANT = 4;

typedef struct {
  sem_gnt_t gnt;
  cycle_t   shown;
  cycle_t   taken;
} semx_grant_t;

typedef struct {
  sem_req_t req;
  cycle_t   cycle;
} semx_request_t;

// Port log kept by a monitor of its own, so that a test can wait in any helper
semx_grant_t   semx_grants[$];
semx_request_t semx_requests[$];
sem_rel_t      semx_releases[$];
cycle_t        semx_release_cycles[$];
int unsigned   semx_same_cycle;
int unsigned   semx_same_cycle_sem;
int unsigned   semx_same_cycle_other;
int unsigned   semx_stall_cycles;

// Handshakes and grants before this cycle belong to earlier steps of a test
cycle_t        semx_since;

// Semaphore picker position, from the semaphore of the last grant selected from a queue
int            semx_last_pick = -1;

task automatic semx_watch();
  bit shown;
  shown = 0;
  forever begin
    @(tick);
    if (!vif.rst_ni) begin
      shown = 0;
      continue;
    end
    if (vif.sem_req_valid && vif.sem_req_ready && vif.sem_rel_valid && vif.sem_rel_ready) begin
      semx_same_cycle++;
      if (vif.sem_rel_data.op == SEM_RELEASE && vif.sem_rel_data.sem == vif.sem_req_data.sem &&
          vif.sem_rel_data.thread != vif.sem_req_data.thread)
        semx_same_cycle_sem++;
      if (vif.sem_rel_data.op == SEM_RELEASE && vif.sem_rel_data.sem != vif.sem_req_data.sem) semx_same_cycle_other++;
    end
    if (vif.sem_req_valid && vif.sem_req_ready) semx_requests.push_back('{req: vif.sem_req_data, cycle: cycle});
    if (vif.sem_rel_valid && vif.sem_rel_ready) begin
      semx_releases.push_back(vif.sem_rel_data);
      semx_release_cycles.push_back(cycle);
    end
    if (vif.sem_gnt_valid && !shown) begin
      semx_grants.push_back('{gnt: vif.sem_gnt_data, shown: cycle, taken: -1});
      if (vif.sem_gnt_data.status == GNT_OK) semx_last_pick = int'(vif.sem_gnt_data.sem);
      shown = 1;
    end
    if (vif.sem_gnt_valid && !vif.sem_gnt_ready) semx_stall_cycles++;
    if (vif.sem_gnt_valid && vif.sem_gnt_ready) begin
      semx_grants[$].taken = cycle;
      shown = 0;
    end
  end
endtask

function automatic void semx_clear();
  semx_grants.delete();
  semx_requests.delete();
  semx_releases.delete();
  semx_release_cycles.delete();
  semx_same_cycle = 0;
  semx_same_cycle_sem = 0;
  semx_same_cycle_other = 0;
  semx_stall_cycles = 0;
  semx_since = 0;
endfunction

function automatic void semx_mark();
  semx_since = cycle + 1;
endfunction

function automatic int semx_grant_index(adc_packet packet, sem_t sem);
  foreach (semx_grants[i])
    if (semx_grants[i].shown >= semx_since && semx_grants[i].gnt.thread == packet.thread && semx_grants[i].gnt.seq == packet.seq &&
        semx_grants[i].gnt.sem == sem)
      return i;
  return -1;
endfunction

function automatic cycle_t semx_request_cycle(adc_packet packet, sem_t sem);
  for (int i = semx_requests.size() - 1; i >= 0; i--)
    if (semx_requests[i].cycle >= semx_since && semx_requests[i].req.thread == packet.thread && semx_requests[i].req.seq == packet.seq &&
        semx_requests[i].req.sem == sem)
      return semx_requests[i].cycle;
  return -1;
endfunction

function automatic cycle_t semx_release_cycle(adc_packet packet, sem_t sem);
  for (int i = semx_releases.size() - 1; i >= 0; i--)
    if (semx_release_cycles[i] >= semx_since && semx_releases[i].thread == packet.thread && semx_releases[i].seq == packet.seq &&
        semx_releases[i].sem == sem && semx_releases[i].op == SEM_RELEASE)
      return semx_release_cycles[i];
  return -1;
endfunction

task automatic semx_wait_grant(adc_packet packet, sem_t sem, output int index, input int unsigned limit = 400);
  cycle_t start;
  start = cycle;
  index = semx_grant_index(packet, sem);
  while (index < 0) begin
    if (cycle - start > limit) begin
      finish_test($sformatf("no grant of semaphore %0d to %s within %0d cycles", sem, packet.name(), limit));
      return;
    end
    step();
    index = semx_grant_index(packet, sem);
  end
endtask

task automatic semx_wait_request(adc_packet packet, sem_t sem, output cycle_t taken, input int unsigned limit = 100);
  cycle_t start;
  start = cycle;
  taken = semx_request_cycle(packet, sem);
  while (taken < 0) begin
    if (cycle - start > limit) begin
      finish_test($sformatf("request of %s for semaphore %0d not taken within %0d cycles", packet.name(), sem, limit));
      return;
    end
    step();
    taken = semx_request_cycle(packet, sem);
  end
endtask

task automatic semx_wait_release(adc_packet packet, sem_t sem, output cycle_t taken, input int unsigned limit = 100);
  cycle_t start;
  start = cycle;
  taken = semx_release_cycle(packet, sem);
  while (taken < 0) begin
    if (cycle - start > limit) begin
      finish_test($sformatf("release of %s for semaphore %0d not taken within %0d cycles", packet.name(), sem, limit));
      return;
    end
    step();
    taken = semx_release_cycle(packet, sem);
  end
endtask

// Grant shown a given number of cycles after a handshake
function automatic void semx_expect_at(int index, cycle_t from, int unsigned cycles, string label);
  if (index < 0) return;
  if (semx_grants[index].gnt.status != GNT_OK)
    adc_tb_report::error($sformatf("%s: grant %s, expected GNT_OK", label, semx_grants[index].gnt.status.name()));
  if (semx_grants[index].shown != from + cycles)
    adc_tb_report::error($sformatf("%s: grant shown %0d cycles after the handshake in cycle %0d, expected %0d",
                                   label, semx_grants[index].shown - from, from, cycles));
endfunction

// Lone threads, each the only packet of its domain and so holding its ordered turn, taken
// alternately from the two completion ports
task automatic semx_lone_threads(int unsigned count, int unsigned domain_base, ref adc_packet lone[$]);
  adc_packet port_side[2][$];
  int unsigned need[2];
  int unsigned domain;
  need = '{(count + 1) / 2, count / 2};
  domain = domain_base;
  while (port_side[0].size() < need[0] || port_side[1].size() < need[1]) begin
    adc_packet packet;
    int unsigned id;
    int unsigned port;
    id = env.source.push(CLASS_DATA, domain % NUM_DOMAINS);
    domain++;
    wait_dispatch(id, packet);
    port = packet.thread[THREAD_W-1];
    if (port_side[port].size() < need[port]) port_side[port].push_back(packet);
    else finish_after(packet, 0, plain_completion(packet, OP_DROP, 0));
    if (domain - domain_base > 8 * count + 16) begin
      finish_test("threads of both completion ports not dispatched");
      return;
    end
  end
  lone.delete();
  for (int i = 0; i < count; i++) lone.push_back(port_side[i % 2][i / 2]);
endtask

function automatic sem_t semx_sem(int unsigned index);
  return sem_t'(index % NUM_SEMS);
endfunction

// Which of two semaphores that become candidates in one cycle the round-robin selects
// first: the first at or after the position behind the last pick
function automatic bit semx_first_of(sem_t a, sem_t b);
  int unsigned base;
  base = (semx_last_pick < 0) ? 0 : (semx_last_pick + 1) % NUM_SEMS;
  return ((int'(a) - int'(base) + NUM_SEMS) % NUM_SEMS) < ((int'(b) - int'(base) + NUM_SEMS) % NUM_SEMS);
endfunction

// Grant cycles of the semaphore chapter on an idle engine: request to a free semaphore,
// release to the next waiter, a request and a release in one cycle, and two semaphores
// that become candidates near one another
task automatic test_sem_latency();
  adc_packet lone[$];
  int index;
  int unsigned checked;
  int unsigned freed_first;
  int unsigned asked_first;
  directed_mode();
  bring_up();
  fork
    semx_watch();
  join_none
  semx_lone_threads(8, 40, lone);
  checked = 0;
  freed_first = 0;
  asked_first = 0;

  // A free semaphore with an empty queue, both modes from both ports
  foreach (lone[i]) begin
    sem_t sem;
    sem_mode_e mode;
    cycle_t taken;
    sem = semx_sem(3 * i + 1);
    mode = ((i / 2) % 2 == 1) ? SEM_ORDERED : SEM_UNORDERED;
    semx_mark();
    env.cluster.raw_request(lone[i].thread, lone[i].seq, sem, mode);
    semx_wait_request(lone[i], sem, taken);
    semx_wait_grant(lone[i], sem, index);
    semx_expect_at(index, taken, SEM_REQUEST_TO_GRANT, $sformatf("%s request %s of free semaphore %0d", lone[i].name(), mode.name(), sem));
    checked++;
    env.cluster.raw_release(lone[i].thread, lone[i].seq, sem, SEM_RELEASE);
    step(12);
  end

  // A holder and three waiters, released one after the other
  for (int round = 0; round < 2; round++) begin
    sem_t sem;
    cycle_t taken;
    sem = semx_sem(2 + round);
    semx_mark();
    env.cluster.raw_request(lone[round].thread, lone[round].seq, sem, SEM_UNORDERED);
    semx_wait_grant(lone[round], sem, index);
    for (int w = 1; w <= 3; w++) begin
      adc_packet waiter;
      waiter = lone[(round + 2 * w) % lone.size()];
      env.cluster.raw_request(waiter.thread, waiter.seq, sem, (round == 1) ? SEM_ORDERED : SEM_UNORDERED);
      step(3);
    end
    step(10);
    for (int w = 0; w < 3; w++) begin
      adc_packet holder;
      adc_packet waiter;
      holder = (w == 0) ? lone[round] : lone[(round + 2 * w) % lone.size()];
      waiter = lone[(round + 2 * (w + 1)) % lone.size()];
      env.cluster.raw_release(holder.thread, holder.seq, sem, SEM_RELEASE);
      semx_wait_release(holder, sem, taken);
      semx_wait_grant(waiter, sem, index);
      semx_expect_at(index, taken, SEM_RELEASE_TO_GRANT, $sformatf("round %0d: %s after the release of semaphore %0d", round, waiter.name(), sem));
      checked++;
      step(6);
    end
    env.cluster.raw_release(lone[(round + 6) % lone.size()].thread, lone[(round + 6) % lone.size()].seq, sem, SEM_RELEASE);
    step(12);
  end

  // Request and release of one semaphore in one cycle by different threads, without and
  // with an earlier waiter, then by the owner itself
  for (int variant = 0; variant < 3; variant++) begin
    adc_packet holder;
    adc_packet asker;
    adc_packet earlier;
    sem_t sem;
    cycle_t released;
    cycle_t asked;
    holder = lone[variant];
    asker = (variant == 2) ? holder : lone[variant + 3];
    earlier = lone[variant + 5];
    sem = semx_sem(4 + variant);
    semx_mark();
    env.cluster.raw_request(holder.thread, holder.seq, sem, SEM_UNORDERED);
    semx_wait_grant(holder, sem, index);
    if (variant == 1) begin
      env.cluster.raw_request(earlier.thread, earlier.seq, sem, SEM_UNORDERED);
      step(10);
    end
    semx_mark();
    env.cluster.raw_release(holder.thread, holder.seq, sem, SEM_RELEASE);
    env.cluster.raw_request(asker.thread, asker.seq, sem, SEM_UNORDERED);
    semx_wait_release(holder, sem, released);
    semx_wait_request(asker, sem, asked);
    if (released != asked)
      adc_tb_report::error($sformatf("variant %0d: release in cycle %0d and request in cycle %0d, not in one cycle", variant, released, asked));
    if (variant == 0) begin
      semx_wait_grant(asker, sem, index);
      semx_expect_at(index, asked, SEM_REQUEST_TO_GRANT, $sformatf("%s asking in the cycle of the release", asker.name()));
      checked++;
    end else if (variant == 1) begin
      cycle_t second;
      semx_wait_grant(earlier, sem, index);
      semx_expect_at(index, released, SEM_RELEASE_TO_GRANT, $sformatf("%s waiting before the release", earlier.name()));
      step(5);
      if (semx_grant_index(asker, sem) >= 0) adc_tb_report::error($sformatf("%s was granted ahead of the earlier waiter's release", asker.name()));
      env.cluster.raw_release(earlier.thread, earlier.seq, sem, SEM_RELEASE);
      semx_wait_release(earlier, sem, second);
      semx_wait_grant(asker, sem, index);
      semx_expect_at(index, second, SEM_RELEASE_TO_GRANT, $sformatf("%s behind the earlier waiter", asker.name()));
      checked += 2;
    end else begin
      semx_wait_grant(asker, sem, index);
      if (index >= 0 && semx_grants[index].gnt.status != GNT_ERR_REQUEST)
        adc_tb_report::error($sformatf("owner asking in the cycle of its release got %s, expected GNT_ERR_REQUEST", semx_grants[index].gnt.status.name()));
      checked++;
    end
    if (variant != 2) env.cluster.raw_release(asker.thread, asker.seq, sem, SEM_RELEASE);
    step(12);
  end

  // A waiter freed by a release and a request of another semaphore, swept around each
  // other. When both become candidates in one cycle the round-robin decides.
  for (int offset = -3; offset <= 3; offset++)
    for (int turn = 0; turn < 2; turn++) begin
      adc_packet holder;
      adc_packet waiter;
      adc_packet asker;
      sem_t freed_sem;
      sem_t asked_sem;
      cycle_t released;
      cycle_t asked;
      cycle_t freed_ready;
      cycle_t asked_ready;
      int freed_index;
      int asked_index;
      int trial;
      trial = 2 * (offset + 3) + turn;
      holder = lone[trial % 8];
      waiter = lone[(trial + 3) % 8];
      asker = lone[(trial + 6) % 8];
      freed_sem = semx_sem(trial);
      asked_sem = semx_sem(trial + 1 + turn * (NUM_SEMS / 2));
      if (asked_sem == freed_sem) asked_sem = semx_sem(trial + 1);
      semx_mark();
      env.cluster.raw_request(holder.thread, holder.seq, freed_sem, SEM_UNORDERED);
      semx_wait_grant(holder, freed_sem, index);
      env.cluster.raw_request(waiter.thread, waiter.seq, freed_sem, SEM_UNORDERED);

      // In the second turn a grant of the semaphore just below the freed one moves the
      // round-robin position, so that the freed semaphore wins a meeting
      if (turn == 1) begin
        adc_packet mover;
        sem_t below;
        mover = lone[(trial + 1) % 8];
        below = sem_t'((int'(freed_sem) + NUM_SEMS - 1) % NUM_SEMS);
        env.cluster.raw_request(mover.thread, mover.seq, below, SEM_UNORDERED);
        semx_wait_grant(mover, below, index);
        env.cluster.raw_release(mover.thread, mover.seq, below, SEM_RELEASE);
      end
      step(10);
      if (offset < 0) begin
        env.cluster.raw_request(asker.thread, asker.seq, asked_sem, SEM_UNORDERED);
        step(-offset);
        env.cluster.raw_release(holder.thread, holder.seq, freed_sem, SEM_RELEASE);
      end else begin
        env.cluster.raw_release(holder.thread, holder.seq, freed_sem, SEM_RELEASE);
        step(offset);
        env.cluster.raw_request(asker.thread, asker.seq, asked_sem, SEM_UNORDERED);
      end
      semx_wait_release(holder, freed_sem, released);
      semx_wait_request(asker, asked_sem, asked);
      semx_wait_grant(waiter, freed_sem, freed_index);
      semx_wait_grant(asker, asked_sem, asked_index);
      if (freed_index < 0 || asked_index < 0) return;

      // First cycle each can be selected in
      freed_ready = released + 2;
      asked_ready = asked + 3;
      if (freed_ready == asked_ready) begin
        if (semx_first_of(freed_sem, asked_sem)) begin
          asked_ready++;
          freed_first++;
        end else begin
          freed_ready++;
          asked_first++;
        end
      end
      semx_expect_at(freed_index, freed_ready - 2, 4, $sformatf("offset %0d: %s freed on semaphore %0d", offset, waiter.name(), freed_sem));
      semx_expect_at(asked_index, asked_ready - 3, 5, $sformatf("offset %0d: %s asking for semaphore %0d", offset, asker.name(), asked_sem));
      checked += 2;
      env.cluster.raw_release(waiter.thread, waiter.seq, freed_sem, SEM_RELEASE);
      env.cluster.raw_release(asker.thread, asker.seq, asked_sem, SEM_RELEASE);
      step(12);
    end

  foreach (lone[i]) finish_after(lone[i], 0, plain_completion(lone[i], OP_ENQUEUE, 1));
  foreach (lone[i]) wait_released(lone[i]);
  measure("sem_latency_grants_checked", $sformatf("%0d", checked));
  measure("sem_latency_meetings_freed_first", $sformatf("%0d", freed_first));
  measure("sem_latency_meetings_asked_first", $sformatf("%0d", asked_first));
  if (freed_first == 0 || asked_first == 0)
    adc_tb_report::error("two semaphores that became grant candidates in one cycle were not taken in both orders");
  finish_traffic();
endtask

// Completion with a re-tag, made before the dispatch from the descriptor just pushed
function automatic completion_t semx_retag_completion(int unsigned target);
  completion_t cmp;
  desc_t desc;
  desc = env.source.queued[CLASS_DATA][$];
  cmp = '0;
  cmp.op = OP_ENQUEUE;
  cmp.copies = 1;
  cmp.queues[0] = queue_t'($urandom_range(cfg.num_queues() - 1, 0));
  cmp.handle = desc.handle;
  cmp.length = desc.length;
  cmp.retag = 1;
  cmp.retag_domain = domain_t'(target);
  return cmp;
endfunction

// Ordered grants of one semaphore in one domain, in the order they were shown
function automatic void semx_ordered_grants(sem_t sem, adc_packet members[$], ref adc_packet granted[$]);
  granted.delete();
  foreach (semx_grants[i])
    if (semx_grants[i].gnt.status == GNT_OK && semx_grants[i].gnt.sem == sem)
      foreach (members[m])
        if (members[m].thread == semx_grants[i].gnt.thread && members[m].seq == semx_grants[i].gnt.seq) granted.push_back(members[m]);
endfunction

// Many threads of several domains ask for two semaphores in order, in shuffled order and
// with releases of other threads in the same cycles. Some pass by a skip, some by their
// completion, and some complete with a re-tag into another domain of the set while its
// threads still wait for their turn. Unordered threads of other domains share the
// semaphores. Each domain's ordered grants of a semaphore must follow its dispatch order.
task automatic test_sem_ordered_mix();
  int unsigned domain_count;
  int unsigned per_domain;
  int unsigned strangers;
  int unsigned rounds;
  int unsigned retags;
  int unsigned compared;
  sem_t sems[2];
  directed_mode();
  bring_up();
  fork
    semx_watch();
  join_none
  domain_count = 3;
  per_domain = (NUM_THREADS >= 64) ? 12 : 6;
  strangers = (NUM_THREADS >= 64) ? 8 : 4;
  rounds = 4;
  retags = 0;
  compared = 0;
  sems = '{semx_sem(5), semx_sem(6)};

  for (int round = 0; round < rounds; round++) begin
    int unsigned domains[3];
    int unsigned ids[$];
    int unsigned owner_domain[int unsigned];
    bit asks[int unsigned][2];
    adc_packet members[3][$];
    adc_packet others[$];
    foreach (domains[d]) domains[d] = (600 + 4 * round + d) % NUM_DOMAINS;
    semx_clear();

    // Descriptors of the domains interleaved at random, each with its program
    for (int i = 0; i < domain_count * per_domain; i++) begin
      action_t steps[$];
      int unsigned d;
      int unsigned id;
      d = $urandom_range(domain_count - 1, 0);
      id = env.source.push(CLASS_DATA, domains[d]);
      ids.push_back(id);
      owner_domain[id] = d;
      asks[id] = '{0, 0};
      steps.push_back(env.cluster.wait_action($urandom_range(40, 2)));
      for (int s = 0; s < 2; s++)
        if (chance(s == 0 ? 80 : 50)) begin
          int unsigned which;
          which = (s == 0) ? $urandom_range(1, 0) : (asks[id][0] ? 1 : 0);
          if (asks[id][which]) continue;
          asks[id][which] = 1;
          steps.push_back(env.cluster.sem_action(ACT_REQUEST, sems[which], SEM_ORDERED));
          steps.push_back(env.cluster.wait_action($urandom_range(5, 0)));
          steps.push_back(env.cluster.sem_action(ACT_RELEASE, sems[which], SEM_ORDERED));
        end
      if (chance(50)) steps.push_back(env.cluster.simple(ACT_SKIP));
      steps.push_back(env.cluster.wait_action($urandom_range(30, 0)));
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      env.cluster.plan(id, steps);
      if (chance(20)) begin
        env.cluster.planned_cmp[id] = semx_retag_completion(domains[(d + 1 + $urandom_range(domain_count - 2, 0)) % domain_count]);
        retags++;
      end
    end

    // Unordered traffic of other domains on the same semaphores
    for (int i = 0; i < strangers; i++) begin
      action_t steps[$];
      int unsigned id;
      id = env.source.push(CLASS_DATA, (640 + 8 * round + i) % NUM_DOMAINS);
      steps.push_back(env.cluster.wait_action($urandom_range(50, 0)));
      for (int r = 0; r < 3; r++) begin
        steps.push_back(env.cluster.sem_action(ACT_REQUEST, sems[$urandom_range(1, 0)], SEM_UNORDERED));
        steps.push_back(env.cluster.wait_action($urandom_range(4, 0)));
        steps.push_back(env.cluster.sem_action(ACT_RELEASE, steps[steps.size() - 2].sem, SEM_UNORDERED));
      end
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      env.cluster.plan(id, steps);
      ids.push_back(id);
    end

    foreach (ids[i]) begin
      adc_packet packet;
      wait_dispatch(ids[i], packet);
      if (owner_domain.exists(ids[i])) members[owner_domain[ids[i]]].push_back(packet);
      else others.push_back(packet);
    end
    foreach (members[d, i]) wait_released(members[d][i], 20000);
    foreach (others[i]) wait_released(others[i], 20000);

    // Dispatch order within each domain, among the threads that asked
    foreach (members[d])
      for (int s = 0; s < 2; s++) begin
        adc_packet expected[$];
        adc_packet granted[$];
        foreach (members[d][i]) if (asks[members[d][i].id][s]) expected.push_back(members[d][i]);
        semx_ordered_grants(sems[s], members[d], granted);
        if (granted.size() != expected.size())
          adc_tb_report::error($sformatf("round %0d domain %0d semaphore %0d: %0d ordered grants, expected %0d",
                                         round, domains[d], sems[s], granted.size(), expected.size()));
        foreach (expected[i])
          if (i < granted.size() && granted[i] != expected[i]) begin
            adc_tb_report::error($sformatf("round %0d domain %0d semaphore %0d: ordered grant %0d went to %s, expected %s",
                                           round, domains[d], sems[s], i, granted[i].name(), expected[i].name()));
            break;
          end
        compared += expected.size();
      end
    measure($sformatf("sem_ordered_mix_round%0d_request_release_cycles", round), $sformatf("%0d", semx_same_cycle));
    measure($sformatf("sem_ordered_mix_round%0d_same_semaphore_cycles", round), $sformatf("%0d", semx_same_cycle_sem));
    if (semx_same_cycle == 0) adc_tb_report::error($sformatf("round %0d: no request and release were taken in one cycle", round));
    step(20);
  end
  measure("sem_ordered_mix_grants_compared", $sformatf("%0d", compared));
  measure("sem_ordered_mix_retags", $sformatf("%0d", retags));
  if (retags == 0) adc_tb_report::error("no thread completed with a re-tag into another domain of the set");
  finish_traffic();
endtask

// Unordered requests from threads of both completion ports on three semaphores, with
// releases and requests of different semaphores in one cycle and a stalled grant port.
// Each semaphore's grants must follow its request handshakes, and a stall must hold
// neither input channel.
task automatic test_sem_unordered_mix();
  int unsigned threads;
  int unsigned compared;
  int unsigned stall_checked;
  int unsigned mixed_cycles;
  sem_t sems[3];
  directed_mode();
  cfg.gnt_ready_pct = 60;
  bring_up();
  fork
    semx_watch();
  join_none
  threads = (NUM_THREADS >= 64) ? 48 : 24;
  sems = '{semx_sem(1), semx_sem(2), semx_sem(NUM_SEMS - 1)};
  compared = 0;
  stall_checked = 0;
  mixed_cycles = 0;

  for (int round = 0; round < 3; round++) begin
    int unsigned ids[$];
    adc_packet packets[$];
    int unsigned ports[2];
    semx_clear();
    for (int i = 0; i < threads; i++) begin
      action_t steps[$];
      int unsigned id;
      id = env.source.push(CLASS_DATA, (700 + 64 * round + i) % NUM_DOMAINS);
      steps.push_back(env.cluster.wait_action($urandom_range(30, 0)));
      for (int r = 0; r < 2; r++) begin
        sem_t sem;
        sem = sems[$urandom_range(2, 0)];
        steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem, SEM_UNORDERED));
        steps.push_back(env.cluster.wait_action($urandom_range(round == 1 ? 40 : 6, 0)));
        steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem, SEM_UNORDERED));
      end
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      env.cluster.plan(id, steps);
      ids.push_back(id);
    end
    ports = '{0, 0};
    foreach (ids[i]) begin
      adc_packet packet;
      wait_dispatch(ids[i], packet);
      packets.push_back(packet);
      ports[packet.thread[THREAD_W-1]]++;
    end
    if (ports[0] == 0 || ports[1] == 0) adc_tb_report::error($sformatf("round %0d: threads of one completion port only", round));

    // In the middle round the grant port stops for 200 cycles while holders release and
    // others ask
    if (round == 1) begin
      step(20);
      cfg.gnt_ready_pct = 0;
      step(2);
      for (int c = 0; c < 200; c++) begin
        step();
        stall_checked++;
        if (!vif.sem_req_ready || !vif.sem_rel_ready)
          adc_tb_report::error($sformatf("semaphore %s channel held not ready while only the grant port stalls",
                                         vif.sem_req_ready ? "release" : "request"));
        if (vif.sem_gnt_valid && vif.sem_gnt_ready) adc_tb_report::error("grant taken while the grant port is stalled");
      end
      cfg.gnt_ready_pct = 60;
    end
    foreach (packets[i]) wait_released(packets[i], 20000);

    // Grants of each semaphore in the order of its request handshakes
    foreach (sems[s]) begin
      semx_request_t asked[$];
      semx_grant_t granted[$];
      foreach (semx_requests[i]) if (semx_requests[i].req.sem == sems[s]) asked.push_back(semx_requests[i]);
      foreach (semx_grants[i]) if (semx_grants[i].gnt.sem == sems[s]) granted.push_back(semx_grants[i]);
      if (asked.size() != granted.size())
        adc_tb_report::error($sformatf("round %0d semaphore %0d: %0d requests and %0d grants", round, sems[s], asked.size(), granted.size()));
      foreach (asked[i])
        if (i < granted.size()) begin
          if (granted[i].gnt.thread != asked[i].req.thread || granted[i].gnt.seq != asked[i].req.seq || granted[i].gnt.status != GNT_OK) begin
            adc_tb_report::error($sformatf("round %0d semaphore %0d: grant %0d went to thread %0d seq %0d with %s, expected the request of thread %0d seq %0d in cycle %0d",
                                           round, sems[s], i, granted[i].gnt.thread, granted[i].gnt.seq, granted[i].gnt.status.name(),
                                           asked[i].req.thread, asked[i].req.seq, asked[i].cycle));
            break;
          end
          compared++;
        end
    end
    mixed_cycles += semx_same_cycle_other;
    measure($sformatf("sem_unordered_mix_round%0d_stalled_grant_cycles", round), $sformatf("%0d", semx_stall_cycles));
    step(20);
  end
  measure("sem_unordered_mix_grants_compared", $sformatf("%0d", compared));
  measure("sem_unordered_mix_request_release_cycles", $sformatf("%0d", mixed_cycles));
  if (mixed_cycles == 0) adc_tb_report::error("no request and release of different semaphores were taken in one cycle");
  if (stall_checked != 200) adc_tb_report::error("the grant stall was not run");
  finish_traffic();
endtask

int unsigned semx_domain = 800;

// One packet in a domain of its own, idle until the test gives it a program
task automatic semx_single(output adc_packet packet, input int domain = -1);
  int unsigned id;
  if (domain < 0) begin
    semx_domain = (semx_domain + 1 >= NUM_DOMAINS) ? 800 % NUM_DOMAINS : semx_domain + 1;
    domain = semx_domain;
  end
  id = env.source.push(CLASS_DATA, domain);
  wait_dispatch(id, packet);
endtask

function automatic void semx_give(adc_packet packet, action_kind_e first, sem_t sem, sem_mode_e mode, int unsigned hold = 0);
  action_t steps[$];
  steps.push_back(env.cluster.sem_action(first, sem, mode));
  if (first == ACT_REQUEST) begin
    steps.push_back(env.cluster.wait_action(hold));
    steps.push_back(env.cluster.sem_action(ACT_RELEASE, sem, mode));
  end
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.give(packet.thread, steps);
endfunction

// A holder that keeps its semaphore until the test lets it go
function automatic void semx_hold(adc_packet packet, sem_t sem, sem_mode_e mode);
  action_t steps[$];
  steps.push_back(env.cluster.sem_action(ACT_REQUEST, sem, mode));
  steps.push_back(env.cluster.simple(ACT_HANG));
  env.cluster.give(packet.thread, steps);
endfunction

// Expiry and flush of holders and of waiters, ordered and unordered. Holders that expire
// or are flushed lose their semaphore to the next waiter and are logged as revoked, and
// waiters that expire or are flushed are never granted and let the next waiter through.
task automatic test_sem_ends();
  int unsigned limit;
  int unsigned rounds;
  int index;
  directed_mode();
  limit = 2000;
  cfg.wdog_limit = limit;
  bring_up();
  fork
    semx_watch();
  join_none
  rounds = 2;

  for (int round = 0; round < rounds; round++) begin
    adc_packet held_expiry;
    adc_packet turn_waiter;
    adc_packet queue_expiry;
    adc_packet blocker;
    adc_packet behind;
    adc_packet held_flush;
    adc_packet turn_flush;
    adc_packet queue_flush;
    adc_packet holder;
    adc_packet after_holder;
    adc_packet after_waiter;
    adc_packet trigger;
    sem_t sems[4];
    int unsigned flush_domain;
    int unsigned id;
    cycle_t released;
    foreach (sems[i]) sems[i] = semx_sem(4 * round + i);
    flush_domain = (900 + round) % NUM_DOMAINS;
    semx_clear();

    // Expiry of a holder with a younger thread of its domain waiting for the turn, and of
    // an ordered waiter queued behind a holder, with another waiter behind it
    semx_single(held_expiry);
    semx_hold(held_expiry, sems[0], SEM_ORDERED);
    semx_wait_grant(held_expiry, sems[0], index);
    step(100);
    semx_single(turn_waiter, held_expiry.domain());
    semx_give(turn_waiter, ACT_REQUEST, sems[0], SEM_ORDERED);
    semx_single(queue_expiry);
    step(150);
    semx_single(blocker);
    semx_hold(blocker, sems[1], SEM_UNORDERED);
    semx_wait_grant(blocker, sems[1], index);
    semx_give(queue_expiry, ACT_REQUEST, sems[1], SEM_ORDERED);
    wait_request(queue_expiry, sems[1]);
    step(4);
    semx_single(behind);
    semx_give(behind, ACT_REQUEST, sems[1], SEM_UNORDERED);
    wait_request(behind, sems[1]);

    while (!held_expiry.timed_out || !queue_expiry.timed_out) begin
      if (cycle > queue_expiry.dispatch_cycle + limit + 100) begin
        finish_test($sformatf("round %0d: the holder or the queued waiter did not expire", round));
        return;
      end
      step();
    end
    semx_wait_grant(turn_waiter, sems[0], index);
    if (index >= 0 && semx_grants[index].shown <= held_expiry.expiry_cycle)
      adc_tb_report::error($sformatf("%s was granted in cycle %0d, before the holder's expiry in cycle %0d",
                                     turn_waiter.name(), semx_grants[index].shown, held_expiry.expiry_cycle));
    if (index >= 0) measure($sformatf("sem_ends_round%0d_expiry_to_turn_grant", round), $sformatf("%0d", semx_grants[index].shown - held_expiry.expiry_cycle));
    step(20);
    begin
      action_t steps[$];
      steps.push_back(env.cluster.sem_action(ACT_RELEASE, sems[1], SEM_UNORDERED));
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      resume(blocker, steps);
    end
    semx_wait_release(blocker, sems[1], released);
    semx_wait_grant(behind, sems[1], index);
    semx_expect_at(index, released, SEM_RELEASE_TO_GRANT, $sformatf("round %0d: %s behind an expired waiter", round, behind.name()));
    if (semx_grant_index(queue_expiry, sems[1]) >= 0)
      adc_tb_report::error($sformatf("round %0d: %s was granted after it expired in the queue", round, queue_expiry.name()));
    wait_released(turn_waiter, 4000);
    wait_released(blocker, 4000);
    wait_released(behind, 4000);
    wait_released(held_expiry, 4000);
    wait_released(queue_expiry, 4000);

    // Flush of a holder with a younger thread of its domain waiting for the turn, and of an
    // unordered waiter queued behind a holder of another domain, with waiters behind both
    semx_single(held_flush, flush_domain);
    semx_hold(held_flush, sems[2], SEM_ORDERED);
    semx_wait_grant(held_flush, sems[2], index);
    semx_single(turn_flush, flush_domain);
    semx_give(turn_flush, ACT_REQUEST, sems[2], SEM_ORDERED);
    semx_single(holder);
    semx_hold(holder, sems[3], SEM_UNORDERED);
    semx_wait_grant(holder, sems[3], index);
    semx_single(queue_flush, flush_domain);
    semx_give(queue_flush, ACT_REQUEST, sems[3], SEM_UNORDERED);
    wait_request(queue_flush, sems[3]);
    step(4);

    // The waiter behind the flushed holder keeps the semaphore for longer than the flush can
    // take, so that the younger thread of the flushed domain is revoked before it could join
    semx_single(after_holder);
    semx_give(after_holder, ACT_REQUEST, sems[2], SEM_UNORDERED, 2 * NUM_THREADS + 40);
    wait_request(after_holder, sems[2]);
    semx_single(after_waiter);
    semx_give(after_waiter, ACT_REQUEST, sems[3], SEM_UNORDERED);
    wait_request(after_waiter, sems[3]);
    step(10);

    env.model.flush_domain[flush_domain] = 1;
    if (!flip_domain_entry(flush_domain)) begin
      finish_test("parity injection path not given");
      return;
    end
    id = env.source.push(CLASS_DATA, flush_domain);
    quick_plan(id, 3);
    wait_dispatch(id, trigger, 3000);
    env.model.log_exact(ERR_PARITY_DOMAIN, trigger.thread, flush_domain);
    env.model.log_exact(ERR_FLUSH, trigger.thread, flush_domain);
    if (!held_flush.flushed || !turn_flush.flushed || !queue_flush.flushed)
      adc_tb_report::error($sformatf("round %0d: not every thread of domain %0d was flushed", round, flush_domain));
    semx_wait_grant(after_holder, sems[2], index, 3000);
    if (index >= 0) measure($sformatf("sem_ends_round%0d_drop_to_revoked_grant", round), $sformatf("%0d", int'(semx_grants[index].shown - held_flush.first_record_cycle)));
    step(20);
    begin
      action_t steps[$];
      steps.push_back(env.cluster.sem_action(ACT_RELEASE, sems[3], SEM_UNORDERED));
      steps.push_back(env.cluster.simple(ACT_COMPLETE));
      resume(holder, steps);
    end
    semx_wait_release(holder, sems[3], released);
    semx_wait_grant(after_waiter, sems[3], index);
    semx_expect_at(index, released, SEM_RELEASE_TO_GRANT, $sformatf("round %0d: %s behind a flushed waiter", round, after_waiter.name()));
    wait_released(after_holder, 4000);
    wait_released(after_waiter, 4000);
    wait_released(holder, 4000);
    wait_released(trigger, 4000);
    if (semx_grant_index(turn_flush, sems[2]) >= 0)
      adc_tb_report::error($sformatf("round %0d: %s was granted after its domain was flushed", round, turn_flush.name()));
    if (semx_grant_index(queue_flush, sems[3]) >= 0)
      adc_tb_report::error($sformatf("round %0d: %s was granted after its domain was flushed", round, queue_flush.name()));
    step(40);
  end
  finish_traffic();

  // The two holders of each round never release, so each round revokes two semaphores
  reg_expect(REG_CNT_ERR + 4 * ERR_SEM_REVOKE, 2 * rounds, "CNT_ERR semaphore revokes");
endtask

task automatic run_semx_test(output bit found);
  found = 1;
  case (test_name)
    "sem_latency": test_sem_latency();
    "sem_ordered_mix": test_sem_ordered_mix();
    "sem_unordered_mix": test_sem_unordered_mix();
    "sem_ends": test_sem_ends();
    default: found = 0;
  endcase
endtask
