// Testbench tasks shared by the tests

// Result line and exit
function automatic void finish_test(string reason);
  if (test_done) return;
  test_done = 1;
  if (reason != "") adc_tb_report::error(reason);
  measure("head_wait_max", $sformatf("%0d (%s)", env.model.bound.wait_max, env.model.bound.wait_max_name));
  measure("head_waits_measured", $sformatf("%0d, up to %0d younger re-tags during one, up to %0d re-tags for the inserter beside one",
                                           env.model.bound.measured, env.model.bound.insertions_max, env.model.bound.busy_max));
  if (env.model.bound.pairs != 0)
    measure("retag_leave_wait_max", $sformatf("%0d over %0d re-tags", env.model.bound.pair_max, env.model.bound.pairs));
  measure("port_digest", $sformatf("%016h", env.port_digest));
  if (adc_tb_report::errors == 0) begin
    $display("TEST %s PASS", test_name);
    $finish;
  end else begin
    $display("TEST %s FAIL %s", test_name, adc_tb_report::first_error);
    $fatal(1, "test %s failed with %0d errors", test_name, adc_tb_report::errors);
  end
endfunction

function automatic void measure(string name, string value);
  $display("MEASURE %s %s", name, value);
endfunction

// Ends the run on a stall, too many errors or the cycle limit
task automatic watchdog();
  forever begin
    @(tick);
    if (env.stalled) finish_test("");
    if (adc_tb_report::errors >= cfg.max_errors) finish_test("");
    if (max_cycles != 0 && cycle > max_cycles) finish_test($sformatf("cycle limit %0d reached", max_cycles));
  end
endtask

