// Directed and random tests, chosen by +TEST=name

function automatic int unsigned running_threads();
  int unsigned count;
  count = 0;
  foreach (env.model.by_thread[t])
    if (env.model.by_thread[t] != null && env.model.by_thread[t].state == PKT_RUNNING) count++;
  return count;
endfunction

function automatic completion_t plain_completion(adc_packet packet, op_e op, int unsigned queue);
  completion_t cmp;
  cmp = '0;
  cmp.thread = packet.thread;
  cmp.seq = packet.seq;
  cmp.op = op;
  cmp.copies = 1;
  cmp.queues[0] = queue_t'(queue);
  cmp.handle = packet.desc.handle;
  cmp.length = packet.desc.length;
  return cmp;
endfunction

// Directed thread program: complete after a wait, with a given outcome
task automatic finish_after(adc_packet packet, int unsigned wait_cycles, completion_t cmp);
  action_t steps[$];
  env.cluster.ctx[packet.thread].cmp = cmp;
  steps.push_back(env.cluster.wait_action(wait_cycles));
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.give(packet.thread, steps);
endtask

// A hung thread finally completes
task automatic unhang(adc_packet packet, completion_t cmp);
  action_t steps[$];
  env.cluster.ctx[packet.thread].steps.delete();
  env.cluster.ctx[packet.thread].block = BLOCK_NONE;
  env.cluster.ctx[packet.thread].cmp = cmp;
  steps.push_back(env.cluster.simple(ACT_COMPLETE));
  env.cluster.give(packet.thread, steps);
endtask

task automatic finish_at(adc_packet packet, cycle_t at, completion_t cmp);
  action_t steps[$];
  env.cluster.ctx[packet.thread].cmp = cmp;
  steps.push_back(env.cluster.complete_at(at));
  env.cluster.give(packet.thread, steps);
endtask

// Pushes descriptors into one domain and waits for all of them to be dispatched
task automatic fill_domain(int unsigned domain, int unsigned count, ref adc_packet packets[$]);
  int unsigned ids[$];
  adc_packet packet;
  for (int i = 0; i < count; i++) ids.push_back(env.source.push(CLASS_DATA, domain));
  foreach (ids[i]) begin
    wait_dispatch(ids[i], packet);
    packets.push_back(packet);
  end
endtask

function automatic void directed_mode();
  cfg.auto_source = 0;
  cfg.auto_cluster = 0;
  cfg.tready_pct = 100;
  cfg.dsp_ready_pct = 100;
endfunction

// Main path

task automatic test_smoke();
  cfg.packets = 64;
  cfg.domain_hi = 7;
  cfg.retag_pct = 0;
  cfg.drop_pct = 0;
  cfg.copies_pct = 0;
  cfg.rewrite_pct = 0;
  bring_up();
  finish_traffic();
endtask

task automatic test_random();
  cfg.packets = 4000;
  cfg.domain_hi = 63;
  cfg.retag_pct = 15;
  cfg.retag_domain_hi = 63;
  cfg.drop_pct = 10;
  cfg.copies_pct = 25;
  cfg.rewrite_pct = 30;
  cfg.run_min = 1;
  cfg.run_max = 120;
  cfg.tready_pct = 80;
  cfg.dsp_ready_pct = 85;
  cfg.source_valid_pct = 80;
  cfg.cmp_idle_pct = 10;
  bring_up();
  finish_traffic();
endtask

task automatic test_one_domain();
  int unsigned busy_max;
  cfg.packets = 1500;
  cfg.domain_lo = 9;
  cfg.domain_hi = 9;
  cfg.data_weight = 100;
  cfg.ctrl_weight = 0;
  cfg.timer_weight = 0;
  cfg.retag_pct = 0;
  cfg.run_min = 320;
  cfg.run_max = 900;
  bring_up();
  busy_max = 0;
  while (!env.drained()) begin
    int unsigned busy;
    step();
    busy = running_threads();
    if (busy > busy_max) busy_max = busy;
    if (cycle > 400000) break;
  end
  measure("running_threads_max", $sformatf("%0d", busy_max));
  if (busy_max != NUM_THREADS) adc_tb_report::error($sformatf("only %0d threads ran at once in one domain", busy_max));
  finish_traffic();
