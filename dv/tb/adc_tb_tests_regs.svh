// Register, interrupt and error log tests against the cycle model of the register block

adc_reg_model reg_model;
bit           irq_checked;
int unsigned  next_log_thread;
cycle_t       planned_handshakes[2][$];
cycle_t       last_dispatch_cycle;
int unsigned  reads_checked;

// Cycles from the handshake of a wrong-port completion to its error event, by port, seen
// at the rise of irq_o two cycles after the event. It must equal LOG_EVENT_DELAY.
int           event_latency[2];
int           sem_event_latency;
localparam int unsigned LOG_SEM = 3 % NUM_SEMS;

task automatic regs_bring_up();
  directed_mode();
  cfg.check_log = 0;
  bring_up();
  reg_model = new(cfg);
  reg_model.start(cycle);
  irq_checked = 1;
  env.keep_handshakes = 1;
  foreach (env.cmp_handshakes[p]) env.cmp_handshakes[p].delete();
  next_log_thread = 0;
  event_latency = '{-1, -1};
  sem_event_latency = -1;
  env.sem_req_handshakes.delete();
  reads_checked = 0;
endtask

// Handshakes on the record stream and the dispatch bus move their counters
function automatic void count_handshakes();
  if (vif.dsp_valid && vif.dsp_ready) begin
    reg_model.add_count(REG_CNT_DISPATCH + 4 * int'(vif.dsp_data.cls), cycle);
    last_dispatch_cycle = cycle;
  end
  if (vif.m_enq_tvalid && vif.m_enq_tready) begin
    record_t lower;
    record_t upper;
    lower = vif.m_enq_tdata[RECORD_W-1:0];
    upper = vif.m_enq_tdata[AXIS_W-1:RECORD_W];
    reg_model.add_count(REG_CNT_REC + 4 * int'(lower.status), cycle);
    if (vif.m_enq_tkeep == 16'hFFFF) reg_model.add_count(REG_CNT_REC + 4 * int'(upper.status), cycle);
  end
endfunction

// One cycle with irq_o compared against the model
task automatic reg_step(int unsigned count = 1);
  repeat (count) begin
    bit expected;
    step();
    count_handshakes();
    if (env.model.keep_timed) take_timed_events();
    if (irq_checked) begin
      expected = reg_model.irq_at(cycle);
      if (vif.irq !== expected) adc_tb_report::error($sformatf("irq_o is %b, the model expects %b", vif.irq, expected));
    end
  end
endtask

function automatic adc_apb_txn make_txn(bit write, int unsigned addr, logic [APB_DATA_W-1:0] data,
                                        logic [APB_DATA_W/8-1:0] strb = '1, int unsigned idle = 0,
                                        int unsigned setup_hold = 0);
  adc_apb_txn txn;
  txn = new();
  txn.write = write;
  txn.addr = APB_ADDR_W'(addr);
  txn.data = data;
  txn.strb = strb;
  txn.idle = idle;
  txn.setup_hold = setup_hold;
  return txn;
endfunction

// A finished transfer acts on the model in its access phase, and a read returns what the
// model shows in its setup phase
function automatic void txn_done(adc_apb_txn txn, string label);
  logic [APB_DATA_W-1:0] expected;
  bit mapped;
  mapped = reg_model.mapped(txn.addr);
  if (txn.slverr != !mapped)
    adc_tb_report::error($sformatf("%s: %s of %h answered with PSLVERR %0d", label, txn.write ? "write" : "read", txn.addr, txn.slverr));
  if (txn.wait_states != 0) adc_tb_report::error($sformatf("%s: access to %h took %0d wait states", label, txn.addr, txn.wait_states));
  if (txn.write) begin
    reg_model.write(txn.addr, txn.data, txn.strb, txn.done_cycle);
  end else begin
    expected = reg_model.read(txn.addr, txn.done_cycle);
    if (txn.rdata !== expected)
      adc_tb_report::error($sformatf("%s: read of %h in cycle %0d gives %h, expected %h", label, txn.addr, txn.done_cycle, txn.rdata, expected));
    reads_checked++;
  end
endfunction

// Transfers queued back to back, each with its own idle and setup cycles
task automatic run_txns(adc_apb_txn txns[$], string label);
  int unsigned next;
  foreach (txns[i]) env.apb.queue.push_back(txns[i]);
  next = 0;
  while (next < txns.size()) begin
    reg_step();
    while (next < txns.size() && txns[next].done) begin
      txn_done(txns[next], label);
      next++;
    end
  end
endtask

task automatic reg_rw(bit write, int unsigned addr, logic [APB_DATA_W-1:0] data, string label,
                      logic [APB_DATA_W/8-1:0] strb = '1);
  adc_apb_txn txns[$];
  txns.push_back(make_txn(write, addr, data, strb));
  run_txns(txns, label);
endtask

// Transfer whose access phase is in cycle `access`, started from the cycle two before
function automatic adc_apb_txn post_at(cycle_t access, bit write, int unsigned addr, logic [APB_DATA_W-1:0] data,
                                       logic [APB_DATA_W/8-1:0] strb = '1);
  if (!env.apb.idle()) adc_tb_report::error("APB agent busy where a timed transfer must start");
  if (cycle != access - 2) adc_tb_report::error($sformatf("timed transfer for cycle %0d started in cycle %0d", access, cycle));
  return env.apb.post_now(write, APB_ADDR_W'(addr), data, cycle, strb);
endfunction

task automatic finish_timed(adc_apb_txn txn, cycle_t access, string label);
  while (!txn.done) reg_step();
  if (txn.done_cycle != access) adc_tb_report::error($sformatf("%s: access phase in cycle %0d, planned %0d", label, txn.done_cycle, access));
endtask

// Wrong-port completions

function automatic err_log_t wrong_port_entry(thread_t thread);
  int unsigned domains[$];
  err_log_t entry;
  env.model.table_domains(thread, domains);
  if (domains.size() != 1) adc_tb_report::error($sformatf("thread %0d can hold %0d domains, so AUX is not exact", thread, domains.size()));
  entry.kind = ERR_WRONG_PORT;
  entry.reserved = '0;
  entry.thread = thread;
  entry.aux = 16'(domains[0]);
  return entry;
endfunction

function automatic thread_t log_thread(bit port);
  thread_t thread;
  thread = thread_t'((next_log_thread++) % PORT_THREADS);
  return port ? thread : thread_t'(thread + PORT_THREADS);
endfunction

function automatic completion_t stray_completion(thread_t thread);
  completion_t cmp;
  cmp = '0;
  cmp.thread = thread;
  cmp.seq = 32'h4000_0000 | 32'(thread);
  cmp.op = OP_ENQUEUE;
  cmp.copies = 1;
  return cmp;
endfunction

// Wrong-port completion on `port` whose event falls in cycle `event_cycle`
function automatic void plan_event(bit port, cycle_t event_cycle);
  thread_t thread;
  cycle_t at;
  thread = log_thread(port);
  at = event_cycle - event_latency[port];
  if (at < cycle + 2) adc_tb_report::error($sformatf("completion for cycle %0d planned too late", at));
  env.cluster.send_completion(port, stray_completion(thread), at);
  reg_model.add_event(event_cycle, wrong_port_entry(thread), port);
  planned_handshakes[port].push_back(at);
endfunction

// Every completion must have met the cycle it was planned for
function automatic void check_handshakes(string label);
  for (int p = 0; p < 2; p++) begin
    if (env.cmp_handshakes[p].size() != planned_handshakes[p].size())
      adc_tb_report::error($sformatf("%s: %0d completion handshakes on port %0d, planned %0d", label, env.cmp_handshakes[p].size(), p,
                                     planned_handshakes[p].size()));
    else
      for (int i = 0; i < planned_handshakes[p].size(); i++)
        if (env.cmp_handshakes[p][i] != planned_handshakes[p][i])
          adc_tb_report::error($sformatf("%s: completion on port %0d in cycle %0d, planned %0d", label, p, env.cmp_handshakes[p][i],
                                         planned_handshakes[p][i]));
    env.cmp_handshakes[p].delete();
    planned_handshakes[p].delete();
  end
endfunction

// Event latency from the rise of irq_o, twice per port, against LOG_EVENT_DELAY
task automatic calibrate_events();
  for (int round = 0; round < 2; round++)
    for (int p = 0; p < 2; p++) begin
      thread_t thread;
      cycle_t at;
      cycle_t rise;
      int latency;
      reg_rw(1, REG_IRQ_ENABLE, 32'h1 << ERR_WRONG_PORT, "enable for the event latency");
      reg_rw(0, REG_IRQ_STATUS, 0, "IRQ_STATUS before the event latency");
      irq_checked = 0;
      thread = log_thread(p);
      at = cycle + 3;
      env.cluster.send_completion(p, stray_completion(thread), at);
      planned_handshakes[p].push_back(at);
      rise = -1;
      for (int i = 0; i < 40 && rise < 0; i++) begin
        step();
        if (vif.irq) rise = cycle;
      end
      check_handshakes("event latency");
      latency = int'(rise - 2 - at);
      if (rise < 0 || latency < 0 || latency > 8) begin
        finish_test($sformatf("irq_o after a wrong-port completion on port %0d: rise in cycle %0d, completion in %0d", p, rise, at));
        return;
      end
      if (latency != LOG_EVENT_DELAY)
        adc_tb_report::error($sformatf("wrong-port event of port %0d %0d cycles after its completion, expected %0d", p, latency,
                                       LOG_EVENT_DELAY));
      event_latency[p] = LOG_EVENT_DELAY;
      reg_model.add_event(at + LOG_EVENT_DELAY, wrong_port_entry(thread));
      irq_checked = 1;
      reg_rw(1, REG_IRQ_STATUS, 32'h1 << ERR_WRONG_PORT, "clear after the event latency");
      reg_rw(1, REG_IRQ_ENABLE, 0, "disable after the event latency");
      reg_step(2);
    end
  measure("wrong_port_event_latency", $sformatf("%0d %0d", event_latency[0], event_latency[1]));
endtask

// Reads and writes of every register kind, back to back and with idle cycles, partial
// strobes, unmapped and unaligned addresses
task automatic test_apb_regs();
  adc_apb_txn txns[$];
  int unsigned mapped_words[$];
  int unsigned every[$];
  logic [APB_DATA_W-1:0] data;
  adc_reg_model fresh;
  regs_bring_up();
  fresh = new(cfg);
  fresh.start(0);

  // Reset value of every word of the first 512 bytes and a few above, back to back
  for (int addr = 0; addr < 12'h200; addr += 4) begin
    every.push_back(addr);
    txns.push_back(make_txn(0, addr, '0));
  end
  foreach (every[i]) if (reg_model.mapped(every[i])) begin
    mapped_words.push_back(every[i]);
  end
  txns.push_back(make_txn(0, 12'h200, '0));
  txns.push_back(make_txn(0, 12'h7F0, '0));
  txns.push_back(make_txn(0, 12'hFFC, '0));
  run_txns(txns, "reset values");

  // Every mapped word written with random data and strobes, then read back with gaps
  txns.delete();
  foreach (mapped_words[i]) begin
    txns.push_back(make_txn(1, mapped_words[i], $urandom(), 4'($urandom_range(15, 0))));
    txns.push_back(make_txn(0, mapped_words[i], '0));
  end
  run_txns(txns, "write and read back");
  txns.delete();
  foreach (mapped_words[i]) txns.push_back(make_txn(0, mapped_words[i], '0, '1, $urandom_range(2, 0)));
  run_txns(txns, "read back with gaps");

  // Unaligned and unmapped accesses change nothing
  txns.delete();
  foreach (mapped_words[i]) for (int offset = 1; offset < 4; offset++) begin
    txns.push_back(make_txn(1, mapped_words[i] + offset, $urandom()));
    txns.push_back(make_txn(0, mapped_words[i] + offset, '0));
  end
  foreach (every[i]) if (!reg_model.mapped(every[i])) txns.push_back(make_txn(1, every[i], $urandom()));
  for (int i = 0; i < 32; i++) txns.push_back(make_txn(1, $urandom_range(12'hFFF, 12'h180), $urandom()));
  foreach (mapped_words[i]) txns.push_back(make_txn(0, mapped_words[i], '0));
  run_txns(txns, "unmapped and unaligned");

  // Random mix
  txns.delete();
  for (int i = 0; i < 600; i++) begin
    int unsigned addr;
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 70) addr = mapped_words[$urandom_range(mapped_words.size() - 1, 0)];
    else if (pick < 85) addr = every[$urandom_range(every.size() - 1, 0)];
    else addr = $urandom_range(12'hFFF, 0);
    txns.push_back(make_txn($urandom_range(1, 0), addr, $urandom(), chance(30) ? 4'hF : 4'($urandom_range(15, 0)),
                            chance(60) ? 0 : $urandom_range(3, 1)));
  end
  run_txns(txns, "random mix");

  // Back to the reset values, then traffic against the counters
  txns.delete();
  foreach (mapped_words[i]) begin
    int unsigned addr;
    addr = mapped_words[i];
    if (fresh.stored.exists(addr)) data = fresh.stored[addr];
    else data = (addr == REG_IRQ_STATUS || addr == REG_ERRLOG_STATUS) ? '1 : '0;
    if (addr != REG_ERRLOG_POP && addr != REG_QUAR_RELEASE) txns.push_back(make_txn(1, addr, data));
  end
  foreach (mapped_words[i]) txns.push_back(make_txn(0, mapped_words[i], '0));
  run_txns(txns, "restore");
  for (int i = 0; i < 40; i++) quick_plan(env.source.push(class_e'(i % 3), $urandom_range(NUM_DOMAINS - 1, 0)), $urandom_range(20, 1));
  drain();

  // QUAR_RELEASE acts whatever its strobes, and not from an unaligned address
  begin
    int unsigned id;
    adc_packet packet;
    adc_apb_txn txn;
    bit slverr;
    int unsigned word;
    cfg.auto_quar_release = 0;
    set_limit(300);
    id = env.source.push(CLASS_DATA, 77);
    hang_plan(id);
    wait_dispatch(id, packet);
    wait_released(packet);
    step(4);
    word = packet.thread / 32;
    reg_expect(REG_QUAR_COUNT, 1, "QUAR_COUNT after an expiry");
    reg_expect(REG_QUAR_STATUS + 4 * word, 32'h1 << (packet.thread % 32), "QUAR_STATUS after an expiry");
    reg_access(1, REG_QUAR_RELEASE + 2, 32'(packet.thread), data, slverr);
    if (!slverr) adc_tb_report::error("unaligned QUAR_RELEASE write without PSLVERR");
    step(8);
    reg_expect(REG_QUAR_COUNT, 1, "QUAR_COUNT after an unaligned release");
    txn = env.apb.post(1, REG_QUAR_RELEASE, 32'(packet.thread), 4'b0000);
    while (!txn.done) step();
    step(8);
    reg_expect(REG_QUAR_COUNT, 0, "QUAR_COUNT after a release without strobes");
    reg_expect(REG_QUAR_STATUS + 4 * word, 0, "QUAR_STATUS after a release without strobes");
    set_limit(32'h1_0000);
  end
  finish_traffic();
endtask

// irq_o against IRQ_ENABLE and IRQ_STATUS, a clear meeting a new event of its bit, and
// counters written or read in the cycle they move
task automatic test_reg_races();
  logic [APB_DATA_W-1:0] bit_mask;
  regs_bring_up();
  calibrate_events();
  bit_mask = 32'h1 << ERR_WRONG_PORT;

  // irq_o follows the enable and the status
  plan_event(0, cycle + 12);
  reg_step(16);
  check_handshakes("status for the enable");
  begin
    adc_apb_txn txns[$];
    txns.push_back(make_txn(1, REG_IRQ_ENABLE, bit_mask, '1, 2));
    txns.push_back(make_txn(1, REG_IRQ_ENABLE, 0, 4'b1110, 0));
    txns.push_back(make_txn(1, REG_IRQ_STATUS, bit_mask, 4'b1110, 1));
    txns.push_back(make_txn(0, REG_IRQ_STATUS, 0));
    txns.push_back(make_txn(1, REG_IRQ_ENABLE, 0, '1, 0));
    txns.push_back(make_txn(1, REG_IRQ_ENABLE, bit_mask, '1, 3));
    txns.push_back(make_txn(1, REG_IRQ_STATUS, bit_mask, '1, 0));
    txns.push_back(make_txn(0, REG_IRQ_STATUS, 0));
    run_txns(txns, "irq_o against enable and status");
  end
  reg_step(4);

  // Clear in the cycles around a new event of the same bit
  for (int offset = -2; offset <= 2; offset++)
    for (int enabled = 0; enabled < 2; enabled++) begin
      adc_apb_txn txn;
      cycle_t access;
      string label;
      label = $sformatf("IRQ_STATUS clear with an event %0d cycles after it", offset);
      reg_rw(1, REG_IRQ_ENABLE, enabled ? bit_mask : 0, label);
      plan_event(1, cycle + 10);
      reg_step(14);
      access = cycle + 12;
      plan_event(offset < 0 ? 0 : 1, access + offset);
      while (cycle < access - 2) reg_step();
      txn = post_at(access, 1, REG_IRQ_STATUS, bit_mask);
      finish_timed(txn, access, label);
      txn_done(txn, label);
      reg_step(6);
      check_handshakes(label);
      reg_rw(0, REG_IRQ_STATUS, 0, label);
      reg_rw(0, REG_CNT_ERR + 4 * ERR_WRONG_PORT, 0, label);
    end
  reg_rw(1, REG_IRQ_STATUS, '1, "clear all");
  reg_rw(1, REG_IRQ_ENABLE, 0, "disable all");

  // CNT_ERR written or read around its increment
  for (int offset = -2; offset <= 2; offset++)
    for (int op = 0; op < 3; op++) begin
      string label;
      cycle_t access;
      adc_apb_txn txns[$];
      label = $sformatf("CNT_ERR %s with an event %0d cycles after it", op == 0 ? "write" : "read", offset);
      access = cycle + 14;
      plan_event(op == 2 ? 0 : 1, access + offset);
      if (op == 0) txns.push_back(make_txn(1, REG_CNT_ERR + 4 * ERR_WRONG_PORT, $urandom()));
      else txns.push_back(make_txn(0, REG_CNT_ERR + 4 * ERR_WRONG_PORT, 0));
      if (op == 2) for (int i = 0; i < 3; i++) txns.push_back(make_txn(0, REG_CNT_ERR + 4 * ERR_WRONG_PORT, 0));
      while (cycle < access - 3) reg_step();
      run_txns(txns, label);
      if (txns[0].done_cycle != access) adc_tb_report::error($sformatf("%s: access phase in cycle %0d, planned %0d", label, txns[0].done_cycle, access));
      reg_step(4);
      check_handshakes(label);
      reg_rw(0, REG_CNT_ERR + 4 * ERR_WRONG_PORT, 0, label);
    end

  // Dispatch and record counters written or read around a handshake that the testbench
  // places by holding the ready low
  cfg.dsp_ready_pct = 0;
  cfg.tready_pct = 0;
  for (int offset = -2; offset <= 2; offset++)
    for (int op = 0; op < 3; op++) begin
      int unsigned id;
      id = env.source.push(CLASS_CTRL, $urandom_range(NUM_DOMAINS - 1, 0));
      quick_plan(id, 1);
      counter_trial(0, offset, op);
      counter_trial(1, offset, op);
    end
  cfg.dsp_ready_pct = 100;
  cfg.tready_pct = 100;
  drain();
  env.model.check_drained();
  env.semchk.check_drained();
  measure("reads_checked", $sformatf("%0d", reads_checked));
  measure("cycles", $sformatf("%0d", cycle));
endtask

// One handshake on the dispatch bus (0) or the record stream (1) in cycle access + offset
task automatic counter_trial(bit stream, int offset, int op);
  string label;
  cycle_t access;
  cycle_t handshake;
  cycle_t start;
  int unsigned addr;
  adc_apb_txn txns[$];
  addr = stream ? REG_CNT_REC + 4 * REC_ENQUEUE : REG_CNT_DISPATCH + 4 * CLASS_CTRL;
  label = $sformatf("%s %s with a handshake %0d cycles after it", stream ? "CNT_REC_ENQUEUE" : "CNT_DISPATCH_CTRL",
                    op == 0 ? "write" : "read", offset);
  start = cycle;
  while (!(stream ? vif.m_enq_tvalid : vif.dsp_valid)) begin
    reg_step();
    if (cycle - start > 400) begin
      finish_test($sformatf("%s: nothing waits on the %s", label, stream ? "record stream" : "dispatch bus"));
      return;
    end
  end
  access = cycle + 14;
  handshake = access + offset;
  if (op == 0) txns.push_back(make_txn(1, addr, $urandom()));
  else txns.push_back(make_txn(0, addr, 0));
  if (op == 2) for (int i = 0; i < 3; i++) txns.push_back(make_txn(0, addr, 0));
  while (cycle < access - 3) reg_step();
  foreach (txns[i]) env.apb.queue.push_back(txns[i]);
  begin
    int unsigned next;
    next = 0;
    while (next < txns.size() || cycle <= handshake + 1) begin
      if (cycle == handshake - 1) begin
        if (stream) env.qm.ready = 1;
        else env.cluster.dsp_ready = 1;
      end
      reg_step();
      while (next < txns.size() && txns[next].done) begin
        txn_done(txns[next], label);
        next++;
      end
    end
  end
  if (txns[0].done_cycle != access) adc_tb_report::error($sformatf("%s: access phase in cycle %0d, planned %0d", label, txns[0].done_cycle, access));
  if (stream && env.qm.last_beat_cycle != handshake)
    adc_tb_report::error($sformatf("%s: record beat in cycle %0d, planned %0d", label, env.qm.last_beat_cycle, handshake));
  if (!stream && last_dispatch_cycle != handshake)
    adc_tb_report::error($sformatf("%s: dispatch in cycle %0d, planned %0d", label, last_dispatch_cycle, handshake));
  reg_step(2);
  reg_rw(0, addr, 0, label);
endtask

// Error log

// Oldest entries read and popped, DATA and POP back to back, until `level` are left
task automatic read_log_down(int unsigned level, string label, bit gaps = 0);
  adc_apb_txn txns[$];
  int unsigned have;
  reg_model.apply_through(cycle - 1);
  have = reg_model.log_count();
  for (int i = int'(have); i > int'(level); i--) begin
    txns.push_back(make_txn(0, REG_ERRLOG_DATA, 0, '1, gaps ? $urandom_range(2, 0) : 0));
    txns.push_back(make_txn(1, REG_ERRLOG_POP, $urandom(), 4'($urandom_range(15, 0)), gaps ? $urandom_range(2, 0) : 0));
  end
  txns.push_back(make_txn(0, REG_ERRLOG_STATUS, 0));
  run_txns(txns, label);
endtask

// Log brought to `level` entries by events two cycles apart or by pops
task automatic fill_log(int unsigned level, string label);
  int unsigned have;
  int unsigned count;
  cycle_t first;
  reg_model.apply_through(cycle - 1);
  have = reg_model.log_count();
  if (have > level) begin
    read_log_down(level, label);
    return;
  end
  count = level - have;
  first = cycle + 12;
  for (int i = 0; i < int'(count); i++) plan_event(i % 2, first + 2 * i);
  reg_step(2 * count + 14);
  check_handshakes(label);
  reg_rw(0, REG_ERRLOG_STATUS, 0, label);
endtask

task automatic clear_overflow(string label);
  reg_rw(1, REG_ERRLOG_STATUS, 32'h100, label, 4'b0010);
  reg_rw(1, REG_IRQ_STATUS, '1, label);
endtask

// A pop whose access phase is `offset` cycles before the cycle of one or two new events,
// with the log at `level` entries and OVERFLOW clear
task automatic pop_trial(int offset, int unsigned events, int unsigned level);
  string label;
  cycle_t access;
  adc_apb_txn txn;
  label = $sformatf("pop with %0d events %0d cycles after its access phase, %0d entries", events, offset, level);
  clear_overflow(label);
  fill_log(level, label);
  access = cycle + 14;
  if (events == 2) begin
    plan_event(0, access + offset);
    plan_event(1, access + offset);
  end else begin
    plan_event($urandom_range(1, 0), access + offset);
  end
  while (cycle < access - 2) reg_step();
  txn = post_at(access, 1, REG_ERRLOG_POP, $urandom(), 4'($urandom_range(15, 0)));
  finish_timed(txn, access, label);
  txn_done(txn, label);
  reg_step(8);
  check_handshakes(label);
  reg_rw(0, REG_ERRLOG_STATUS, 0, label);
  reg_rw(0, REG_ERRLOG_DATA, 0, label);
  reg_rw(0, REG_IRQ_STATUS, 0, label);
  reg_rw(0, REG_CNT_ERR + 4 * ERR_WRONG_PORT, 0, label);
endtask

// Request from a thread that is not running, logged as ERR_SEM_THREAD. The request is
// shown from the second cycle after this call, and the semaphore channel takes it there.
function automatic err_log_t stray_request(output cycle_t handshake);
  thread_t thread;
  err_log_t entry;
  thread = log_thread(next_log_thread % 2);
  env.cluster.raw_request(thread, 32'h4000_0000 | 32'(thread), sem_t'(LOG_SEM), SEM_UNORDERED);
  handshake = cycle + 2;
  entry.kind = ERR_SEM_THREAD;
  entry.reserved = '0;
  entry.thread = thread;
  entry.aux = 16'(LOG_SEM);
  return entry;
endfunction

function automatic void check_request_handshake(cycle_t planned, string label);
  if (env.sem_req_handshakes.size() != 1 || env.sem_req_handshakes[0] != planned)
    adc_tb_report::error($sformatf("%s: %0d request handshakes, the first in cycle %0d, planned one in %0d", label,
                                   env.sem_req_handshakes.size(), env.sem_req_handshakes.size() ? env.sem_req_handshakes[0] : -1, planned));
  env.sem_req_handshakes.delete();
endfunction

// Latency of ERR_SEM_THREAD from the rise of irq_o, twice, against LOG_EVENT_DELAY
task automatic calibrate_sem_event();
  for (int round = 0; round < 2; round++) begin
    err_log_t entry;
    cycle_t handshake;
    cycle_t rise;
    int latency;
    reg_rw(1, REG_IRQ_ENABLE, 32'h1 << ERR_SEM_THREAD, "enable for the request event latency");
    reg_rw(0, REG_IRQ_STATUS, 0, "IRQ_STATUS before the request event latency");
    irq_checked = 0;
    entry = stray_request(handshake);
    rise = -1;
    for (int i = 0; i < 40 && rise < 0; i++) begin
      step();
      if (vif.irq) rise = cycle;
    end
    check_request_handshake(handshake, "request event latency");
    latency = int'(rise - 2 - handshake);
    if (rise < 0 || latency < 0 || latency > 8) begin
      finish_test($sformatf("irq_o after a request of a thread that is not running: rise in cycle %0d, request in %0d", rise, handshake));
      return;
    end
    if (latency != LOG_EVENT_DELAY)
      adc_tb_report::error($sformatf("request event %0d cycles after its handshake, expected %0d", latency, LOG_EVENT_DELAY));
    sem_event_latency = LOG_EVENT_DELAY;
    reg_model.add_event(handshake + LOG_EVENT_DELAY, entry);
    irq_checked = 1;
    reg_rw(1, REG_IRQ_STATUS, 32'h1 << ERR_SEM_THREAD, "clear after the request event latency");
    reg_rw(1, REG_IRQ_ENABLE, 0, "disable after the request event latency");
    reg_step(8);
  end
  measure("sem_thread_event_latency", $sformatf("%0d", sem_event_latency));
endtask

// Two wrong-port completions and a semaphore event in one cycle: the first two in source
// order are logged, the third is counted and sets OVERFLOW
task automatic three_events(int unsigned level);
  string label;
  cycle_t event_cycle;
  cycle_t request_cycle;
  cycle_t planned;
  err_log_t entry;
  label = $sformatf("three events in one cycle, %0d entries", level);
  clear_overflow(label);
  fill_log(level, label);
  reg_rw(1, REG_IRQ_ENABLE, 32'h1 << 16, label);
  event_cycle = cycle + 16;
  plan_event(0, event_cycle);
  plan_event(1, event_cycle);
  request_cycle = event_cycle - sem_event_latency;
  while (cycle < request_cycle - 2) reg_step();
  entry = stray_request(planned);
  if (planned != request_cycle) adc_tb_report::error($sformatf("%s: request planned for cycle %0d, due in %0d", label, planned, request_cycle));
  reg_model.add_event(event_cycle, entry, LOG_SRC_SEM_REQUEST);
  reg_step(int'(event_cycle - cycle) + 8);
  check_handshakes(label);
  check_request_handshake(request_cycle, label);
  reg_rw(0, REG_ERRLOG_STATUS, 0, label);
  reg_rw(0, REG_IRQ_STATUS, 0, label);
  reg_rw(0, REG_CNT_ERR + 4 * ERR_SEM_THREAD, 0, label);
  reg_rw(1, REG_IRQ_ENABLE, 0, label);
  read_log_down(0, label);
endtask

// OVERFLOW is set by an event that finds the log full, raises IRQ_STATUS bit 16 only on
// its rise, and is cleared by a 1 in its own byte lane
task automatic overflow_flag();
  string label;
  label = "overflow flag";
  clear_overflow(label);
  fill_log(ERRLOG_DEPTH, label);
  reg_rw(1, REG_IRQ_ENABLE, 32'h1 << 16, label);
  plan_event(0, cycle + 12);
  reg_step(16);
  reg_rw(0, REG_ERRLOG_STATUS, 0, label);
  reg_rw(0, REG_IRQ_STATUS, 0, label);
  reg_rw(1, REG_IRQ_STATUS, 32'h1 << 16, label);
  plan_event(1, cycle + 12);
  reg_step(16);
  reg_rw(0, REG_IRQ_STATUS, 0, "second overflow with OVERFLOW still set");
  reg_rw(1, REG_ERRLOG_STATUS, 32'h100, "OVERFLOW write without its strobe", 4'b0001);
  reg_rw(0, REG_ERRLOG_STATUS, 0, "OVERFLOW write without its strobe");
  reg_rw(1, REG_ERRLOG_STATUS, 32'h100, "OVERFLOW write without its strobe", 4'b1101);
  reg_rw(1, REG_ERRLOG_STATUS, 32'hFFFF_FEFF, "ERRLOG_STATUS write of zero to OVERFLOW");
  reg_rw(0, REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS writes that leave OVERFLOW");
  reg_rw(1, REG_ERRLOG_STATUS, 32'h100, "OVERFLOW clear", 4'b0010);
  reg_rw(0, REG_ERRLOG_STATUS, 0, "OVERFLOW clear");
  reg_rw(0, REG_IRQ_STATUS, 0, "OVERFLOW clear");
  plan_event(0, cycle + 12);
  reg_step(16);
  reg_rw(0, REG_ERRLOG_STATUS, 0, "overflow after the clear");
  reg_rw(0, REG_IRQ_STATUS, 0, "overflow after the clear");
  reg_rw(1, REG_IRQ_ENABLE, 0, label);
  check_handshakes(label);
  clear_overflow(label);
endtask

// Pops of a full, a partly full and an empty log against events in the cycles around the
// pop, except the cycle of its access phase, overflow set and clear, back-to-back pops and
// pops of an empty log
task automatic test_errlog_pops();
  int offsets[3] = '{-1, 1, 2};
  regs_bring_up();
  calibrate_events();
  calibrate_sem_event();
  overflow_flag();
  three_events(10);
  three_events(ERRLOG_DEPTH - 1);
  foreach (offsets[i]) begin
    pop_trial(offsets[i], 1, ERRLOG_DEPTH);
    pop_trial(offsets[i], 2, ERRLOG_DEPTH);
    pop_trial(offsets[i], 2, ERRLOG_DEPTH - 1);
  end
  foreach (offsets[i]) begin
    pop_trial(offsets[i], 1, 20);
    pop_trial(offsets[i], 2, 7);
    pop_trial(offsets[i], 1, 0);
  end
  read_log_down(0, "read out back to back");
  fill_log(ERRLOG_DEPTH, "refill");
  read_log_down(3, "read out with gaps", 1);

  // Empty log: more pops than entries, DATA reads 0, and the next event is kept
  begin
    adc_apb_txn txns[$];
    for (int i = 0; i < 6; i++) begin
      txns.push_back(make_txn(1, REG_ERRLOG_POP, 0, 4'b0000));
      txns.push_back(make_txn(0, REG_ERRLOG_STATUS, 0));
      txns.push_back(make_txn(1, REG_ERRLOG_POP, $urandom(), '1));
      txns.push_back(make_txn(0, REG_ERRLOG_DATA, 0));
    end
    run_txns(txns, "pops of an empty log");
  end
  fill_log(1, "event after pops of an empty log");
  reg_rw(0, REG_ERRLOG_DATA, 0, "event after pops of an empty log");
  read_log_down(0, "last entry");
  reg_rw(0, REG_CNT_ERR + 4 * ERR_WRONG_PORT, 0, "events counted");
  measure("events_lost", $sformatf("%0d", reg_model.lost_events));
  measure("reads_checked", $sformatf("%0d", reads_checked));
  measure("cycles", $sformatf("%0d", cycle));
endtask

// Pop in the cycle of the log write of one or two new events, the log full, partly full
// and empty, and in the cycles around it
task automatic test_errlog_pop_race();
  regs_bring_up();
  calibrate_events();
  for (int offset = -1; offset <= 1; offset++) begin
    pop_trial(offset, 1, ERRLOG_DEPTH);
    pop_trial(offset, 2, ERRLOG_DEPTH);
  end
  pop_trial(0, 1, 20);
  pop_trial(0, 2, 7);
  pop_trial(0, 1, 0);
  read_log_down(0, "read out");
  measure("events_lost", $sformatf("%0d", reg_model.lost_events));
  measure("reads_checked", $sformatf("%0d", reads_checked));
  measure("cycles", $sformatf("%0d", cycle));
endtask

// Transfers whose setup phase is held for several cycles. Each must act once, in its access
// phase, with no wait state, and irq_o must not move before the access phase.
task automatic test_apb_setup_hold();
  adc_apb_txn txns[$];
  logic [APB_DATA_W-1:0] bit_mask;
  regs_bring_up();
  calibrate_events();
  bit_mask = 32'h1 << ERR_WRONG_PORT;
  plan_event(0, cycle + 12);
  reg_step(16);
  check_handshakes("status for the held setup phases");
  txns.push_back(make_txn(1, REG_IRQ_ENABLE, bit_mask, '1, 2, 5));
  txns.push_back(make_txn(0, REG_IRQ_ENABLE, 0, '1, 0, 3));
  txns.push_back(make_txn(1, REG_IRQ_STATUS, bit_mask, '1, 0, 4));
  txns.push_back(make_txn(0, REG_IRQ_STATUS, 0, '1, 1, 2));
  for (int i = 0; i < 40; i++)
    txns.push_back(make_txn($urandom_range(1, 0), chance(50) ? REG_STARVE_LIMIT : REG_CNT_RETAG, $urandom(), '1,
                            $urandom_range(2, 0), $urandom_range(6, 0)));
  run_txns(txns, "held setup phases");
  measure("cycles", $sformatf("%0d", cycle));
endtask
