// Functional coverage of the top-level tests: covergroups and a passive sampler

// Tracker and error unit ports named in the tracker chapter
`define ADC_TB_TRK tb_top.u_dut.u_trk
`define ADC_TB_ERR tb_top.u_dut.u_err

localparam int unsigned COV_OUT_ENQUEUE = 0;
localparam int unsigned COV_OUT_DROP = 1;
localparam int unsigned COV_OUT_RETAG = 2;
localparam int unsigned COV_OUT_MALFORMED = 3;
localparam int unsigned COV_OUT_COPIES = 10;

localparam int unsigned COV_RESET_PORTS = 6;
localparam int unsigned COV_RESET_WINDOW = 64;

covergroup cg_outcome with function sample(class_e cls, int unsigned outcome);
  cp_class: coverpoint cls {
    bins data = {CLASS_DATA};
    bins ctrl = {CLASS_CTRL};
    bins timer = {CLASS_TIMER};
  }
  cp_outcome: coverpoint outcome {
    bins enqueue = {COV_OUT_ENQUEUE};
    bins drop = {COV_OUT_DROP};
    bins retag = {COV_OUT_RETAG};
    bins copies_1 = {COV_OUT_COPIES + 1};
    bins copies_2 = {COV_OUT_COPIES + 2};
    bins copies_3 = {COV_OUT_COPIES + 3};
    bins copies_4 = {COV_OUT_COPIES + 4};
    bins copies_5 = {COV_OUT_COPIES + 5};
    bins copies_6 = {COV_OUT_COPIES + 6};
    bins copies_7 = {COV_OUT_COPIES + 7};
    bins copies_8 = {COV_OUT_COPIES + 8};
  }
  outcome_by_class: cross cp_class, cp_outcome;
endgroup

// Completion handshake against the expiry of the same thread
covergroup cg_expiry_race with function sample(int offset);
  cp_offset: coverpoint offset {
    bins completion_before = {-1};
    bins same_cycle = {0};
    bins completion_after = {1};
  }
endgroup

covergroup cg_timeout_sem with function sample(bit ordered, bit holding);
  cp_mode: coverpoint ordered {
    bins unordered = {0};
    bins ordered = {1};
  }
  cp_state: coverpoint holding {
    bins waiting = {0};
    bins holding = {1};
  }
  timeout_by_sem_state: cross cp_mode, cp_state;
endgroup

covergroup cg_domain_load with function sample(int unsigned threads);
  cp_threads: coverpoint threads {
    bins one = {1};
    bins some = {[2 : NUM_THREADS - 1]};
    bins all = {NUM_THREADS};
  }
endgroup

covergroup cg_release with function sample(bit pair, int unsigned run);
  cp_pair: coverpoint pair {
    bins expiry_pair = {1};
  }
  cp_run: coverpoint run {
    bins single = {1};
    bins short_run = {[2 : CHAIN_LIMIT]};
    bins limit_reached = {[CHAIN_LIMIT + 1 : $]};
  }
endgroup

covergroup cg_chain_yield with function sample(bit yielded);
  cp_yield: coverpoint yielded {
    bins yield_at_limit = {1};
  }
endgroup

covergroup cg_error with function sample(err_kind_e kind);
  cp_kind: coverpoint kind {
    bins duplicate = {ERR_DUPLICATE};
    bins late = {ERR_LATE};
    bins unknown = {ERR_UNKNOWN};
    bins wrong_port = {ERR_WRONG_PORT};
    bins malformed = {ERR_MALFORMED};
    bins timeout = {ERR_TIMEOUT};
    bins parity_domain = {ERR_PARITY_DOMAIN};
    bins parity_record = {ERR_PARITY_RECORD};
    bins parity_context = {ERR_PARITY_CONTEXT};
    bins tail = {ERR_TAIL};
    bins parity_sem = {ERR_PARITY_SEM};
    bins sem_thread = {ERR_SEM_THREAD};
    bins sem_stale = {ERR_SEM_STALE};
    bins sem_request = {ERR_SEM_REQUEST};
    bins sem_revoke = {ERR_SEM_REVOKE};
    bins flush = {ERR_FLUSH};
  }
endgroup

