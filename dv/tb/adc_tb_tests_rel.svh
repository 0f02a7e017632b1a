// Release path against a held record stream: record parity, chains, re-tags and copies

// Ready windows of the record stream set by these tests, and what the stream showed
cycle_t      rel_low_from[$];
cycle_t      rel_low_to[$];
cycle_t      rel_first_valid[int unsigned];
record_t     rel_first_record[int unsigned];
longint      rel_first_index[int unsigned];
longint      rel_records_taken;
int unsigned rel_held_run;
int unsigned rel_held_run_max;
int unsigned rel_held_cycles;
bit          rel_watching;

// Record parity events seen at the error unit, with the state of the release path then
bit          rel_parity_held;
bit          rel_parity_stream_held;
int unsigned rel_parity_events;

// Domains of these tests, taken modulo the domain count so that the reduced builds keep
// every range apart
function automatic int unsigned rel_domain(int unsigned number);
  return number % NUM_DOMAINS;
endfunction

// Ready is low in every cycle from `from` up to but not including `to`
function automatic void ready_low(cycle_t from, cycle_t to);
  rel_low_from.push_back(from);
  rel_low_to.push_back(to);
endfunction

// Ready patterns from `from` for `span` cycles. Kinds 0 to 3 give low runs of one, two,
// three and eleven cycles between runs of `high` cycles, kind 4 a random half of the cycles.
function automatic void ready_pattern(cycle_t from, int unsigned kind, int unsigned span, int unsigned high = 1);
  int unsigned run;
  cycle_t at;
  at = from;
  run = (kind == 3) ? 11 : kind + 1;
  if (kind < 4) begin
    while (at < from + span) begin
      ready_low(at, at + run);
      at += run + high;
    end
  end else begin
    for (; at < from + span; at++) if (chance(50)) ready_low(at, at + 1);
  end
endfunction

// The tracker presents a release that the enqueue arbiter does not take, so its skid is full
function automatic bit tracker_held();
`ifdef ADC_TB_NETLIST
  return 0;
`else
  return tb_top.u_dut.u_trk.rel_valid_o[0] && !tb_top.u_dut.u_trk.rel_ready_i;
`endif
endfunction

function automatic bit record_parity_event();
`ifdef ADC_TB_NETLIST
  return 0;
`else
  foreach (tb_top.u_dut.u_err.trk_err_i[i])
    if (tb_top.u_dut.u_err.trk_err_i[i].valid && tb_top.u_dut.u_err.trk_err_i[i].kind == ERR_PARITY_RECORD) return 1;
  return 0;
`endif
endfunction

function automatic void note_stream_record(record_t record, bit taken);
  int unsigned id;
  id = packet_id(record.handle);
  if (!rel_first_valid.exists(id)) rel_first_valid[id] = cycle;
  if (taken && !rel_first_record.exists(id)) begin
    rel_first_record[id] = record;
    rel_first_index[id] = rel_records_taken;
  end
  if (taken) rel_records_taken++;
endfunction

// Stream order of the first records of two packets that have both left
function automatic bit left_before(adc_packet first, adc_packet second);
  if (!rel_first_index.exists(first.id) || !rel_first_index.exists(second.id)) begin
    adc_tb_report::error($sformatf("order of %s and %s asked before both left", first.name(), second.name()));
    return 0;
  end
  return rel_first_index[first.id] < rel_first_index[second.id];
endfunction

