// Stimulus and response agents: descriptor source, core cluster, queue manager, APB

typedef virtual adc_tb_if adc_vif_t;

// Descriptor source
class adc_source;
  adc_tb_cfg    cfg;
  adc_vif_t     vif;
  adc_ref_model model;

  desc_t       queued[3][$];
  bit          shown[3];
  desc_t       current[3];
  int unsigned next_id = 1;
  int unsigned generated;
  int unsigned accepted;

  function new(adc_tb_cfg cfg, adc_vif_t vif, adc_ref_model model);
    this.cfg = cfg;
    this.vif = vif;
    this.model = model;
  endfunction

  function int unsigned random_domain();
    if (chance(cfg.hot_pct)) return cfg.hot_domain;
    return $urandom_range(cfg.domain_hi, cfg.domain_lo);
  endfunction

  // New descriptor with a fresh handle; returns its packet id
  function int unsigned make(class_e cls, int unsigned domain, output desc_t desc);
    desc = '0;
    desc.domain = domain_t'(domain);
    desc.length = length_t'($urandom_range(16383, 40));
    desc.handle = handle_t'(next_id);
    desc.opaque = {$urandom(), $urandom()};
    desc.reserved_hi = '0;
    desc.reserved_lo = '0;
    return next_id++;
  endfunction

  function int unsigned push(class_e cls, int unsigned domain);
    desc_t desc;
    int unsigned id;
    id = make(cls, domain, desc);
    queued[cls].push_back(desc);
    return id;
  endfunction

  function class_e random_class();
    int unsigned pick;
    pick = $urandom_range(cfg.data_weight + cfg.ctrl_weight + cfg.timer_weight - 1, 0);
    if (pick < cfg.data_weight) return CLASS_DATA;
    if (pick < cfg.data_weight + cfg.ctrl_weight) return CLASS_CTRL;
    return CLASS_TIMER;
  endfunction

  function bit done();
    return (!cfg.auto_source || generated >= cfg.packets) && pending() == 0;
  endfunction

  function int unsigned pending();
    return queued[0].size() + queued[1].size() + queued[2].size() + shown[0] + shown[1] + shown[2];
  endfunction

  function void sample(cycle_t cycle);
    bit valid[3];
    bit ready[3];
    valid = '{vif.s_data_tvalid, vif.s_ctrl_tvalid, vif.s_tmr_tvalid};
    ready = '{vif.s_data_tready, vif.s_ctrl_tready, vif.s_tmr_tready};
    for (int c = 0; c < 3; c++)
      if (valid[c] && ready[c]) begin
        void'(model.on_desc(class_e'(c), current[c], cycle));
        shown[c] = 0;
        accepted++;
      end

    // Keep a short backlog per class
    if (cfg.auto_source)
      while (generated < cfg.packets && queued[0].size() + queued[1].size() + queued[2].size() < 3) begin
        void'(push(random_class(), random_domain()));
        generated++;
      end

    for (int c = 0; c < 3; c++)
      if (!shown[c] && queued[c].size() != 0 && chance(cfg.source_valid_pct)) begin
        current[c] = queued[c].pop_front();
        shown[c] = 1;
      end
  endfunction

  function void drive();
    vif.s_data_tvalid = shown[0];
    vif.s_data_tdata = current[0];
    vif.s_ctrl_tvalid = shown[1];
    vif.s_ctrl_tdata = current[1];
    vif.s_tmr_tvalid = shown[2];
    vif.s_tmr_tdata = current[2];
  endfunction
endclass

// Thread program steps
typedef enum {
  ACT_WAIT,
  ACT_REQUEST,
  ACT_RELEASE,
  ACT_SKIP,
  ACT_COMPLETE,
  ACT_COMPLETE_AT,
  ACT_HANG,
  ACT_REQUEST_NOWAIT,
  ACT_COMPLETE_AFTER
} action_kind_e;

typedef struct {
  action_kind_e kind;
  int unsigned  count;
  sem_t         sem;
  sem_mode_e    mode;
  cycle_t       at;
} action_t;