covergroup cg_error_burst with function sample(int unsigned events);
  cp_events: coverpoint events {
    bins one = {1};
    bins two = {2};
    bins more = {[3 : $]};
  }
endgroup

// Error events meeting a full or nearly full log, as the register model of the test saw them
covergroup cg_log_meet with function sample(int unsigned meet);
  cp_meet: coverpoint meet {
    bins tracker_and_semaphores_into_full = {0};
    bins two_events_last_place = {1};
    bins pop_of_full_log_with_event = {2};
  }
endgroup

// Record parity errors, on the model's head of the domain the event names or elsewhere
covergroup cg_head_parity with function sample(bit at_head);
  cp_hit: coverpoint at_head {
    bins record_parity_elsewhere = {0};
    bins record_parity_at_head = {1};
  }
endgroup

covergroup cg_reset with function sample(int unsigned ports, int unsigned inflight);
  cp_ports: coverpoint ports {
    bins some = {[0 : COV_RESET_PORTS - 1]};
    bins every_port = {COV_RESET_PORTS};
  }
  cp_load: coverpoint inflight {
    bins light = {[0 : NUM_THREADS / 2 - 1]};
    bins heavy = {[NUM_THREADS / 2 : NUM_THREADS]};
  }
  reset_by_load: cross cp_ports, cp_load;
endgroup

// Queue length of a semaphore, sampled once a cycle for each mode waiting in the queue
covergroup cg_sem_waiters with function sample(sem_mode_e mode, int unsigned waiters);
  cp_mode: coverpoint mode {
    bins unordered = {SEM_UNORDERED};
    bins ordered = {SEM_ORDERED};
  }
  cp_waiters: coverpoint waiters {
    bins one = {1};
    bins two_or_more = {[2 : $]};
  }
  waiters_by_mode: cross cp_mode, cp_waiters;
endgroup

covergroup cg_grant with function sample(gnt_status_e status);
  cp_status: coverpoint status {
    bins ok = {GNT_OK};
    bins err_thread = {GNT_ERR_THREAD};
    bins err_parity = {GNT_ERR_PARITY};
    bins err_request = {GNT_ERR_REQUEST};
  }
endgroup

covergroup cg_ports with function sample(bit both_completions);
  cp_both: coverpoint both_completions {
    bins both_ports = {1};
  }
endgroup

// A request against the end of its thread, by the offset of the end (completion handshake or
// expiry) from the request handshake, with the grant port free or holding other grants
covergroup cg_grant_end with function sample(int offset, bit held);
  cp_offset: coverpoint offset {
    bins cancelled_at_append = {-1};
    bins cancelled_in_queue = {0};
    bins dropped_at_perform = {1};
    bins made_in_end_cycle = {2};
    bins made_before_end = {[3 : 64]};
  }
  cp_port: coverpoint held {
    bins free = {0};
    bins held = {1};
  }
  offset_by_port: cross cp_offset, cp_port;
endgroup

// A grant of a packet that has ended, taken while its thread runs a newer packet
covergroup cg_stale_grant with function sample(bit newer);
  cp_newer: coverpoint newer {
    bins old_packet = {1};
  }
endgroup

// A record parity error on the successor of a head that has just expired
covergroup cg_pair_parity with function sample(bit successor);
  cp_hit: coverpoint successor {
    bins successor_record = {1};
  }
endgroup

// A holder's release or completion against the cycle in which the flush hands its drop to
// the arbiter (the revoke) and the drop's beat
localparam int COV_WINDOW_BEFORE = 0;
localparam int COV_WINDOW_REVOKE = 1;
localparam int COV_WINDOW_HELD = 2;
localparam int COV_WINDOW_BEAT = 3;

covergroup cg_flush_window with function sample(bit completion, int place);
  cp_release: coverpoint place iff (!completion) {
    bins before_revoke = {COV_WINDOW_BEFORE};
    bins revoke_cycle = {COV_WINDOW_REVOKE};
    bins revoke_to_beat = {COV_WINDOW_HELD};
    bins from_beat = {COV_WINDOW_BEAT};
  }
  cp_completion: coverpoint place iff (completion) {
    bins earlier = {[$ : -3]};
    bins two_before = {-2};
    bins one_before = {-1};
    bins revoke_cycle = {0};
    bins one_after = {1};
    bins later = {[2 : $]};
  }
