// Testbench environment: one sample and one drive step per clock

class adc_tb_env;
  adc_tb_cfg        cfg;
  adc_vif_t         vif;
  adc_ref_model     model;
  adc_sem_checker   semchk;
  adc_source        source;
  adc_cluster       cluster;
  adc_queue_manager qm;
  adc_apb_master    apb;

  cycle_t now;
  bit     in_reset;
  cycle_t ready_allowed_cycle;
  cycle_t reset_release_cycle;
  cycle_t reset_start_cycle;
  cycle_t last_progress;
  bit     stalled;
  bit     gnt_noted;

  // Digest of the output ports, folded in every cycle the reset input is high
  longint unsigned port_digest = 64'hCBF2_9CE4_8422_2325;

  // Domain table initialization, in cycles after the reset input rises
  int unsigned init_cycles = DOMAIN_BANK_DEPTH;

  // Software release of threads that hang for good
  cycle_t release_due[NUM_THREADS];

  // Throughput window
  bit          window_on;
  cycle_t      window_start;
  cycle_t      window_cycles;
  int unsigned window_records;

  // Error log reader: polls ERRLOG_STATUS, then reads and pops each entry
  adc_apb_txn  log_txn;
  int unsigned log_left;
  cycle_t      log_next_poll;

  // Completion handshake cycles by port, kept while a test asks for them
  bit     keep_handshakes;
  cycle_t cmp_handshakes[2][$];
  cycle_t sem_req_handshakes[$];

  // Dispatch enable as last written
  bit     dispatch_enabled = 1;
  cycle_t disable_cycle;
  int unsigned dispatches_after_disable;

  function new(adc_tb_cfg cfg, adc_vif_t vif);
    this.cfg = cfg;
    this.vif = vif;
    model = new(cfg);
    semchk = new(cfg, model);
    source = new(cfg, vif, model);
    cluster = new(cfg, vif, model);
    qm = new(cfg, vif, model);
    apb = new(vif);
    foreach (release_due[t]) release_due[t] = -1;
  endfunction

  // Models forget everything the engine held when its reset was asserted
  function void reset_models();
    model.reset();
    semchk.reset();
    cluster.reset();
    apb.reset();
    foreach (release_due[t]) release_due[t] = -1;
    gnt_noted = 0;
    dispatch_enabled = 1;
    log_txn = null;
    log_left = 0;
  endfunction

  function void reset_released(cycle_t cycle);
    in_reset = 0;
    reset_release_cycle = cycle;
    ready_allowed_cycle = cycle + init_cycles;
    last_progress = cycle;
  endfunction

  function void progress();
    last_progress = now;
  endfunction

  function void check_quiet_in_reset();
    bit any_ready;
    bit any_valid;
    any_ready = vif.s_data_tready || vif.s_ctrl_tready || vif.s_tmr_tready || vif.cmp0_ready || vif.cmp1_ready ||
                vif.sem_req_ready || vif.sem_rel_ready;
    any_valid = vif.dsp_valid || vif.m_enq_tvalid || vif.sem_gnt_valid;
    if ((in_reset && now > reset_start_cycle + 1) || (!in_reset && now < ready_allowed_cycle)) begin
      if (any_ready) adc_tb_report::error("an input port is ready during reset or domain table initialization");
      if (any_valid) adc_tb_report::error("an output is valid during reset or domain table initialization");
    end
  endfunction

  function void on_apb_done(adc_apb_txn txn);
    if (txn.wait_states != 0 && txn.start_cycle > reset_release_cycle + 4)
      adc_tb_report::error($sformatf("APB access to %h took %0d wait states", txn.addr, txn.wait_states));
    if (!txn.write || txn.slverr) return;
    case (txn.addr)
      REG_WDOG_LIMIT:
        model.set_limit(strobe_merge(model.limit_value[$], txn.data, txn.strb) & 32'hF_FFFF, txn.done_cycle);
      // A number the build has no thread for names no quarantined thread, whatever its low bits
      REG_QUAR_RELEASE: if (txn.data[7:0] < NUM_THREADS) model.on_quar_release(thread_t'(txn.data[7:0]), txn.done_cycle);
      REG_ERRLOG_POP: model.window_pop(txn.done_cycle);
      REG_ERRLOG_STATUS: if (txn.strb[1] && txn.data[8]) model.window_clear(txn.done_cycle);
      REG_CTRL: if (txn.strb[0]) begin
        if (dispatch_enabled && !txn.data[0]) begin
          disable_cycle = txn.done_cycle;
          dispatches_after_disable = 0;
        end
        dispatch_enabled = txn.data[0];
      end
      default:
        if (txn.addr >= REG_THREAD_EN && txn.addr < REG_THREAD_EN + 32) begin
          int unsigned word;
          logic [APB_DATA_W-1:0] bits;
          word = (txn.addr - REG_THREAD_EN) / 4;
          bits = '0;
          for (int i = 0; i < 32; i++) if (word * 32 + i < NUM_THREADS) bits[i] = model.thread_enable[word * 32 + i];
          bits = strobe_merge(bits, txn.data, txn.strb);
          for (int i = 0; i < 32; i++) if (word * 32 + i < NUM_THREADS) model.thread_enable[word * 32 + i] = bits[i];
          model.enable_change_cycle = txn.done_cycle;
        end
    endcase
  endfunction

  // Every output port of the engine, with each payload taken only while its valid is high
  // and the APB read data and error only in the last cycle of an access. Payloads outside
  // those cycles are left out because they mean nothing, and a design that registers them
  // differently must still give the same digest. An unknown bit in what is taken sets the
  // lowest bit, so that X and 0 do not fold alike. A multiply alone carries a change only
  // towards the upper bits, and two changes of a word's top bit would cancel, so each word
  // is followed by a shift that brings the upper half back down.
  localparam int unsigned PORT_BITS = 1 + AXIS_W + AXIS_KEEP_W + 1 + $bits(dispatch_t) + 1 + $bits(sem_gnt_t) +
                                      10 + APB_DATA_W + 1;
  localparam int unsigned PORT_WORDS = (PORT_BITS + 64) / 64;

  function void digest_ports();
    logic [PORT_BITS-1:0] ports;
    bit [64*PORT_WORDS-1:0] words;
    bit apb_done;
    apb_done = vif.apb_psel && vif.apb_penable && vif.apb_pready;
    ports = {vif.m_enq_tvalid, vif.m_enq_tvalid ? {vif.m_enq_tdata, vif.m_enq_tkeep} : '0,
             vif.dsp_valid, vif.dsp_valid ? vif.dsp_data : '0,
             vif.sem_gnt_valid, vif.sem_gnt_valid ? vif.sem_gnt_data : '0,
             vif.s_data_tready, vif.s_ctrl_tready, vif.s_tmr_tready, vif.cmp0_ready, vif.cmp1_ready,
             vif.sem_req_ready, vif.sem_rel_ready, vif.apb_pready, vif.irq, apb_done,
             apb_done ? {vif.apb_prdata, vif.apb_pslverr} : '0};
    words = {ports, $isunknown(ports)};
    for (int i = 0; i < PORT_WORDS; i++) begin
      port_digest = (port_digest ^ words[64 * i +: 64]) * 64'hFF51_AFD7_ED55_8CCD;
      port_digest ^= port_digest >> 33;
    end
  endfunction

  function void sample(cycle_t cycle);
    adc_apb_txn txn;
    int unsigned records;
    now = cycle;
    adc_tb_report::now = cycle;
    model.now = cycle;
    check_quiet_in_reset();
    if (vif.rst_ni) digest_ports();
    model.bound.tick(cycle, vif.m_enq_tready, vif.m_enq_tvalid && vif.m_enq_tready, vif.m_enq_tdata, vif.m_enq_tkeep);

    source.sample(cycle);
    if (vif.dsp_valid) model.note_presented(vif.dsp_data);
    if (vif.dsp_valid && vif.dsp_ready) begin
      adc_packet packet;
      packet = model.on_dispatch(vif.dsp_data, cycle);
      cluster.on_dispatch(vif.dsp_data, cycle);
      if (!dispatch_enabled && ++dispatches_after_disable > 8)
        adc_tb_report::error("dispatch continues after DISPATCH_EN was cleared");
      progress();
    end
    if (vif.m_enq_tvalid && vif.m_enq_tready) model.peek_beat(vif.m_enq_tdata, vif.m_enq_tkeep);
    else model.flush_beat_ids.delete();
    if (vif.cmp0_valid && vif.cmp0_ready) begin
      adc_packet packet;
      if (keep_handshakes) cmp_handshakes[0].push_back(cycle);
      packet = model.on_completion(0, vif.cmp0_data, cycle);
      if (packet != null) semchk.on_completion(packet, cycle);
      progress();
    end
    if (vif.cmp1_valid && vif.cmp1_ready) begin
      adc_packet packet;
      if (keep_handshakes) cmp_handshakes[1].push_back(cycle);
      packet = model.on_completion(1, vif.cmp1_data, cycle);
      if (packet != null) semchk.on_completion(packet, cycle);
      progress();
    end
    // Releases first, because the request of the same cycle must see a skip but not a release
    if (vif.sem_rel_valid && vif.sem_rel_ready) begin
      semchk.on_release(vif.sem_rel_data, cycle);
      progress();
    end
    if (vif.sem_req_valid && vif.sem_req_ready) begin
      if (keep_handshakes) sem_req_handshakes.push_back(cycle);
      semchk.on_request(vif.sem_req_data, cycle);
      progress();
    end
    if (vif.sem_gnt_valid && !gnt_noted) begin
      semchk.on_grant(vif.sem_gnt_data, cycle);
      gnt_noted = 1;
    end
    semchk.on_port(vif.sem_gnt_valid, vif.sem_gnt_ready, cycle);
    if (vif.sem_gnt_valid && vif.sem_gnt_ready) begin
      gnt_noted = 0;
      progress();
    end
    records = qm.sample(cycle);
    if (records != 0) progress();
    if (records != 0 && model.records_total / 100000 != (model.records_total - records) / 100000)
      adc_tb_report::note($sformatf("%0d records", model.records_total));
    if (window_on) begin
      window_cycles++;
      window_records += records;
    end
    txn = apb.sample(cycle);
    if (txn != null && txn == log_txn) on_log_txn(txn, cycle);
    else if (txn != null) on_apb_done(txn);
    if (cfg.check_log && !in_reset && cycle >= ready_allowed_cycle) poll_log(cycle);
    model.tick(cycle);
    semchk.tick(cycle);
    cluster.sample(cycle);
    release_hung(cycle);

    if (!in_reset && !stalled && cycle - last_progress > cfg.stall_limit && (model.open_packets != 0 || source.pending() != 0)) begin
      stalled = 1;
      adc_tb_report::error($sformatf("no progress for %0d cycles with %0d packets open", cfg.stall_limit, model.open_packets));
    end
  endfunction

  function void drive();
    source.drive();
    cluster.drive();
    qm.drive();
    apb.drive();
  endfunction

  // The log is read only while the APB agent has nothing else to do, so tests keep their timing
  function void poll_log(cycle_t cycle);
    if (log_txn != null || !apb.idle() || cycle < log_next_poll) return;
    log_txn = apb.post(0, REG_ERRLOG_STATUS, '0);
    log_left = 0;
    log_next_poll = cycle + 8;
  endfunction

  function void on_log_txn(adc_apb_txn txn, cycle_t cycle);
    log_txn = null;
    if (txn.addr == REG_ERRLOG_STATUS) begin
      // Above one event per four cycles the reader falls behind, and the counters account
      // for the events that found the log full
      if (txn.rdata[8] && !model.log_lossy) begin
        model.log_lossy = 1;
        adc_tb_report::note("error log overflowed, so events missing from it are left to the counters");
      end
      if (model.window_exact) begin
        int unsigned count;
        bit overflow;
        adc_log_entry head;
        model.window_view(txn.done_cycle, count, overflow, head);
        if (txn.rdata[5:0] != count || txn.rdata[8] != overflow)
          adc_tb_report::error($sformatf("ERRLOG_STATUS reads %h in cycle %0d, the model gives COUNT %0d and OVERFLOW %0d", txn.rdata,
                                         txn.done_cycle, count, overflow));
      end
      log_left = txn.rdata[5:0];
      if (log_left != 0) log_txn = apb.post(0, REG_ERRLOG_DATA, '0);
    end else if (txn.addr == REG_ERRLOG_DATA) begin
      err_log_t entry;
      entry.kind = err_kind_e'(txn.rdata[31:28]);
      entry.reserved = txn.rdata[27:24];
      entry.thread = thread_t'(txn.rdata[23:16]);
      entry.aux = txn.rdata[15:0];
      if (txn.rdata[27:24] != 0 || txn.rdata[23:16] >= NUM_THREADS)
        adc_tb_report::error($sformatf("ERRLOG_DATA %h has bits set outside its fields", txn.rdata));
      if (model.window_exact) begin
        int unsigned count;
        bit overflow;
        adc_log_entry head;
        model.window_view(txn.done_cycle, count, overflow, head);
        if (head == null || !head.fits(entry))
          adc_tb_report::error($sformatf("ERRLOG_DATA reads %h in cycle %0d, the model gives %s", txn.rdata, txn.done_cycle,
                                         head == null ? "an empty log" : head.name()));
      end
      model.on_log_entry(entry, cycle);
      log_txn = apb.post(1, REG_ERRLOG_POP, '0);
    end else begin
      model.window_pop(txn.done_cycle);
      log_left--;
      if (log_left != 0) log_txn = apb.post(0, REG_ERRLOG_DATA, '0);
    end
  endfunction

  // Threads that never complete are handed back through QUAR_RELEASE
  function void release_hung(cycle_t cycle);
    if (!cfg.auto_quar_release) return;
    foreach (cluster.ctx[t]) begin
      adc_thread_ctx thread_ctx;
      adc_packet packet;
      thread_ctx = cluster.ctx[t];
      if (!thread_ctx.busy || !(thread_ctx.hangs_for_good || (thread_ctx.block == BLOCK_HUNG && thread_ctx.giveup < 0))) continue;
      packet = model.by_thread[t];
      if (packet == null || packet.seq != thread_ctx.seq || packet.state != PKT_TIMEOUT) continue;
      if (release_due[t] < 0) begin
        release_due[t] = cycle + $urandom_range(cfg.quar_release_delay_max, 0);
      end else if (cycle >= release_due[t]) begin
        void'(apb.post(1, REG_QUAR_RELEASE, 32'(t)));
        thread_ctx.busy = 0;
        release_due[t] = -1;
      end
    end
  endfunction

  // Traffic has stopped and every packet has left
  function bit drained();
    return source.done() && model.open_packets == 0 && cluster.idle() && apb.idle();
  endfunction

  function void start_window();
    window_on = 1;
    window_cycles = 0;
    window_records = 0;
  endfunction

  function real stop_window();
    window_on = 0;
    return (window_cycles == 0) ? 0.0 : real'(window_records) / real'(window_cycles);
  endfunction
endclass