endtask

// The sole entry of a domain leaves around the cycle a new dispatch links behind it
task automatic test_link_release();
  adc_packet first;
  adc_packet second;
  int unsigned id;
  cycle_t base;
  directed_mode();
  bring_up();
  for (int variant = 0; variant < 2; variant++)
    for (int offset = -3; offset <= 14; offset++) begin
      int unsigned domain;
      completion_t cmp;
      domain = 200 + variant * 32 + (offset + 3);
      id = env.source.push(CLASS_DATA, domain);
      wait_dispatch(id, first);
      step(4);
      base = cycle + 6;
      cmp = plain_completion(first, OP_ENQUEUE, 1);
      if (variant == 1) begin
        cmp.retag = 1;
        cmp.retag_domain = domain_t'(domain + 1000);
      end
      finish_at(first, base + offset, cmp);
      step(4);
      id = env.source.push(CLASS_DATA, domain);
      wait_dispatch(id, second);
      finish_after(second, $urandom_range(3, 0), plain_completion(second, OP_ENQUEUE, 2));
      wait_released(second);
      if (first.cmp_cycle != base + offset)
        adc_tb_report::error($sformatf("directed completion landed at cycle %0d, not %0d", first.cmp_cycle, base + offset));
      measure($sformatf("link_release_variant%0d_offset%0d_dispatch_minus_completion", variant, offset),
              $sformatf("%0d", second.dispatch_cycle - first.cmp_cycle));
    end
  finish_traffic();
endtask

// Finished packets behind one late head leave at one per cycle
task automatic test_chains();
  int unsigned worst;
  directed_mode();
  bring_up();
  worst = 0;
  for (int trial = 0; trial < 12; trial++) begin
    adc_packet chain[$];
    int unsigned length;
    int unsigned domain;
    length = $urandom_range(24, 3);
    domain = 300 + trial;
    fill_domain(domain, length, chain);
    for (int i = 1; i < chain.size(); i++)
      finish_after(chain[i], $urandom_range(40, 0), plain_completion(chain[i], chance(20) ? OP_DROP : OP_ENQUEUE, $urandom_range(cfg.num_queues() - 1, 0)));
    while (1) begin
      bit all_done;
      all_done = 1;
      for (int i = 1; i < chain.size(); i++) if (chain[i].state != PKT_DONE) all_done = 0;
      if (all_done) break;
      step();
    end
    step(10);
    finish_after(chain[0], 0, plain_completion(chain[0], OP_ENQUEUE, 3));
    foreach (chain[i]) wait_released(chain[i]);
    for (int i = 1; i < chain.size(); i++) begin
      int unsigned gap;
      gap = int'(chain[i].first_record_cycle - chain[i-1].first_record_cycle);
      if (gap > worst) worst = gap;
      if (gap > 1) adc_tb_report::error($sformatf("chain of %0d in domain %0d: %s left %0d cycles after its predecessor", length, domain, chain[i].name(), gap));
    end
  end
  measure("chain_record_spacing_max", $sformatf("%0d", worst));
  finish_traffic();
endtask

task automatic test_copies();
  cfg.packets = 3000;
  cfg.domain_hi = 31;
  cfg.copies_pct = 70;
  cfg.drop_pct = 10;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 31;
  cfg.tready_pct = 60;
  cfg.run_min = 1;
  cfg.run_max = 80;
  bring_up();
  finish_traffic();
endtask

task automatic test_malformed();
  cfg.packets = 3000;
  cfg.domain_hi = 31;
  cfg.malformed_pct = 30;
  cfg.junk_field_pct = 30;
  cfg.copies_pct = 20;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 31;
  cfg.tready_pct = 85;
  bring_up();
  finish_traffic();