endgroup

// Finished heads with younger re-tags into their domain completing while they waited, and
// re-tag heads that left while other re-tags needed the inserter, both as the head-bound
// monitor counts them from the ports
covergroup cg_head_bound with function sample(bit retag_head, int unsigned count);
  cp_younger_retags: coverpoint count iff (!retag_head) {
    bins two_or_more = {[2 : $]};
  }
  cp_inserter_busy: coverpoint count iff (retag_head) {
    bins twice_or_more = {[2 : $]};
  }
endgroup

cg_outcome       cov_outcome = new();
cg_expiry_race   cov_expiry_race = new();
cg_timeout_sem   cov_timeout_sem = new();
cg_domain_load   cov_domain_load = new();
cg_release       cov_releases = new();
cg_chain_yield   cov_chain_yield = new();
cg_error         cov_error = new();
cg_error_burst   cov_error_burst = new();
cg_log_meet      cov_log_meet = new();
cg_head_parity   cov_head_parity = new();
cg_reset         cov_reset = new();
cg_sem_waiters   cov_sem_waiters = new();
cg_grant         cov_grant = new();
cg_ports         cov_ports = new();
cg_grant_end     cov_grant_end = new();
cg_stale_grant   cov_stale_grant = new();
cg_pair_parity   cov_pair_parity = new();
cg_flush_window  cov_flush_window = new();
cg_head_bound    cov_head_bound = new();

// Sampler state
cycle_t      cov_expiry_cycle[NUM_THREADS];
cycle_t      cov_completion_cycle[NUM_THREADS];
cycle_t      cov_port_seen[COV_RESET_PORTS];
bit [3:0]    cov_timeout_states[NUM_THREADS];
bit          cov_was_running;
int unsigned cov_inflight;
cycle_t      cov_release_cycle = -1;
int unsigned cov_release_domain;
int unsigned cov_run;
cycle_t      cov_domain_expiry[int unsigned];
thread_t     cov_domain_expired[int unsigned];
cycle_t      cov_flush_release[int unsigned];

initial begin
  foreach (cov_expiry_cycle[t]) cov_expiry_cycle[t] = -10;
  foreach (cov_completion_cycle[t]) cov_completion_cycle[t] = -10;
  foreach (cov_port_seen[p]) cov_port_seen[p] = -1000;
end

// Completions: outcome by class, and the race against an expiry of the thread
function automatic void cov_on_completion(completion_t cmp);
  adc_packet packet;
  int unsigned outcome;
  cycle_t expiry;

  expiry = cov_expiry_cycle[cmp.thread];
  if (expiry == cycle) cov_expiry_race.sample(0);
  else if (expiry == cycle - 1) cov_expiry_race.sample(1);
  cov_completion_cycle[cmp.thread] = cycle;

  packet = env.model.by_thread[cmp.thread];
  if (packet == null || !packet.cmp_seen || packet.cmp_cycle != cycle) return;
  if (packet.cmp_status == REC_DROP_MALFORMED) outcome = COV_OUT_MALFORMED;
  else if (packet.cmp.op == OP_COPIES) outcome = COV_OUT_COPIES + packet.copies;
  else if (packet.retag) outcome = COV_OUT_RETAG;
  else if (packet.cmp_status == REC_DROP) outcome = COV_OUT_DROP;
  else outcome = COV_OUT_ENQUEUE;
  cov_outcome.sample(packet.cls, outcome);
endfunction

// Expiry input of the tracker: a completion of the thread in the cycle before
function automatic void cov_on_expiry(thread_t thread);
  adc_packet packet;
  cov_expiry_cycle[thread] = cycle;
  if (cov_completion_cycle[thread] == cycle - 1) cov_expiry_race.sample(-1);
  packet = env.model.by_thread[thread];
  if (packet != null) begin
    cov_domain_expiry[packet.domain()] = cycle;
    cov_domain_expired[packet.domain()] = thread;
  end
endfunction

// The expired head commits three cycles after its expiry input, with its successor's record
// read for the pair
function automatic void cov_on_pair_parity(err_event_t error);
  int unsigned domain;
  domain = int'(error.aux);
  if (cov_domain_expiry.exists(domain) && cycle - cov_domain_expiry[domain] <= 12 && cov_domain_expired[domain] != error.thread)
    cov_pair_parity.sample(1);