// Runs after the environment has sampled the cycle and sets ready for the next one
task automatic release_watch();
  if (rel_watching) return;
  rel_watching = 1;
  forever begin
    @(tick);
    for (int i = rel_low_from.size() - 1; i >= 0; i--)
      if (rel_low_to[i] <= cycle + 1) begin
        rel_low_from.delete(i);
        rel_low_to.delete(i);
      end
    foreach (rel_low_from[i])
      if (cycle + 1 >= rel_low_from[i] && cycle + 1 < rel_low_to[i]) env.qm.ready = 1'b0;

    if (vif.m_enq_tvalid) begin
      note_stream_record(vif.m_enq_tdata[RECORD_W-1:0], vif.m_enq_tready);
      if (vif.m_enq_tkeep == 16'hFFFF) note_stream_record(vif.m_enq_tdata[AXIS_W-1:RECORD_W], vif.m_enq_tready);
    end

    if (vif.rst_ni && tracker_held()) begin
      rel_held_cycles++;
      rel_held_run++;
      if (rel_held_run > rel_held_run_max) rel_held_run_max = rel_held_run;
    end else begin
      rel_held_run = 0;
    end

    if (vif.rst_ni && record_parity_event()) begin
      rel_parity_events++;
      rel_parity_held = tracker_held();
      rel_parity_stream_held = vif.m_enq_tvalid && !vif.m_enq_tready;
    end
  end
endtask

task automatic start_release_watch();
  fork
    release_watch();
  join_none
  step();
endtask

// A completion whose handle and length differ from the descriptor's, so a record shows
// which of the two it was built from
function automatic completion_t rewritten(adc_packet packet, op_e op, int unsigned copies = 1);
  completion_t cmp;
  cmp = plain_completion(packet, op, $urandom_range(cfg.num_queues() - 1, 0));
  cmp.handle = packet.desc.handle | HANDLE_REWRITE;
  cmp.length = length_t'(packet.desc.length - 1);
  if (op == OP_COPIES) begin
    cmp.copies = NCOPIES_W'(copies);
    for (int i = 0; i < MAX_COPIES; i++) cmp.queues[i] = queue_t'($urandom_range(cfg.num_queues() - 1, 0));
  end
  return cmp;
endfunction

// Copies in the egress build when asked, otherwise an enqueue or now and then a drop
function automatic completion_t any_outcome(adc_packet packet, bit copies, int unsigned most = MAX_COPIES);
  if (copies && cfg.build == BUILD_EGRESS) return rewritten(packet, OP_COPIES, $urandom_range(most, 2));
  return rewritten(packet, chance(15) ? OP_DROP : OP_ENQUEUE);
endfunction

task automatic wait_all_done(adc_packet packets[$], int unsigned first, int unsigned limit = 3000);
  cycle_t start;
  start = cycle;
  for (int i = first; i < packets.size(); i++)
    while (packets[i].state != PKT_DONE) begin
      if (cycle - start > limit) begin
        finish_test($sformatf("%s did not complete within %0d cycles", packets[i].name(), limit));
        return;
      end
      step();
    end
endtask

// The one record of a flushed packet. It carries the completion's handle and length only
// when the packet had completed and its record was read intact.
function automatic void expect_flush_drop(adc_packet packet, bit record_intact, string label);
  record_t record;
  handle_t handle;
  length_t length;
  if (!packet.finished || !rel_first_record.exists(packet.id)) begin
    adc_tb_report::error($sformatf("%s: %s has not left", label, packet.name()));
    return;
  end
  record = rel_first_record[packet.id];
  handle = (record_intact && packet.cmp_seen) ? packet.cmp.handle : packet.desc.handle;
  length = (record_intact && packet.cmp_seen) ? packet.cmp.length : packet.desc.length;
  if (!packet.flushed || packet.records_seen != 1 || record.status != REC_DROP_FLUSH)
    adc_tb_report::error($sformatf("%s: %s left with %0d records, first %s, expected one flush drop", label, packet.name(),
                                   packet.records_seen, record.status.name()));
  if (record.handle != handle || record.length != length)
    adc_tb_report::error($sformatf("%s: flush drop of %s has handle %h length %0d, expected %h and %0d", label, packet.name(),
                                   record.handle, record.length, handle, length));
endfunction

function automatic void expect_not_flushed(adc_packet packet, string label);
  if (!packet.finished) adc_tb_report::error($sformatf("%s: %s has not left", label, packet.name()));
  else if (packet.flushed) adc_tb_report::error($sformatf("%s: %s was flushed", label, packet.name()));
endfunction

function automatic void expect_list_order(adc_packet packets[$], string label);
  for (int i = 1; i < packets.size(); i++)
    if (!left_before(packets[i-1], packets[i]))
      adc_tb_report::error($sformatf("%s: %s left before %s", label, packets[i].name(), packets[i-1].name()));
endfunction

// Record parity

// A domain holds a late head, finished packets and one running entry at its tail. The
// finished packet at `bad` has its record broken. The head completes while a filler chain
// in another domain keeps the arbiter's queue full behind the ready pattern, so the bad
// record is read while the stream is held. Index 1 is read as the new head when the late
// head leaves, a later index as a chained release.
task automatic parity_round(int unsigned round, int unsigned kind, int unsigned phase, int unsigned bad, bit copies,
                            ref int unsigned met_stream[5], ref int unsigned met_skid[5]);
  adc_packet filler[$];
  adc_packet chain[$];
  adc_packet tail;
  int unsigned domain;
  int unsigned id;
  int unsigned events;
  cycle_t start;
  string label;
  domain = rel_domain(1300 + round);
  label = $sformatf("round %0d (pattern %0d, phase %0d, bad entry %0d)", round, kind, phase, bad);
  fill_domain(rel_domain(1400 + round), copies ? 12 : 24, filler);
  fill_domain(domain, bad + 3, chain);
  id = env.source.push(CLASS_DATA, domain);
  hang_plan(id);
  wait_dispatch(id, tail);
  for (int i = 1; i < filler.size(); i++) finish_after(filler[i], $urandom_range(20, 0), any_outcome(filler[i], copies));
  for (int i = 1; i < chain.size(); i++) finish_after(chain[i], $urandom_range(20, 0), any_outcome(chain[i], copies));
  wait_all_done(filler, 1);
  wait_all_done(chain, 1);
  step(10);

  if (!flip_record_entry(chain[bad].thread)) begin
    finish_test("parity injection path not given");
    return;
  end
  env.model.flush_domain[domain] = 1;
  env.model.log_exact(ERR_PARITY_RECORD, chain[bad].thread, domain);
  env.model.log_exact(ERR_FLUSH, chain[bad].thread, domain);
  events = rel_parity_events;

  start = cycle + 8;
  finish_at(filler[0], start, any_outcome(filler[0], copies));
  ready_low(start, start + 30);
  ready_pattern(start + 31, kind, 120, (kind == 3) ? 1 : 1 + phase % 3);
  finish_at(chain[0], start + ((kind == 3) ? 34 : 26) + phase,
            (copies && cfg.build == BUILD_EGRESS) ? rewritten(chain[0], OP_COPIES, MAX_COPIES) : rewritten(chain[0], OP_ENQUEUE));

  foreach (chain[i]) wait_released(chain[i], 5000);
  wait_released(tail, 5000);
  unhang(tail, plain_completion(tail, OP_ENQUEUE, 1));
  foreach (filler[i]) wait_released(filler[i], 5000);
  step(2);

  for (int i = 0; i < bad; i++) expect_not_flushed(chain[i], label);
  expect_flush_drop(chain[bad], 0, label);
  for (int i = bad + 1; i < chain.size(); i++) expect_flush_drop(chain[i], 1, label);
  expect_flush_drop(tail, 0, label);
  chain.push_back(tail);
  expect_list_order(chain, label);
  foreach (filler[i]) expect_not_flushed(filler[i], label);
  if (rel_parity_events != events + 1)
    adc_tb_report::error($sformatf("%s: %0d record parity events, expected one", label, rel_parity_events - events));
  else begin
    if (rel_parity_stream_held) met_stream[kind]++;
    if (rel_parity_held) met_skid[kind]++;
  end

  // The flushed domain takes new packets again, which leave normally
  begin
    adc_packet after[$];
    fill_domain(domain, 2, after);
    foreach (after[i]) finish_after(after[i], i, rewritten(after[i], OP_ENQUEUE));
    foreach (after[i]) wait_released(after[i], 2000);
    step(2);
    foreach (after[i]) begin
      expect_not_flushed(after[i], {label, " after the flush"});
      if (after[i].records_seen != 1 || rel_first_record[after[i].id].handle != after[i].cmp.handle)
        adc_tb_report::error($sformatf("%s: %s after the flush left with a wrong record", label, after[i].name()));
    end
  end
endtask

// Each pattern must once show its parity event in a cycle with the stream held, and the
// long runs must once show it with the skid full
task automatic test_rel_parity_held(bit copies);
  int unsigned met_stream[5];
  int unsigned met_skid[5];
  int unsigned round;
  directed_mode();
  cfg.auto_quar_release = 0;
  bring_up();
  start_release_watch();
  met_stream = '{default: 0};
  met_skid = '{default: 0};
  round = 0;
  for (int kind = 0; kind < 4; kind++)
    for (int phase = 0; phase < 6; phase++) begin
      parity_round(round, kind, phase, (phase % 2 == 0) ? 1 : 3, copies, met_stream, met_skid);
      round++;
    end
  for (int kind = 0; kind < 4; kind++) begin
    measure($sformatf("parity_pattern%0d_stream_held", kind), $sformatf("%0d of 6", met_stream[kind]));
    measure($sformatf("parity_pattern%0d_skid_full", kind), $sformatf("%0d of 6", met_skid[kind]));
    if (met_stream[kind] == 0)
      adc_tb_report::error($sformatf("no record parity error of ready pattern %0d met a held stream", kind));
  end
  if (met_skid[3] == 0) adc_tb_report::error("no record parity error of the long low runs met a full skid");
  measure("skid_full_cycles", $sformatf("%0d", rel_held_cycles));
  measure("skid_full_run_max", $sformatf("%0d", rel_held_run_max));
  finish_traffic();
endtask

// An expired head paired with a finished successor whose record is broken. The head leaves
// alone as a timeout drop, and the successor and everything behind it as flush drops. A running successor's record is read for
// the pair too, but must not count, because no pair forms.
task automatic test_rel_parity_pair();
  int unsigned limit;
  int unsigned met_held;
  int unsigned timeout_drops;
  directed_mode();
  cfg.auto_quar_release = 0;
  limit = 400;
  cfg.wdog_limit = limit;
  bring_up();
  start_release_watch();
  met_held = 0;
  timeout_drops = 0;
  for (int round = 0; round < 16; round++) begin
    adc_packet filler[$];
    adc_packet head;
    adc_packet next;
    adc_packet third;
    adc_packet tail;
    int unsigned ids[4];
    int unsigned domain;
    int unsigned kind;
    int unsigned events;
    bit next_done;
    cycle_t expiry;
    string label;
    domain = rel_domain(1500 + round);
    kind = round % 4;
    next_done = (round % 8) < 6;
    label = $sformatf("pair round %0d (pattern %0d, successor %s)", round, kind, next_done ? "done" : "running");
    fill_domain(rel_domain(1600 + round), 16, filler);

    // The others follow the head late enough not to expire with it
    ids[0] = env.source.push(CLASS_DATA, domain);
    hang_plan(ids[0]);
    wait_dispatch(ids[0], head);
    step(200);
    for (int i = 1; i < 4; i++) ids[i] = env.source.push(CLASS_DATA, domain);
    if (!next_done) hang_plan(ids[1]);
    hang_plan(ids[3]);
    wait_dispatch(ids[1], next);
    wait_dispatch(ids[2], third);
    wait_dispatch(ids[3], tail);
    for (int i = 1; i < filler.size(); i++) finish_after(filler[i], $urandom_range(20, 0), any_outcome(filler[i], 1, 4));
    if (next_done) finish_after(next, $urandom_range(10, 0), any_outcome(next, 1));
    finish_after(third, $urandom_range(10, 0), any_outcome(third, 1));
    wait_all_done(filler, 1);
    while (third.state != PKT_DONE || (next_done && next.state != PKT_DONE)) step();
    step(4);

    if (!flip_record_entry(next.thread)) begin
      finish_test("parity injection path not given");
      return;
    end
    events = rel_parity_events;
    if (next_done) begin
      env.model.flush_domain[domain] = 1;
      env.model.flush_from[domain] = next.order;
      env.model.log_exact(ERR_PARITY_RECORD, next.thread, domain);
      env.model.log_exact(ERR_FLUSH, next.thread, domain);
    end

    // The filler fills the queue and the skid before the expiry
    expiry = head.dispatch_cycle + effective_limit(limit);
    if (expiry < cycle + 40) begin
      finish_test($sformatf("%s: set-up took until cycle %0d, past the expiry in %0d", label, cycle, expiry));
      return;
    end
    while (cycle < expiry - 30) step();
    finish_at(filler[0], expiry - 24, any_outcome(filler[0], 1, 4));
    ready_low(expiry - 24, expiry - 2);
    ready_pattern(expiry - 1, kind, 80);

    wait_released(head, 5000);
    if (!next_done) begin
      if (next.finished) adc_tb_report::error($sformatf("%s: running %s left", label, next.name()));
      unhang(next, any_outcome(next, 1));
    end
    wait_released(next, 5000);
    wait_released(third, 5000);
    wait_released(tail, 5000);
    unhang(head, plain_completion(head, OP_ENQUEUE, 1));
    unhang(tail, plain_completion(tail, OP_ENQUEUE, 1));
    foreach (filler[i]) wait_released(filler[i], 5000);
    step(2);

    if (!head.timed_out || head.records_seen != 1)
      adc_tb_report::error($sformatf("%s: %s expected one drop after its expiry", label, head.name()));
    else if (rel_first_record[head.id].handle != head.desc.handle || rel_first_record[head.id].length != head.desc.length)
      adc_tb_report::error($sformatf("%s: drop of the expired %s does not carry its descriptor", label, head.name()));
    if (next_done) begin
      if (rel_first_record[head.id].status == REC_DROP_TIMEOUT && !head.flushed) timeout_drops++;
      else adc_tb_report::error($sformatf("%s: %s left as %s, expected a timeout drop", label, head.name(), rel_first_record[head.id].status.name()));
      expect_flush_drop(next, 0, label);
      expect_flush_drop(third, 1, label);
      expect_flush_drop(tail, 0, label);
      if (rel_parity_events != events + 1)
        adc_tb_report::error($sformatf("%s: %0d record parity events, expected one", label, rel_parity_events - events));
      else if (rel_parity_held && rel_parity_stream_held) met_held++;
    end else begin
      if (rel_first_record[head.id].status != REC_DROP_TIMEOUT)
        adc_tb_report::error($sformatf("%s: %s left as %s, expected a timeout drop", label, head.name(), rel_first_record[head.id].status.name()));
      expect_not_flushed(next, label);
      expect_not_flushed(third, label);
      expect_not_flushed(tail, label);
      if (rel_parity_events != events)
        adc_tb_report::error($sformatf("%s: the unused record of the running successor was taken as a parity error", label));
    end
    begin
      adc_packet order[$];
      order = '{head, next, third, tail};
      expect_list_order(order, label);
    end
    foreach (filler[i]) expect_not_flushed(filler[i], label);
  end
  measure("pair_parity_with_skid_full", $sformatf("%0d of 12", met_held));
  measure("pair_head_timeout_drops", $sformatf("%0d of 12", timeout_drops));
  if (met_held == 0) adc_tb_report::error("no record parity error on a pair met a full skid and a held stream");
  finish_traffic();
endtask

// Chains, the chain limit, re-tags held by the query and copies under ready patterns

// Chains of finished packets released by their late head while the stream follows a pattern
task automatic rel_chains(int unsigned trials);
  for (int trial = 0; trial < trials; trial++) begin
    adc_packet chain[$];
    int unsigned kind;
    cycle_t start;
    kind = trial % 5;
    fill_domain(rel_domain(1800 + trial), $urandom_range(24, 3), chain);
    for (int i = 1; i < chain.size(); i++) finish_after(chain[i], $urandom_range(30, 0), any_outcome(chain[i], chance(60)));
    wait_all_done(chain, 1);
    step(6);
    start = cycle + 6;
    finish_at(chain[0], start, any_outcome(chain[0], chance(50)));
    ready_pattern(start + $urandom_range(4, 0), kind, 60);
    foreach (chain[i]) wait_released(chain[i], 3000);
    step(2);
    expect_list_order(chain, $sformatf("chain trial %0d", trial));
  end
endtask

// A lone head completes beside a chain of 48 (all threads but four in the reduced builds).
// The chain limit lets it go after at most CHAIN_LIMIT chained commits once it could commit,
// whatever the ready pattern does. Ahead of it on the stream there can also be what had been
// committed before it completed: eight releases in the arbiter's queue, two in the skid and
// the output beat, and a few chained commits while it goes through the mask.
localparam int unsigned REL_AHEAD_MAX = 8 + 2 + 2 + CHAIN_LIMIT + 5;

task automatic rel_chain_limit(int unsigned trials, ref int unsigned ahead_max);
  for (int trial = 0; trial < trials; trial++) begin
    adc_packet chain[$];
    adc_packet lone[$];
    int unsigned ahead;
    cycle_t start;
    fill_domain(rel_domain(1900 + trial), (NUM_THREADS >= 52) ? 48 : NUM_THREADS - 4, chain);
    fill_domain(rel_domain(1950 + trial), 1, lone);
    for (int i = 1; i < chain.size(); i++) finish_after(chain[i], $urandom_range(10, 0), any_outcome(chain[i], chance(30), 3));
    wait_all_done(chain, 1);
    start = cycle + 6;
    finish_at(chain[0], start, rewritten(chain[0], OP_ENQUEUE));
    ready_pattern(start + 2, trial % 5, 200);
    finish_at(lone[0], start + 4 + 2 * (trial % 5), rewritten(lone[0], OP_ENQUEUE));
    wait_released(lone[0], 3000);
    foreach (chain[i]) wait_released(chain[i], 3000);
    step(2);
    ahead = 0;
    foreach (chain[i])
      if (chain[i].first_record_cycle >= lone[0].cmp_cycle && left_before(chain[i], lone[0])) ahead++;
    if (ahead > ahead_max) ahead_max = ahead;
    if (left_before(chain[chain.size() - 1], lone[0]))
      adc_tb_report::error($sformatf("chain limit trial %0d: %s waited for the whole chain of %0d", trial, lone[0].name(), chain.size()));
    if (ahead > REL_AHEAD_MAX)
      adc_tb_report::error($sformatf("chain limit trial %0d: %0d chain packets left between the completion and the record of %s, above %0d",
                                     trial, ahead, lone[0].name(), REL_AHEAD_MAX));
  end
endtask

// The re-tag hold of test retag_hold with the stream held around the re-tagged release
task automatic rel_retag_hold(int unsigned rounds);
  for (int round = 0; round < rounds; round++) begin
    adc_packet head;
    adc_packet moving;
    adc_packet resident;
    adc_packet resident_head;
    int unsigned variant;
    int unsigned a;
    int unsigned b;
    int unsigned ids[4];
    completion_t cmp;
    cycle_t start;
    string label;
    variant = round % 4;
    a = rel_domain(2000 + 2 * round);
    b = rel_domain(2001 + 2 * round);
    label = $sformatf("re-tag round %0d (variant %0d, pattern %0d)", round, variant, (round / 4) % 5);
    ids[0] = env.source.push(CLASS_DATA, a);
    ids[1] = env.source.push(CLASS_DATA, b);
    ids[2] = env.source.push(CLASS_DATA, a);
    ids[3] = env.source.push(CLASS_DATA, b);
    wait_dispatch(ids[0], head);
    wait_dispatch(ids[1], resident_head);
    wait_dispatch(ids[2], moving);
    wait_dispatch(ids[3], resident);
    start = cycle + 4;
    cmp = any_outcome(moving, round % 3 == 0, MAX_COPIES);
    cmp.retag = 1;
    cmp.retag_domain = domain_t'(b);
    finish_at(moving, start, cmp);
    finish_at(resident_head, start + ((variant == 1) ? 40 : 1), any_outcome(resident_head, round % 2 == 0));
    finish_at(resident, (variant == 2) ? start - 1 : start + 3, any_outcome(resident, 1));
    finish_at(head, start + ((variant == 3) ? 2 : 60), any_outcome(head, 0));
    ready_pattern(start - 2 + (round % 3), (round / 4) % 5, 90);
    wait_released(resident, 2000);
    wait_released(moving, 2000);
    wait_released(head, 2000);
    wait_released(resident_head, 2000);
    step(2);
    if (variant != 2 && left_before(resident, moving))
      adc_tb_report::error($sformatf("%s: %s left before the older re-tagged %s", label, resident.name(), moving.name()));
    if (left_before(moving, resident_head))
      adc_tb_report::error($sformatf("%s: re-tagged %s overtook older %s of its new domain", label, moving.name(), resident_head.name()));
    if (left_before(moving, head))
      adc_tb_report::error($sformatf("%s: re-tagged %s left before the head %s of its old domain", label, moving.name(), head.name()));
  end
endtask

// Copies in the egress build: packets of one to eight copies in chains and alone,
// back to back in several domains, under every pattern
task automatic rel_copies(int unsigned trials);
  for (int trial = 0; trial < trials; trial++) begin
    adc_packet chain[$];
    adc_packet lone[$];
    cycle_t start;
    fill_domain(rel_domain(2100 + trial), $urandom_range(8, 2), chain);
    fill_domain(rel_domain(2150 + trial), 3, lone);
    for (int i = 1; i < chain.size(); i++) finish_after(chain[i], $urandom_range(10, 0), rewritten(chain[i], OP_COPIES, (i % 2) ? MAX_COPIES : $urandom_range(MAX_COPIES, 1)));
    wait_all_done(chain, 1);
    start = cycle + 6;
    finish_at(chain[0], start, rewritten(chain[0], OP_COPIES, MAX_COPIES));
    foreach (lone[i]) finish_at(lone[i], start + 1 + $urandom_range(6, 0), rewritten(lone[i], OP_COPIES, $urandom_range(MAX_COPIES, 1)));
    ready_pattern(start + $urandom_range(3, 0), trial % 5, 120);
    foreach (chain[i]) wait_released(chain[i], 3000);
    foreach (lone[i]) wait_released(lone[i], 3000);
  end
endtask

task automatic test_rel_patterns();
  int unsigned ahead_max;
  directed_mode();
  bring_up();
  start_release_watch();
  rel_chains(20);
  ahead_max = 0;
  rel_chain_limit(10, ahead_max);
  measure("chain_limit_packets_ahead_max", $sformatf("%0d", ahead_max));
  rel_retag_hold(20);
  if (cfg.build == BUILD_EGRESS) rel_copies(15);
  measure("skid_full_cycles", $sformatf("%0d", rel_held_cycles));
  measure("skid_full_run_max", $sformatf("%0d", rel_held_run_max));
  if (rel_held_cycles == 0) adc_tb_report::error("the patterns never filled the skid");
  finish_traffic();
endtask

// Load with ready low on a random share of cycles

// A lone head's first record is valid three cycles after its completion, held or not, when
// the stream is empty (specification, Pipelines and latencies)
task automatic rel_lone_valid(int unsigned count, ref int unsigned worst);
  for (int i = 0; i < count; i++) begin
    adc_packet lone[$];
    completion_t cmp;
    cycle_t at;
    int gap;
    fill_domain(rel_domain(2200 + i), 1, lone);
    case (i % 4)
      0: cmp = rewritten(lone[0], OP_ENQUEUE);
      1: cmp = rewritten(lone[0], OP_DROP);
      2: begin
        cmp = rewritten(lone[0], OP_ENQUEUE);
        cmp.retag = 1;
        cmp.retag_domain = domain_t'(rel_domain(2300 + i));
      end
      default: cmp = any_outcome(lone[0], 1);
    endcase
    at = cycle + 8;
    finish_at(lone[0], at, cmp);
    ready_low(at - 3 + (i % 8), at + 6);
    wait_released(lone[0], 500);
    step(12);
    gap = int'(rel_first_valid[lone[0].id] - lone[0].cmp_cycle);
    if (gap > int'(worst)) worst = gap;
    if (gap != 3)
      adc_tb_report::error($sformatf("%s: first record valid %0d cycles after its completion, expected 3", lone[0].name(), gap));
  end
endtask

// Enqueue latency as the targets define it, from the completion of the packet's last
// predecessor in its domain or its own, less its rank in a chain freed by one completion
function automatic void load_latency(output int unsigned worst, output real mean, output int unsigned above);
  cycle_t last_cmp[int unsigned];
  cycle_t last_base[int unsigned];
  int unsigned rank[int unsigned];
  adc_packet ordered[$];
  longint total;
  ordered = env.model.history;
  ordered.sort with (item.first_record_cycle * 64'd1000000 + item.order);
  worst = 0;
  total = 0;
  above = 0;
  foreach (ordered[i]) begin
    adc_packet packet;
    int unsigned domain;
    cycle_t base;
    int latency;
    packet = ordered[i];
    domain = packet.domain();
    base = packet.cmp_cycle;
    if (last_cmp.exists(domain) && last_cmp[domain] > base) base = last_cmp[domain];
    if (last_base.exists(domain) && last_base[domain] == base) rank[domain]++;
    else rank[domain] = 0;
    last_base[domain] = base;
    if (!last_cmp.exists(domain) || packet.cmp_cycle > last_cmp[domain]) last_cmp[domain] = packet.cmp_cycle;
    latency = int'(packet.first_record_cycle - base) - int'(rank[domain]);
    if (latency > int'(worst)) worst = latency;
    if (latency > 4) above++;
    total += latency;
  end
  mean = (ordered.size() == 0) ? 0.0 : real'(total) / real'(ordered.size());
endfunction

// Records per cycle and enqueue latency with every thread busy and ready low on `low_pct`
// percent of the cycles. The specification gives 0.95 records per cycle at 10% and states
// no figure for 50%, nor an enqueue latency under backpressure, so those are reported only.
task automatic test_rel_load(int unsigned low_pct);
  int unsigned lone_worst;
  int unsigned worst;
  int unsigned above;
  real mean;
  real rate;
  int unsigned warmup;
  directed_mode();
  bring_up();
  start_release_watch();
  lone_worst = 0;
  rel_lone_valid(24, lone_worst);
  measure("lone_first_valid_max", $sformatf("%0d", lone_worst));
  drain();

  cfg.auto_source = 1;
  cfg.auto_cluster = 1;
  cfg.packets = (packets != 0) ? packets : 24000;
  cfg.domain_hi = 1023;
  cfg.run_min = 20;
  cfg.run_max = 400;
  cfg.tready_pct = 100 - low_pct;
  cfg.copies_pct = 0;
  cfg.drop_pct = 0;
  cfg.retag_pct = 0;
  cfg.rewrite_pct = 30;
  env.model.keep_history = 1;
  warmup = env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] + cfg.packets / 8;
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < warmup) step();
  env.start_window();
  while (env.source.generated < cfg.packets) step();
  rate = env.stop_window();
  drain();
  load_latency(worst, mean, above);
  measure($sformatf("load%0d_records_per_cycle", low_pct), $sformatf("%.4f", rate));
  measure($sformatf("load%0d_enqueue_latency_max", low_pct), $sformatf("%0d", worst));
  measure($sformatf("load%0d_enqueue_latency_mean", low_pct), $sformatf("%.2f", mean));
  measure($sformatf("load%0d_packets_above_4_cycles", low_pct), $sformatf("%0d of %0d", above, env.model.history.size()));
  if (low_pct <= 10 && NUM_THREADS >= 256 && rate < 0.95)
    adc_tb_report::error($sformatf("%.4f records per cycle with ready low on %0d%% of cycles, below 0.95", rate, low_pct));
  finish_traffic();
endtask

task automatic run_release_test(output bit found);
  found = 1;
  case (test_name)
    "rel_parity_held": test_rel_parity_held(0);
    "rel_parity_copies": test_rel_parity_held(1);
    "rel_parity_pair": test_rel_parity_pair();
    "rel_patterns": test_rel_patterns();
    "rel_load_10": test_rel_load(10);
    "rel_load_50": test_rel_load(50);
    default: found = 0;
  endcase
endtask