endtask

task automatic test_backpressure();
  cfg.packets = 3000;
  cfg.domain_hi = 15;
  cfg.retag_pct = 10;
  cfg.retag_domain_hi = 15;
  cfg.tready_pct = 30;
  cfg.dsp_ready_pct = 40;
  cfg.source_valid_pct = 50;
  cfg.cmp_idle_pct = 40;
  cfg.gnt_ready_pct = 50;
  cfg.sem_pct = 30;
  cfg.sem_idle_pct = 30;
  cfg.run_min = 1;
  cfg.run_max = 60;
  bring_up();
  finish_traffic();
endtask

function automatic int unsigned busy_count();
  int unsigned count;
  count = 0;
  foreach (env.model.by_thread[t])
    if (env.model.by_thread[t] != null && (env.model.by_thread[t].state == PKT_RUNNING ||
        (env.model.by_thread[t].state == PKT_DONE && !env.model.by_thread[t].released)))
      count++;
  return count;
endfunction

// Records per cycle with every thread busy
task automatic throughput_run(bit mixed);
  real rate;
  int unsigned warmup;
  real busy_sum;
  cfg.packets = 24000;
  cfg.domain_hi = 1023;
  cfg.run_min = 20;
  cfg.run_max = 400;
  cfg.tready_pct = 90;
  cfg.copies_pct = 0;
  cfg.drop_pct = mixed ? 10 : 0;
  cfg.retag_pct = mixed ? 10 : 0;
  cfg.retag_domain_hi = 1023;
  bring_up();
  warmup = cfg.packets / 8;
  while (env.model.dispatch_count[0] + env.model.dispatch_count[1] + env.model.dispatch_count[2] < warmup) step();
  env.start_window();
  busy_sum = 0;
  while (env.source.generated < cfg.packets) begin
    step();
    busy_sum += real'(busy_count());
  end
  rate = env.stop_window();
  measure(mixed ? "throughput_mixed_records_per_cycle" : "throughput_records_per_cycle", $sformatf("%.4f", rate));
  measure(mixed ? "throughput_mixed_threads_busy_avg" : "throughput_threads_busy_avg",
          $sformatf("%.1f", busy_sum / real'(env.window_cycles)));
  if (!mixed && rate < 0.95) adc_tb_report::error($sformatf("throughput %.4f records per cycle is below 0.95", rate));
  finish_traffic();
endtask


// Cycles from the completion that frees a packet to its first record
task automatic test_latency();
  int unsigned worst;
  int unsigned samples;
  directed_mode();
  bring_up();
  worst = 0;
  samples = 0;

  // Lone packets
  for (int i = 0; i < 48; i++) begin
    adc_packet lone[$];
    completion_t cmp;
    fill_domain(400 + i, 1, lone);
    cmp = plain_completion(lone[0], OP_ENQUEUE, i % cfg.num_queues());
    case (i % 4)
      1: cmp.op = OP_DROP;
      2: begin
        cmp.retag = 1;
        cmp.retag_domain = domain_t'(900 + i);
      end
      3: if (cfg.build == BUILD_EGRESS) begin
        cmp.op = OP_COPIES;
        cmp.copies = 3;
        cmp.queues[1] = 7;
        cmp.queues[2] = 8;
      end
      default: ;
    endcase
    finish_after(lone[0], $urandom_range(6, 0), cmp);
    wait_released(lone[0]);
    step(8);
    worst = note_latency(lone, worst);
    samples++;
  end

  // Chains released by their head, and successors that finish just after it
  for (int trial = 0; trial < 16; trial++) begin
    adc_packet chain[$];
    int unsigned length;
    length = $urandom_range(10, 2);
    fill_domain(500 + trial, length, chain);
    if (trial % 2 == 0) begin
      for (int i = 1; i < chain.size(); i++) finish_after(chain[i], $urandom_range(20, 0), plain_completion(chain[i], OP_ENQUEUE, 5));
      while (1) begin
        bit all_done;
        all_done = 1;
        for (int i = 1; i < chain.size(); i++) if (chain[i].state != PKT_DONE) all_done = 0;
        if (all_done) break;
        step();
      end
      step(10);
      finish_after(chain[0], 0, plain_completion(chain[0], OP_ENQUEUE, 6));
    end else begin
      for (int i = 0; i < chain.size(); i++) finish_after(chain[i], 2 * i + $urandom_range(1, 0), plain_completion(chain[i], OP_ENQUEUE, 6));
    end
    foreach (chain[i]) wait_released(chain[i]);
    step(8);
    worst = note_latency(chain, worst);
    samples += chain.size();
  end
  measure("enqueue_latency_max", $sformatf("%0d", worst));
  measure("enqueue_latency_samples", $sformatf("%0d", samples));
  if (worst > 4) adc_tb_report::error($sformatf("enqueue latency %0d cycles is above 4", worst));
  finish_traffic();
endtask

// Latency of each packet of a domain, taken in dispatch order; a packet freed by
// the same completion as the k-1 before it is allowed k-1 extra cycles.
function automatic int unsigned note_latency(adc_packet packets[$], int unsigned worst);
  cycle_t base;
  cycle_t previous_base;
  int unsigned rank;
  previous_base = -1;
  base = -1;
  rank = 0;
  foreach (packets[i]) begin
    int latency;
    if (packets[i].cmp_cycle > base) base = packets[i].cmp_cycle;
    rank = (base == previous_base) ? rank + 1 : 0;
    previous_base = base;
    latency = int'(packets[i].first_record_cycle - base) - int'(rank);
    if (latency > int'(worst)) worst = latency;
    if (latency > 4)
      adc_tb_report::error($sformatf("%s: first record %0d cycles after the completion at %0d (rank %0d in its chain)",
                                     packets[i].name(), packets[i].first_record_cycle - base, base, rank));
  end
  return worst;
endfunction

`include "adc_tb_tests_err.svh"
`include "adc_tb_tests_race.svh"
`include "adc_tb_tests_rel.svh"
`include "adc_tb_tests_semx.svh"
`include "adc_tb_tests_regs.svh"
`include "adc_tb_tests_grant.svh"
`include "adc_tb_tests_errwin.svh"
`include "adc_tb_tests_window.svh"
`include "adc_tb_tests_bound.svh"
`include "adc_tb_tests_ports.svh"
`include "adc_tb_tests_retag.svh"
`include "adc_tb_tests_second.svh"

task automatic run_test();
  case (test_name)
    "smoke": test_smoke();
    "random": test_random();
    "one_domain_256": test_one_domain();
    "link_release_race": test_link_release();
    "chains": test_chains();
    "copies": test_copies();
    "malformed": test_malformed();
    "backpressure": test_backpressure();
    "throughput": throughput_run(0);
    "throughput_retag": throughput_run(1);
    "latency": test_latency();
    "sem_turn_link": test_sem_turn_link();
    "sem_four_ends": test_sem_four_ends();
    "reset_every_port": test_reset_every_port();
    "errlog_full": test_errlog_full();
    "apb_regs": test_apb_regs();
    "reg_races": test_reg_races();
    "errlog_pops": test_errlog_pops();
    "errlog_pop_race": test_errlog_pop_race();
    "apb_setup_hold": test_apb_setup_hold();
    default: begin
      bit found;
      run_error_test(found);
      if (!found) run_release_test(found);
      if (!found) run_semx_test(found);
      if (!found) run_grant_test(found);
      if (!found) run_errwin_test(found);
      if (!found) run_bound_test(found);
      if (!found) run_ports_test(found);
      if (!found) run_retag_test(found);
      if (!found) run_second_test(found);
      if (!found) finish_test($sformatf("unknown test %s", test_name));
    end
  endcase
endtask