endfunction

function automatic void cov_on_grant_taken(sem_gnt_t gnt);
  adc_packet packet;
  cov_grant.sample(gnt.status);
  packet = env.model.by_thread[gnt.thread];
  if (gnt.status == GNT_OK && packet != null && packet.seq != gnt.seq && packet.state == PKT_RUNNING) cov_stale_grant.sample(1);
endfunction

// Semaphores held or awaited by the thread when its expiry reaches the tracker, one bit per
// mode and state. The checker revokes them a few cycles later, before the error unit sees the
// timeout, so a state ended at or after the expiry still counts.
function automatic void cov_note_semaphores(thread_t thread);
  adc_packet packet;
  bit [3:0] states;
  states = '0;
  packet = env.model.by_thread[thread];
  if (packet != null) begin
    foreach (env.semchk.owner[s]) begin
      adc_sem_owner held;
      held = env.semchk.owner[s];
      if (held != null && held.packet == packet && cov_still_open(held.release_cycle, packet))
        states[2 * int'(held.ordered) + 1] = 1'b1;
    end
    foreach (env.semchk.pending[i]) begin
      adc_sem_request waiting;
      waiting = env.semchk.pending[i];
      if (waiting.packet == packet && cov_still_open(waiting.cancel_cycle, packet))
        states[2 * int'(waiting.req.mode == SEM_ORDERED)] = 1'b1;
    end
  end
  cov_timeout_states[thread] = states;
endfunction

function automatic bit cov_still_open(cycle_t ended, adc_packet packet);
  return ended < 0 || (packet.expiry_cycle >= 0 && ended >= packet.expiry_cycle);
endfunction

// Timeout logged for a thread, with the semaphore states noted at its expiry
function automatic void cov_on_timeout(thread_t thread);
  for (int state = 0; state < 4; state++)
    if (cov_timeout_states[thread][state]) cov_timeout_sem.sample(state[1], state[0]);
  cov_timeout_states[thread] = '0;
endfunction

// An ordered request joins the queue only once every older packet of its domain has passed
function automatic bit cov_has_turn(adc_packet packet);
  domain_t domain;
  domain = packet.domain();
  if (!env.model.domain_open.exists(domain)) return 1;
  foreach (env.model.domain_open[domain][i]) begin
    adc_packet older;
    older = env.model.domain_open[domain][i];
    if (older.order >= packet.order) break;
    if (older.pass_cycle >= 0 && older.pass_cycle < cycle) continue;
    if (env.semchk.may_have_expired(older, cycle - 1)) continue;
    return 0;
  end
  return 1;
endfunction

// Accepted requests that have joined a semaphore's queue and are not yet granted or cancelled.
// A request joins a few cycles after its handshake or turn, so a queue counted here can be
// one entry longer than the design's for those cycles.
function automatic void cov_sample_queues();
  int unsigned waiters[NUM_SEMS];
  bit [1:0] modes[NUM_SEMS];
  foreach (env.semchk.pending[i]) begin
    adc_sem_request waiting;
    waiting = env.semchk.pending[i];
    if (waiting.packet == null || waiting.outcome != EXPECT_OK || waiting.cancel_cycle >= 0) continue;
    if (waiting.req.mode == SEM_ORDERED && !cov_has_turn(waiting.packet)) continue;
    waiters[waiting.req.sem]++;
    modes[waiting.req.sem][waiting.req.mode == SEM_ORDERED] = 1'b1;
  end
  foreach (waiters[s]) begin
    if (modes[s][0]) cov_sem_waiters.sample(SEM_UNORDERED, waiters[s]);
    if (modes[s][1]) cov_sem_waiters.sample(SEM_ORDERED, waiters[s]);
  end
endfunction

// The event carries the thread and domain of the head whose record failed
function automatic void cov_on_record_parity(err_event_t error);
  int unsigned domain;
  domain = int'(error.aux);
  if (env.model.domain_open.exists(domain) && env.model.domain_open[domain].size() != 0)
    cov_head_parity.sample(env.model.domain_open[domain][0].thread == error.thread);
  else cov_head_parity.sample(0);
endfunction

// Releases leaving the tracker. Consecutive releases of one domain in consecutive cycles
// stand for a chain, which the commit cuts after CHAIN_LIMIT chained packets if another
// head can go. A run past the limit that ends while the next packet of its domain is
// already done is taken as a chain that yielded.
function automatic void cov_on_release(release_t first, bit pair);
  int unsigned id;
  int unsigned domain;
  adc_packet packet;
  id = packet_id(first.handle);
  if (!env.model.by_id.exists(id)) return;
  packet = env.model.by_id[id];
  domain = packet.domain();

  if (cov_release_cycle == cycle - 1 && domain == cov_release_domain) begin
    cov_run++;
  end else begin
    if (cov_release_cycle == cycle - 1 && cov_run > CHAIN_LIMIT && env.model.domain_open.exists(cov_release_domain) &&
        env.model.domain_open[cov_release_domain].size() != 0 &&
        env.model.domain_open[cov_release_domain][0].state == PKT_DONE)
      cov_chain_yield.sample(1);
    cov_run = 1;
  end
  cov_release_cycle = cycle;
  cov_release_domain = domain;
  cov_releases.sample(pair && first.status == REC_DROP_TIMEOUT, cov_run);
endfunction

function automatic void cov_on_log_meets(int unsigned mixed_full, int unsigned last_place, int unsigned pop_full);
  if (mixed_full != 0) cov_log_meet.sample(0);
  if (last_place != 0) cov_log_meet.sample(1);
  if (pop_full != 0) cov_log_meet.sample(2);
endfunction

// Flush drop handed to the arbiter, with a completion of its packet taken up to then
function automatic void cov_on_flush_release(release_t drop);
  int unsigned id;
  id = packet_id(drop.handle);
  cov_flush_release[id] = cycle;
  if (env.model.by_id.exists(id) && env.model.by_id[id].handshake_cycle >= 0)
    cov_flush_window.sample(1, int'(env.model.by_id[id].handshake_cycle - cycle));
endfunction

function automatic adc_packet cov_thread_packet(thread_t thread, seq_t seq);
  adc_packet packet;
  packet = env.model.by_thread[thread];
  if (packet == null || packet.seq != seq || !env.model.flush_domain.exists(packet.domain())) return null;
  return packet;
endfunction

// Completion after the flush drop of its packet was handed over
function automatic void cov_flush_completion(completion_t cmp);
  adc_packet packet;
  packet = cov_thread_packet(cmp.thread, cmp.seq);
  if (packet == null || !cov_flush_release.exists(packet.id) || packet.handshake_cycle != cycle) return;
  if (cov_flush_release[packet.id] < cycle) cov_flush_window.sample(1, int'(cycle - cov_flush_release[packet.id]));
endfunction

function automatic void cov_flush_sem_release(sem_rel_t rel);
  adc_packet packet;
  packet = cov_thread_packet(rel.thread, rel.seq);
  if (packet == null || rel.op != SEM_RELEASE || packet.cmp_seen) return;
  if (packet.flushed) cov_flush_window.sample(0, COV_WINDOW_BEAT);
  else if (!cov_flush_release.exists(packet.id)) cov_flush_window.sample(0, COV_WINDOW_BEFORE);
  else if (cov_flush_release[packet.id] == cycle) cov_flush_window.sample(0, COV_WINDOW_REVOKE);
  else cov_flush_window.sample(0, COV_WINDOW_HELD);
endfunction

// Reset asserted after initialization. The reset is asynchronous, so the ports and the
// in-flight count are those of the cycles before it.
function automatic void cov_on_reset();
  int unsigned ports;
  ports = 0;
  foreach (cov_port_seen[p]) if (cycle - cov_port_seen[p] <= COV_RESET_WINDOW) ports++;
  cov_reset.sample(ports, cov_inflight);
endfunction

function automatic void cov_mark_ports();
  cov_inflight = int'(`ADC_TB_TRK.inflight_count_o);
  if (vif.s_data_tvalid || vif.s_ctrl_tvalid || vif.s_tmr_tvalid) cov_port_seen[0] = cycle;
  if (vif.dsp_valid) cov_port_seen[1] = cycle;
  if (vif.cmp0_valid || vif.cmp1_valid) cov_port_seen[2] = cycle;
  if (vif.sem_req_valid || vif.sem_rel_valid) cov_port_seen[3] = cycle;
  if (vif.m_enq_tvalid) cov_port_seen[4] = cycle;
  if (vif.apb_psel) cov_port_seen[5] = cycle;
endfunction

// Runs after the environment has sampled the cycle, so the models are up to date
always @(tick) begin
  int unsigned events;

  if (vif.rst_ni && !cov_was_running) cov_was_running = 1;
  if (!vif.rst_ni && cov_was_running) begin
    cov_was_running = 0;
    if (env.reset_release_cycle > 0) cov_on_reset();
  end

  if (vif.rst_ni) begin
    cov_mark_ports();

    if (`ADC_TB_TRK.expire_valid_i) begin
      cov_on_expiry(`ADC_TB_TRK.expire_thread_i);
      cov_note_semaphores(`ADC_TB_TRK.expire_thread_i);
    end
    if (vif.cmp0_valid && vif.cmp0_ready) cov_on_completion(vif.cmp0_data);
    if (vif.cmp1_valid && vif.cmp1_ready) cov_on_completion(vif.cmp1_data);
    if (vif.cmp0_valid && vif.cmp0_ready && vif.cmp1_valid && vif.cmp1_ready) cov_ports.sample(1);

    if (vif.dsp_valid && vif.dsp_ready && env.model.domain_open.exists(vif.dsp_data.desc.domain))
      cov_domain_load.sample(env.model.domain_open[vif.dsp_data.desc.domain].size());

    if (`ADC_TB_TRK.rel_valid_o[0] && `ADC_TB_TRK.rel_ready_i)
      cov_on_release(`ADC_TB_TRK.rel_o[0], `ADC_TB_TRK.rel_valid_o[1]);
    for (int i = 0; i < 2; i++)
      if (`ADC_TB_TRK.rel_valid_o[i] && `ADC_TB_TRK.rel_ready_i && `ADC_TB_TRK.rel_o[i].status == REC_DROP_FLUSH)
        cov_on_flush_release(`ADC_TB_TRK.rel_o[i]);
    if (vif.cmp0_valid && vif.cmp0_ready) cov_flush_completion(vif.cmp0_data);
    if (vif.cmp1_valid && vif.cmp1_ready) cov_flush_completion(vif.cmp1_data);
    if (vif.sem_rel_valid && vif.sem_rel_ready) cov_flush_sem_release(vif.sem_rel_data);

    if (env.semchk.pending.size() != 0) cov_sample_queues();
    if (vif.sem_gnt_valid && vif.sem_gnt_ready) cov_on_grant_taken(vif.sem_gnt_data);
    while (env.semchk.exact_offsets.size() != 0)
      cov_grant_end.sample(env.semchk.exact_offsets.pop_front(), env.semchk.exact_held.pop_front());

    events = 0;
    foreach (`ADC_TB_ERR.trk_err_i[i])
      if (`ADC_TB_ERR.trk_err_i[i].valid) begin
        events++;
        cov_error.sample(`ADC_TB_ERR.trk_err_i[i].kind);
        if (`ADC_TB_ERR.trk_err_i[i].kind == ERR_TIMEOUT) cov_on_timeout(`ADC_TB_ERR.trk_err_i[i].thread);
        if (`ADC_TB_ERR.trk_err_i[i].kind == ERR_PARITY_RECORD) begin
          cov_on_record_parity(`ADC_TB_ERR.trk_err_i[i]);
          cov_on_pair_parity(`ADC_TB_ERR.trk_err_i[i]);
        end
      end
    foreach (`ADC_TB_ERR.sem_err_i[i])
      if (`ADC_TB_ERR.sem_err_i[i].valid) begin
        events++;
        cov_error.sample(`ADC_TB_ERR.sem_err_i[i].kind);
      end
    if (events != 0) cov_error_burst.sample(events);
  end

  while (env.model.bound.cover_insertions.size() != 0) cov_head_bound.sample(0, env.model.bound.cover_insertions.pop_front());
  while (env.model.bound.cover_busy.size() != 0) cov_head_bound.sample(1, env.model.bound.cover_busy.pop_front());
end