typedef enum {
  BLOCK_NONE,
  BLOCK_CHANNEL,
  BLOCK_GRANT,
  BLOCK_COMPLETION,
  BLOCK_HUNG
} block_e;

class adc_thread_ctx;
  bit          busy;
  int unsigned generation;
  thread_t     thread;
  seq_t        seq;
  desc_t       desc;
  class_e      cls;
  cycle_t      dispatch_cycle;
  action_t     steps[$];
  block_e      block;
  completion_t cmp;
  cycle_t      giveup = -1;
  bit          hangs_for_good;
  sem_t        held[$];
  bit          waiting_test;
endclass

typedef struct {
  thread_t     thread;
  int unsigned generation;
  bit          real_one;
  cycle_t      at;
  completion_t cmp;
} cmp_item_t;

typedef struct {
  thread_t     thread;
  int unsigned generation;
  sem_req_t    req;
  sem_rel_t    rel;
} sem_item_t;

// Core cluster: runs the threads and drives completions and semaphore traffic
class adc_cluster;
  adc_tb_cfg    cfg;
  adc_vif_t     vif;
  adc_ref_model model;

  adc_thread_ctx ctx[NUM_THREADS];
  action_t       planned[int unsigned][$];
  completion_t   planned_cmp[int unsigned];
  bit            plan_hang[int unsigned];

  // Channels
  bit        dsp_ready;
  cmp_item_t cmp_ready_list[2][$];
  cmp_item_t cmp_later[2][$];
  bit        cmp_shown[2];
  cmp_item_t cmp_current[2];
  sem_item_t req_list[$];
  bit        req_shown;
  sem_item_t req_current;
  sem_item_t rel_list[$];
  bit        rel_shown;
  sem_item_t rel_current;
  bit        gnt_ready;

  // Completions kept for duplicates and stale copies
  completion_t last_cmp[NUM_THREADS];
  bit          last_cmp_valid[NUM_THREADS];
  int unsigned hung_forever;
  int unsigned completions_sent;
  cycle_t      now;

  function new(adc_tb_cfg cfg, adc_vif_t vif, adc_ref_model model);
    this.cfg = cfg;
    this.vif = vif;
    this.model = model;
    foreach (ctx[t]) begin
      ctx[t] = new();
      ctx[t].thread = thread_t'(t);
    end
  endfunction

  function void reset();
    foreach (ctx[t]) begin
      ctx[t].busy = 0;
      ctx[t].generation++;
      ctx[t].steps.delete();
      ctx[t].held.delete();
      ctx[t].block = BLOCK_NONE;
    end
    for (int p = 0; p < 2; p++) begin
      cmp_ready_list[p].delete();
      cmp_later[p].delete();
      cmp_shown[p] = 0;
    end
    req_list.delete();
    rel_list.delete();
    req_shown = 0;
    rel_shown = 0;
    last_cmp_valid = '{default: 0};
    hung_forever = 0;
  endfunction

  function bit idle();
    foreach (ctx[t])
      if (ctx[t].busy && !ctx[t].hangs_for_good && !(ctx[t].block == BLOCK_HUNG && ctx[t].giveup < 0)) return 0;
    return cmp_later[0].size() == 0 && cmp_later[1].size() == 0 && !cmp_shown[0] && !cmp_shown[1] &&
           !req_shown && !rel_shown;
  endfunction

  // Outcome chosen by the knobs
  function completion_t random_completion(adc_thread_ctx thread_ctx);
    completion_t cmp;
    int unsigned pick;
    cmp = '0;
    cmp.thread = thread_ctx.thread;
    cmp.seq = thread_ctx.seq;
    cmp.handle = thread_ctx.desc.handle;
    cmp.length = thread_ctx.desc.length;
    if (chance(cfg.rewrite_pct)) begin
      cmp.handle = thread_ctx.desc.handle | HANDLE_REWRITE;
      cmp.length = length_t'($urandom_range(16383, 1));
    end
    cmp.copies = 1;
    cmp.queues[0] = queue_t'($urandom_range(cfg.num_queues() - 1, 0));
    pick = $urandom_range(99, 0);
    if (pick < cfg.drop_pct) begin
      cmp.op = OP_DROP;
    end else if (pick < cfg.drop_pct + cfg.copies_pct && cfg.build == BUILD_EGRESS) begin
      cmp.op = OP_COPIES;
      cmp.copies = NCOPIES_W'($urandom_range(MAX_COPIES, 1));
      for (int i = 0; i < MAX_COPIES; i++) cmp.queues[i] = queue_t'($urandom_range(cfg.num_queues() - 1, 0));
    end else begin
      cmp.op = OP_ENQUEUE;
    end
    if (chance(cfg.junk_field_pct)) begin
      if (cmp.op != OP_COPIES) cmp.copies = NCOPIES_W'($urandom());
      for (int i = (cmp.op == OP_COPIES) ? int'(cmp.copies) : 1; i < MAX_COPIES; i++) cmp.queues[i] = queue_t'($urandom());
    end
    if (chance(cfg.retag_pct)) begin
      cmp.retag = 1;
      cmp.retag_domain = domain_t'($urandom_range(cfg.retag_domain_hi, cfg.retag_domain_lo));
    end else if (chance(cfg.junk_field_pct)) begin
      cmp.retag_domain = domain_t'($urandom());
    end
    if (chance(cfg.malformed_pct)) cmp = malformed(cmp);
    return cmp;
  endfunction

  // Each way a completion can be malformed in this build
  function completion_t malformed(completion_t cmp);
    int unsigned pick;
    cmp.retag = 0;
    pick = $urandom_range(3, 0);
    if (cfg.build == BUILD_INGRESS) begin
      case (pick)
        0: begin
          cmp.op = OP_COPIES;
          cmp.copies = NCOPIES_W'($urandom_range(MAX_COPIES, 1));
        end
        1: begin
          cmp.op = OP_ENQUEUE;
          cmp.queues[0] = queue_t'($urandom_range(255, cfg.num_queues()));
        end
        2: begin
          cmp.op = OP_COPIES;
          cmp.copies = '0;
        end
        default: cmp.op = OP_RESERVED;
      endcase
    end else begin
      cmp.op = OP_COPIES;
      case (pick)
        0: cmp.copies = '0;
        1: cmp.copies = NCOPIES_W'($urandom_range(15, MAX_COPIES + 1));
        2: cmp.copies = NCOPIES_W'($urandom_range(15, MAX_COPIES + 1));
        default: cmp.op = OP_RESERVED;
      endcase
    end
    return cmp;
  endfunction

  function action_t wait_action(int unsigned count);
    action_t action;
    action = '{kind: ACT_WAIT, count: count, sem: '0, mode: SEM_UNORDERED, at: 0};
    return action;
  endfunction

  function action_t sem_action(action_kind_e kind, sem_t sem, sem_mode_e mode);
    action_t action;
    action = '{kind: kind, count: 0, sem: sem, mode: mode, at: 0};
    return action;
  endfunction

  function action_t simple(action_kind_e kind);
    action_t action;
    action = '{kind: kind, count: 0, sem: '0, mode: SEM_UNORDERED, at: 0};
    return action;
  endfunction

  function action_t complete_after(int unsigned count);
    action_t action;
    action = '{kind: ACT_COMPLETE_AFTER, count: count, sem: '0, mode: SEM_UNORDERED, at: 0};
    return action;
  endfunction

  function action_t complete_at(cycle_t at);
    action_t action;
    action = '{kind: ACT_COMPLETE_AT, count: 0, sem: '0, mode: SEM_UNORDERED, at: at};
    return action;
  endfunction

  // Random thread program
  function void random_program(adc_thread_ctx thread_ctx);
    int unsigned run;
    int unsigned lead_in;
    action_t steps[$];
    bit hang;
    run = $urandom_range(cfg.run_max, cfg.run_min);
    lead_in = $urandom_range(run, 0);
    steps.push_back(wait_action(lead_in));
    if (chance(cfg.sem_pct)) begin
      sem_mode_e mode;
      sem_t sem;
      int unsigned rounds;
      mode = chance(cfg.sem_ordered_pct) ? SEM_ORDERED : SEM_UNORDERED;
      rounds = chance(cfg.sem_second_pct) ? 2 : 1;
      for (int r = 0; r < rounds; r++) begin
        sem = sem_t'($urandom_range(cfg.sem_count - 1, 0));
        steps.push_back(sem_action(ACT_REQUEST, sem, mode));
        steps.push_back(wait_action($urandom_range(cfg.sem_hold_max, 0)));
        if (!(r == rounds - 1 && chance(cfg.sem_keep_pct))) steps.push_back(sem_action(ACT_RELEASE, sem, mode));
      end
      if (mode == SEM_ORDERED && chance(cfg.sem_skip_pct)) steps.push_back(simple(ACT_SKIP));
    end else if (chance(cfg.sem_skip_pct / 4)) begin
      steps.push_back(simple(ACT_SKIP));
    end
    steps.push_back(wait_action(run - lead_in));
    hang = chance(cfg.hang_pct);
    if (hang) steps.insert($urandom_range(steps.size(), 0), simple(ACT_HANG));
    steps.push_back(simple(ACT_COMPLETE));
    thread_ctx.steps = steps;
    if (hang && chance(cfg.hang_forever_pct)) begin
      thread_ctx.giveup = -1;
      thread_ctx.hangs_for_good = 1;
      hung_forever++;
    end else if (cfg.wdog_limit != 0) begin
      thread_ctx.giveup = thread_ctx.dispatch_cycle + cfg.wdog_limit + $urandom_range(cfg.late_delay_max, 1);
    end
  endfunction

  // Dispatch handshake
  function void on_dispatch(dispatch_t dispatch, cycle_t cycle);
    adc_thread_ctx thread_ctx;
    int unsigned id;
    thread_ctx = ctx[dispatch.thread];
    id = packet_id(dispatch.desc.handle);

    // Stale completion of the previous packet on this thread
    if (last_cmp_valid[dispatch.thread] && chance(cfg.stale_pct))
      later(last_cmp[dispatch.thread], cycle + $urandom_range(30, 1), dispatch.thread[THREAD_W-1]);

    // Unsent channel items of the previous packet are dropped
    drop_items(thread_ctx);
    thread_ctx.busy = 1;
    thread_ctx.generation++;
    thread_ctx.seq = dispatch.seq;
    thread_ctx.desc = dispatch.desc;
    thread_ctx.cls = dispatch.cls;
    thread_ctx.dispatch_cycle = cycle;
    thread_ctx.block = BLOCK_NONE;
    thread_ctx.held.delete();
    thread_ctx.giveup = -1;
    thread_ctx.hangs_for_good = 0;
    thread_ctx.waiting_test = 0;
    thread_ctx.cmp = random_completion(thread_ctx);
    if (planned_cmp.exists(id)) begin
      completion_t cmp;
      cmp = planned_cmp[id];
      cmp.thread = dispatch.thread;
      cmp.seq = dispatch.seq;
      thread_ctx.cmp = cmp;
      planned_cmp.delete(id);
    end
    if (planned.exists(id)) begin
      thread_ctx.steps = planned[id];
      planned.delete(id);
      foreach (thread_ctx.steps[i])
        if (thread_ctx.steps[i].kind == ACT_COMPLETE_AFTER) begin
          thread_ctx.steps[i].kind = ACT_COMPLETE_AT;
          thread_ctx.steps[i].at = cycle + thread_ctx.steps[i].count;
        end
    end else if (cfg.auto_cluster) begin
      random_program(thread_ctx);
    end else begin
      thread_ctx.steps.delete();
      thread_ctx.waiting_test = 1;
    end

    // Completion of a running thread on the wrong port
    if (chance(cfg.wrong_port_pct)) begin
      completion_t cmp;
      cmp = thread_ctx.cmp;
      later(cmp, cycle + $urandom_range(cfg.run_min + 1, 1), !dispatch.thread[THREAD_W-1]);
    end
  endfunction

  function void later(completion_t cmp, cycle_t at, bit port);
    cmp_item_t item;
    item = '{thread: cmp.thread, generation: 0, real_one: 0, at: at, cmp: cmp};
    cmp_later[port].push_back(item);
  endfunction

  function void drop_items(adc_thread_ctx thread_ctx);
    for (int i = req_list.size() - 1; i >= 0; i--) if (req_list[i].thread == thread_ctx.thread) req_list.delete(i);
    for (int i = rel_list.size() - 1; i >= 0; i--) if (rel_list[i].thread == thread_ctx.thread) rel_list.delete(i);
    for (int p = 0; p < 2; p++)
      for (int i = cmp_ready_list[p].size() - 1; i >= 0; i--)
        if (cmp_ready_list[p][i].real_one && cmp_ready_list[p][i].thread == thread_ctx.thread) cmp_ready_list[p].delete(i);
  endfunction

  // Program steps until the thread blocks
  function void run_thread(adc_thread_ctx thread_ctx);
    int unsigned port;
    port = thread_ctx.thread[THREAD_W-1];

    // A core whose thread was timed out gives up on it some time later
    if (thread_ctx.giveup < 0 && !thread_ctx.hangs_for_good && (thread_ctx.block == BLOCK_GRANT || thread_ctx.block == BLOCK_CHANNEL) &&
        model.by_thread[thread_ctx.thread] != null && model.by_thread[thread_ctx.thread].seq == thread_ctx.seq &&
        model.by_thread[thread_ctx.thread].state == PKT_TIMEOUT)
      thread_ctx.giveup = now + $urandom_range(cfg.late_delay_max, 1);
    if (thread_ctx.giveup >= 0 && now >= thread_ctx.giveup && thread_ctx.block != BLOCK_COMPLETION) begin
      drop_items(thread_ctx);
      thread_ctx.generation++;
      thread_ctx.steps.delete();
      thread_ctx.steps.push_back(simple(ACT_COMPLETE));
      thread_ctx.block = BLOCK_NONE;
      thread_ctx.giveup = -1;
    end
    while (thread_ctx.block == BLOCK_NONE && thread_ctx.steps.size() != 0) begin
      action_t action;
      sem_item_t item;
      cmp_item_t cmp_item;
      action = thread_ctx.steps[0];
      item.thread = thread_ctx.thread;
      item.generation = thread_ctx.generation;
      item.req = '{mode: action.mode, sem: action.sem, seq: thread_ctx.seq, thread: thread_ctx.thread};
      item.rel = '{op: (action.kind == ACT_SKIP) ? SEM_SKIP : SEM_RELEASE, sem: action.sem, seq: thread_ctx.seq, thread: thread_ctx.thread};
      case (action.kind)
        ACT_WAIT: begin
          if (action.count == 0) void'(thread_ctx.steps.pop_front());
          else begin
            thread_ctx.steps[0].count--;
            return;
          end
        end
        ACT_REQUEST: begin
          req_list.push_back(item);
          thread_ctx.block = BLOCK_GRANT;
        end
        ACT_RELEASE, ACT_SKIP: begin
          rel_list.push_back(item);
          thread_ctx.block = BLOCK_CHANNEL;
        end
        ACT_REQUEST_NOWAIT: begin
          req_list.push_back(item);
          void'(thread_ctx.steps.pop_front());
        end
        ACT_COMPLETE, ACT_COMPLETE_AT: begin
          if (action.kind == ACT_COMPLETE_AT && now + 1 < action.at) return;
          cmp_item = '{thread: thread_ctx.thread, generation: thread_ctx.generation, real_one: 1,
                       at: (action.kind == ACT_COMPLETE_AT) ? action.at : 0, cmp: thread_ctx.cmp};
          if (action.kind == ACT_COMPLETE_AT) cmp_later[port].push_front(cmp_item);
          else cmp_ready_list[port].push_back(cmp_item);
          thread_ctx.block = BLOCK_COMPLETION;
        end
        ACT_HANG: thread_ctx.block = BLOCK_HUNG;
        default: void'(thread_ctx.steps.pop_front());
      endcase
    end
  endfunction

  function bit gen_ok(thread_t thread, int unsigned generation);
    return ctx[thread].busy && ctx[thread].generation == generation;
  endfunction

  // Bad completion made up at the moment it is shown
  function completion_t unknown_completion(bit port);
    completion_t cmp;
    adc_thread_ctx thread_ctx;
    cmp = '0;
    cmp.thread = {port, PORT_THREAD_W'($urandom())};
    thread_ctx = ctx[cmp.thread];
    cmp.seq = {1'b1, 31'($urandom())};
    if (cmp.seq[STAMP_W-1:0] == thread_ctx.seq[STAMP_W-1:0]) cmp.seq[0] = !cmp.seq[0];
    cmp.op = OP_ENQUEUE;
    cmp.copies = 1;
    cmp.handle = $urandom();
    return cmp;
  endfunction

  function void sample(cycle_t cycle);
    bit cmp_valid[2];
    bit cmp_ready[2];
    now = cycle;

    // Handshakes seen this cycle
    cmp_valid = '{vif.cmp0_valid, vif.cmp1_valid};
    cmp_ready = '{vif.cmp0_ready, vif.cmp1_ready};
    for (int p = 0; p < 2; p++)
      if (cmp_valid[p] && cmp_ready[p]) begin
        cmp_item_t item;
        item = cmp_current[p];
        cmp_shown[p] = 0;
        completions_sent++;
        if (item.real_one && gen_ok(item.thread, item.generation)) begin
          ctx[item.thread].busy = 0;
          ctx[item.thread].block = BLOCK_NONE;
          ctx[item.thread].steps.delete();
          last_cmp[item.thread] = item.cmp;
          last_cmp_valid[item.thread] = 1;
          if (chance(cfg.duplicate_pct)) later(item.cmp, cycle + $urandom_range(20, 1), p[0]);
          if (chance(cfg.unknown_pct)) begin
            completion_t cmp;
            cmp = unknown_completion(p[0]);
            later(cmp, cycle + $urandom_range(20, 1), p[0]);
          end
        end
      end
    if (vif.sem_req_valid && vif.sem_req_ready) req_shown = 0;
    if (vif.sem_rel_valid && vif.sem_rel_ready) begin
      rel_shown = 0;
      if (gen_ok(rel_current.thread, rel_current.generation) && ctx[rel_current.thread].block == BLOCK_CHANNEL) begin
        void'(ctx[rel_current.thread].steps.pop_front());
        ctx[rel_current.thread].block = BLOCK_NONE;
      end
    end
    if (vif.sem_gnt_valid && vif.sem_gnt_ready) on_grant(vif.sem_gnt_data);

    // Thread programs
    foreach (ctx[t]) if (ctx[t].busy) run_thread(ctx[t]);

    // Next values of every channel
    dsp_ready = chance(cfg.dsp_ready_pct);
    gnt_ready = chance(cfg.gnt_ready_pct);
    for (int p = 0; p < 2; p++) begin
      if (cmp_shown[p]) continue;
      for (int i = 0; i < cmp_later[p].size(); i++)
        if (cmp_later[p][i].at <= cycle + 1) begin
          cmp_current[p] = cmp_later[p][i];
          cmp_later[p].delete(i);
          cmp_shown[p] = 1;
          break;
        end
      if (!cmp_shown[p] && cmp_ready_list[p].size() != 0 && !chance(cfg.cmp_idle_pct)) begin
        int unsigned pick;
        pick = $urandom_range(cmp_ready_list[p].size() - 1, 0);
        cmp_current[p] = cmp_ready_list[p][pick];
        cmp_ready_list[p].delete(pick);
        cmp_shown[p] = 1;
      end
      if (cmp_shown[p] && cmp_current[p].real_one && !gen_ok(cmp_current[p].thread, cmp_current[p].generation)) cmp_shown[p] = 0;
    end
    if (!req_shown && req_list.size() != 0 && !chance(cfg.sem_idle_pct)) begin
      int unsigned pick;
      pick = $urandom_range(req_list.size() - 1, 0);
      req_current = req_list[pick];
      req_list.delete(pick);
      req_shown = 1;
    end
    if (!rel_shown && rel_list.size() != 0 && !chance(cfg.sem_idle_pct)) begin
      int unsigned pick;
      pick = $urandom_range(rel_list.size() - 1, 0);
      rel_current = rel_list[pick];
      rel_list.delete(pick);
      rel_shown = 1;
    end
  endfunction

  function void on_grant(sem_gnt_t gnt);
    adc_thread_ctx thread_ctx;
    thread_ctx = ctx[gnt.thread];
    if (!thread_ctx.busy || thread_ctx.seq != gnt.seq || thread_ctx.block != BLOCK_GRANT) return;
    if (thread_ctx.steps.size() == 0 || thread_ctx.steps[0].sem != gnt.sem) return;
    void'(thread_ctx.steps.pop_front());
    thread_ctx.block = BLOCK_NONE;
    if (gnt.status == GNT_OK) begin
      thread_ctx.held.push_back(gnt.sem);
    end else begin
      foreach (thread_ctx.steps[i])
        if (thread_ctx.steps[i].kind == ACT_RELEASE && thread_ctx.steps[i].sem == gnt.sem) begin
          thread_ctx.steps.delete(i);
          break;
        end
    end
  endfunction

  function void drive();
    vif.dsp_ready = dsp_ready;
    vif.cmp0_valid = cmp_shown[0];
    vif.cmp0_data = cmp_current[0].cmp;
    vif.cmp1_valid = cmp_shown[1];
    vif.cmp1_data = cmp_current[1].cmp;
    vif.sem_req_valid = req_shown;
    vif.sem_req_data = req_current.req;
    vif.sem_rel_valid = rel_shown;
    vif.sem_rel_data = rel_current.rel;
    vif.sem_gnt_ready = gnt_ready;
  endfunction

  // Directed control from a test
  function void plan(int unsigned id, action_t steps[$]);
    planned[id] = steps;
  endfunction

  function void give(thread_t thread, action_t steps[$]);
    foreach (steps[i]) ctx[thread].steps.push_back(steps[i]);
    ctx[thread].waiting_test = 0;
  endfunction

  function void send_completion(bit port, completion_t cmp, cycle_t at);
    later(cmp, at, port);
  endfunction

  // Semaphore messages with any thread and sequence number
  function void raw_request(thread_t thread, seq_t seq, sem_t sem, sem_mode_e mode);
    sem_item_t item;
    item.thread = thread;
    item.generation = 0;
    item.req = '{mode: mode, sem: sem, seq: seq, thread: thread};
    item.rel = '0;
    req_list.push_back(item);
  endfunction

  function void raw_release(thread_t thread, seq_t seq, sem_t sem, sem_op_e op);
    sem_item_t item;
    item.thread = thread;
    item.generation = 0;
    item.req = '0;
    item.rel = '{op: op, sem: sem, seq: seq, thread: thread};
    rel_list.push_back(item);
  endfunction
endclass

// Queue manager: takes records with random backpressure
class adc_queue_manager;
  adc_tb_cfg    cfg;
  adc_vif_t     vif;
  adc_ref_model model;
  bit           ready;
  int unsigned  beats;
  int unsigned  records;
  cycle_t       last_beat_cycle = -1;

  function new(adc_tb_cfg cfg, adc_vif_t vif, adc_ref_model model);
    this.cfg = cfg;
    this.vif = vif;
    this.model = model;
  endfunction

  function int unsigned sample(cycle_t cycle);
    int unsigned taken;
    taken = 0;
    if (vif.m_enq_tvalid && vif.m_enq_tready) begin
      record_t lower;
      record_t upper;
      lower = vif.m_enq_tdata[RECORD_W-1:0];
      upper = vif.m_enq_tdata[AXIS_W-1:RECORD_W];
      beats++;
      last_beat_cycle = cycle;
      if (vif.m_enq_tkeep == 16'h00FF) begin
        model.on_record(lower, cycle);
        taken = 1;
      end else if (vif.m_enq_tkeep == 16'hFFFF) begin
        model.on_record(lower, cycle);
        model.on_record(upper, cycle);
        taken = 2;
      end else begin
        adc_tb_report::error($sformatf("record beat with TKEEP %h", vif.m_enq_tkeep));
      end
      records += taken;
    end
    ready = chance(cfg.tready_pct);
    return taken;
  endfunction

  function void drive();
    vif.m_enq_tready = ready;
  endfunction
endclass

// APB master
class adc_apb_txn;
  bit                      write;
  logic [APB_ADDR_W-1:0]   addr;
  logic [APB_DATA_W-1:0]   data;
  logic [APB_DATA_W/8-1:0] strb = '1;
  bit                      done;
  logic [APB_DATA_W-1:0]   rdata;
  bit                      slverr;
  cycle_t                  start_cycle;
  cycle_t                  done_cycle;
  int unsigned             wait_states;

  // Idle cycles ahead of the setup phase, and cycles the setup phase is held beyond one
  int unsigned             idle;
  int unsigned             setup_hold;
endclass

class adc_apb_master;
  adc_vif_t   vif;
  adc_apb_txn queue[$];
  adc_apb_txn current;
  int         phase;

  function new(adc_vif_t vif);
    this.vif = vif;
  endfunction

  function void reset();
    foreach (queue[i]) queue[i].done = 1;
    queue.delete();
    if (current != null) current.done = 1;
    current = null;
    phase = 0;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function adc_apb_txn sample(cycle_t cycle);
    adc_apb_txn finished;
    finished = null;
    if (phase == 2) begin
      if (vif.apb_pready) begin
        current.rdata = vif.apb_prdata;
        current.slverr = vif.apb_pslverr;
        current.done_cycle = cycle;
        current.done = 1;
        finished = current;
        current = null;
        phase = 0;
      end else begin
        current.wait_states++;
      end
    end else if (phase == 1) begin
      if (current.setup_hold != 0) current.setup_hold--;
      else phase = 2;
    end
    if (phase == 0 && queue.size() != 0) begin
      if (queue[0].idle != 0) begin
        queue[0].idle--;
      end else begin
        current = queue.pop_front();
        current.start_cycle = cycle + 1;
        phase = 1;
      end
    end
    return finished;
  endfunction

  function void drive();
    vif.apb_psel = (phase != 0);
    vif.apb_penable = (phase == 2);
    vif.apb_pwrite = (current != null) ? current.write : 1'b0;
    vif.apb_paddr = (current != null) ? current.addr : '0;
    vif.apb_pwdata = (current != null) ? current.data : '0;
    vif.apb_pstrb = (current != null) ? current.strb : '0;
    vif.apb_pprot = '0;
  endfunction

  // Starts a transfer in the next cycle, ahead of anything queued
  function adc_apb_txn post_now(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, cycle_t cycle,
                                logic [APB_DATA_W/8-1:0] strb = '1);
    adc_apb_txn txn;
    txn = new();
    txn.strb = strb;
    txn.write = write;
    txn.addr = addr;
    txn.data = data;
    txn.start_cycle = cycle + 1;
    current = txn;
    phase = 1;
    return txn;
  endfunction

  function adc_apb_txn post(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                            logic [APB_DATA_W/8-1:0] strb = '1);
    adc_apb_txn txn;
    txn = new();
    txn.strb = strb;
    txn.write = write;
    txn.addr = addr;
    txn.data = data;
    queue.push_back(txn);
    return txn;
  endfunction
endclass