// Registers
task automatic reg_access(input bit write, input int unsigned addr, input logic [APB_DATA_W-1:0] data,
                          output logic [APB_DATA_W-1:0] rdata, output bit slverr);
  adc_apb_txn txn;
  txn = env.apb.post(write, APB_ADDR_W'(addr), data);
  while (!txn.done) step();
  rdata = txn.rdata;
  slverr = txn.slverr;
endtask

task automatic reg_write(input int unsigned addr, input logic [APB_DATA_W-1:0] data);
  logic [APB_DATA_W-1:0] rdata;
  bit slverr;
  reg_access(1, addr, data, rdata, slverr);
  if (slverr) adc_tb_report::error($sformatf("write to %h answered with PSLVERR", addr));
endtask

task automatic reg_read(input int unsigned addr, output logic [APB_DATA_W-1:0] data);
  bit slverr;
  reg_access(0, addr, '0, data, slverr);
  if (slverr) adc_tb_report::error($sformatf("read of %h answered with PSLVERR", addr));
endtask

task automatic reg_expect(input int unsigned addr, input logic [APB_DATA_W-1:0] expected, input string name);
  logic [APB_DATA_W-1:0] data;
  reg_read(addr, data);
  if (data !== expected) adc_tb_report::error($sformatf("%s reads %0d (%h), expected %0d", name, data, data, expected));
endtask

task automatic set_limit(int unsigned limit);
  reg_write(REG_WDOG_LIMIT, limit);
endtask

// Reset with the models cleared; the engine is usable once INIT_DONE reads 1
task automatic reset_dut(int unsigned hold);
  vif.rst_ni = 1'b0;
  env.in_reset = 1;
  env.reset_start_cycle = cycle;
  env.reset_models();
  step(hold);
  vif.rst_ni = 1'b1;
  env.reset_released(cycle);
endtask

task automatic wait_init();
  logic [APB_DATA_W-1:0] status;
  cycle_t start;
  start = cycle;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[0]) break;
    if (cycle - start > 3 * env.init_cycles) begin
      finish_test("INIT_DONE never set");
      return;
    end
    step(64);
  end
  if (cycle < env.ready_allowed_cycle - 16)
    adc_tb_report::error($sformatf("INIT_DONE after %0d cycles, before the domain table could be cleared", cycle - (env.ready_allowed_cycle - env.init_cycles)));
endtask

// Reset, initialization and the watchdog limit of the test
task automatic bring_up();
  cfg.packets = (packets != 0) ? packets : cfg.packets;
  reset_dut($urandom_range(8, 3));
  wait_init();
  if (cfg.wdog_limit != 32'h10000) set_limit(cfg.wdog_limit);
endtask

task automatic drain(int unsigned limit = 200000);
  cycle_t start;
  start = cycle;
  while (!env.drained()) begin
    step();

    // The limit counts from the end of the stimulus; stalls before it are the progress watchdog's
    if (!env.source.done()) start = cycle;
    if (cycle - start > limit) begin
      int unsigned busy;
      int unsigned blocked[5];
      busy = 0;
      blocked = '{default: 0};
      foreach (env.cluster.ctx[t])
        if (env.cluster.ctx[t].busy && !env.cluster.ctx[t].hangs_for_good) begin
          busy++;
          blocked[env.cluster.ctx[t].block]++;
        end
      finish_test($sformatf("traffic did not drain in %0d cycles: %0d packets open, %0d descriptors queued, %0d threads busy (%0d on a grant, %0d on a channel, %0d hung), APB %s",
                            limit, env.model.open_packets, env.source.pending(), busy, blocked[BLOCK_GRANT], blocked[BLOCK_CHANNEL],
                            blocked[BLOCK_HUNG], env.apb.idle() ? "idle" : "busy"));
      return;
    end
  end
  step(40);
endtask

task automatic check_registers(bit errors_checked = 1);
  logic [APB_DATA_W-1:0] data;
  int unsigned counts[ERR_KINDS];
  int unsigned quarantined;
  int unsigned checked;

  reg_expect(REG_STATUS, 32'h1, "STATUS");
  reg_expect(REG_BUILD, {16'(cfg.num_queues()), 8'(cfg.max_copies()), 7'b0, cfg.build == BUILD_EGRESS}, "BUILD");
  for (int c = 0; c < 3; c++) reg_expect(REG_CNT_DISPATCH + 4 * c, env.model.dispatch_count[c], $sformatf("CNT_DISPATCH class %0d", c));
  for (int s = 0; s < REC_STATUS_KINDS; s++) reg_expect(REG_CNT_REC + 4 * s, env.model.record_count[s], $sformatf("CNT_REC status %0d", s));
  if (env.model.flush_domain.size() == 0) reg_expect(REG_CNT_RETAG, env.model.retag_count, "CNT_RETAG");
  reg_expect(REG_CNT_SEM_GRANT, env.semchk.grants_ok, "CNT_SEM_GRANT");
  reg_expect(REG_CNT_SEM_AUTO_RELEASE, env.semchk.auto_release_exact + env.model.window_auto_release, "CNT_SEM_AUTO_RELEASE");

  for (int k = 0; k < ERR_KINDS; k++) begin
    reg_read(REG_CNT_ERR + 4 * k, data);
    counts[k] = data;
  end
  checked = (1 << ERR_KINDS) - 1;
  if (errors_checked) env.model.check_error_counts(counts, checked);

  quarantined = 0;
  foreach (env.model.by_thread[t])
    if (env.model.by_thread[t] != null && env.model.by_thread[t].state == PKT_TIMEOUT && !env.model.by_thread[t].late_seen)
      quarantined++;
  reg_read(REG_THREADS, data);
  if (data[8:0] != 0) adc_tb_report::error($sformatf("THREADS.IN_FLIGHT is %0d after drain", data[8:0]));
  if (data[24:16] != NUM_THREADS - quarantined)
    adc_tb_report::error($sformatf("THREADS.FREE is %0d, expected %0d", data[24:16], NUM_THREADS - quarantined));
  reg_expect(REG_QUAR_COUNT, quarantined, "QUAR_COUNT");
  for (int w = 0; w < THREAD_WORDS; w++) begin
    logic [31:0] expected;
    expected = '0;
    for (int i = 0; i < 32 && w * 32 + i < NUM_THREADS; i++) begin
      adc_packet packet;
      packet = env.model.by_thread[w * 32 + i];
      expected[i] = packet != null && packet.state == PKT_TIMEOUT && !packet.late_seen;
    end
    reg_expect(REG_QUAR_STATUS + 4 * w, expected, $sformatf("QUAR_STATUS%0d", w));
  end
endtask

// Reads the log until it is empty, then every entry the model expects must have been read
task automatic flush_log();
  logic [APB_DATA_W-1:0] status;
  if (!cfg.check_log) return;
  forever begin
    while (env.log_txn != null || !env.apb.idle()) step();
    reg_read(REG_ERRLOG_STATUS, status);
    if (status[5:0] == 0) break;
    step(16);
  end
  env.model.check_log_drained();
endtask

// Drain, then the scoreboard, log and register checks
task automatic finish_traffic(bit errors_checked = 1);
  drain();
  flush_log();
  env.model.check_drained();
  env.semchk.check_drained();
  check_registers(errors_checked);
  measure("records", $sformatf("%0d", env.model.records_total));
  for (int k = 0; k < REC_STATUS_KINDS; k++) begin
    rec_status_e status;
    status = rec_status_e'(k);
    if (env.model.record_count[k] != 0) measure($sformatf("records_%s", status.name()), $sformatf("%0d", env.model.record_count[k]));
  end
  for (int k = 0; k < ERR_KINDS; k++) begin
    err_kind_e kind;
    kind = err_kind_e'(k);
    if (env.model.error_exact[k] != 0) measure($sformatf("events_%s", kind.name()), $sformatf("%0d", env.model.error_exact[k]));
  end
  measure("events_either_kind", $sformatf("%0d", env.model.error_either.size()));
  measure("events_optional", $sformatf("%0d", env.model.error_optional.size()));
  if (cfg.check_log) measure("log_entries_checked", $sformatf("%0d", env.model.log_read));
  if (env.model.log_lossy) measure("log_events_lost_to_overflow", $sformatf("%0d", env.model.log_missing));
  if (cfg.check_log)
    measure("log_prediction", env.model.window_exact ? $sformatf("exact, %0d dropped", env.model.window_lost)
                                                     : $sformatf("given up: %s", env.model.window_broken));
  measure("semaphore_grants", $sformatf("%0d ok, %0d error", env.semchk.grants_ok,
          env.semchk.grants_error[1] + env.semchk.grants_error[2] + env.semchk.grants_error[3]));
  measure("cycles", $sformatf("%0d", cycle));
endtask

// Waits for a packet to be dispatched and returns it
task automatic wait_dispatch(int unsigned id, output adc_packet packet, input int unsigned limit = 5000);
  cycle_t start;
  start = cycle;
  packet = null;
  while (1) begin
    if (env.model.by_id.exists(id) && env.model.by_id[id].dispatched) begin
      packet = env.model.by_id[id];
      return;
    end
    if (cycle - start > limit) begin
      finish_test($sformatf("packet %0d not dispatched within %0d cycles", id, limit));
      return;
    end
    step();
  end
endtask

task automatic wait_released(adc_packet packet, input int unsigned limit = 5000);
  cycle_t start;
  start = cycle;
  while (!packet.finished) begin
    if (cycle - start > limit) begin
      finish_test($sformatf("%s never released", packet.name()));
      return;
    end
    step();
  end
endtask
