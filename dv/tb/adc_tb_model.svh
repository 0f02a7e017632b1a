// Reference model and record scoreboard

class adc_tb_report;
  static int unsigned errors;
  static string first_error = "";
  static cycle_t now;
  static int unsigned max_errors = 10;
  static bit verbose;

  static function void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= max_errors) $display("ERROR cycle %0d: %s", now, message);
  endfunction

  static function void note(string message);
    $display("NOTE  cycle %0d: %s", now, message);
  endfunction

  static function void trace(string message);
    if (verbose) $display("TRACE cycle %0d: %s", now, message);
  endfunction
endclass

typedef enum {
  PKT_QUEUED,
  PKT_RUNNING,
  PKT_DONE,
  PKT_TIMEOUT
} pkt_state_e;

typedef enum {
  FATE_RUNNING,
  FATE_COMPLETED,
  FATE_TIMEOUT
} pkt_fate_e;

class adc_packet;
  int unsigned id;
  class_e      cls;
  desc_t       desc;
  cycle_t      accept_cycle;
  longint      order;
  pkt_state_e  state = PKT_QUEUED;

  // Dispatch
  bit      dispatched;
  seq_t    seq;
  thread_t thread;
  cycle_t  dispatch_cycle;

  // Watchdog: due from due_cycle, expiry in expiry_cycle
  bit     due;
  cycle_t due_cycle = -1;
  bit     due_taken;
  cycle_t expiry_cycle = -1;
  bit     context_bad;

  // First completion handshake with the right stamp, accepted or late
  cycle_t      handshake_cycle = -1;

  // Accepted or possibly accepted completion
  bit          cmp_seen;
  cycle_t      cmp_cycle;
  completion_t cmp;
  rec_status_e cmp_status;
  int unsigned copies;
  bit          retag;
  domain_t     retag_domain;
  bit          late_seen;
  cycle_t      late_cycle = -1;
  bit          held_semaphore;

  // Ordered turn
  cycle_t pass_cycle = -1;
  cycle_t skip_cycle = -1;
  sem_t   skip_sem;
  bit     revokes_noted;

  // Completion taken while a flush may already have revoked the thread: the log tells
  // which, through the events of this group
  int     window_group = -1;

  // A semaphore of the thread went to another thread before its drop left, which only
  // the revoke can have done
  bit     revoke_seen;

  // Records
  bit          released;
  bit          finished;
  bit          timed_out;
  bit          flushed;
  int unsigned records_seen;
  int unsigned records_expected;
  bit          flush_cmp_values;
  cycle_t      first_record_cycle = -1;
  cycle_t      last_record_cycle = -1;

  function domain_t domain();
    return desc.domain;
  endfunction

  function domain_t final_domain(pkt_fate_e fate);
    if (fate == FATE_COMPLETED && retag) return retag_domain;
    return desc.domain;
  endfunction

  function string name();
    return $sformatf("packet %0d (thread %0d seq %0d domain %0d)", id, thread, seq, desc.domain);
  endfunction

  // Cycle in which the thread end reaches the watchdog, or -1
  function cycle_t end_cycle();
    if (cmp_seen) return cmp_cycle + 3;
    return -1;
  endfunction
endclass

// Error sources in the order in which one cycle's events take the two log places. An event
// from a source with a port cause reaches the log LOG_EVENT_DELAY cycles after that cause.
localparam int LOG_SRC_NONE = -1;
localparam int LOG_SRC_PORT0 = 0;
localparam int LOG_SRC_PORT1 = 1;
localparam int LOG_SRC_TIMEOUT = 2;
localparam int LOG_SRC_SEM_REQUEST = 4;
localparam int LOG_SRC_SEM_RELEASE = 5;
localparam int LOG_SRC_APPEND = 6;
localparam int unsigned LOG_EVENT_DELAY = 2;

// Error log entry the model expects: any of the kinds in the mask, and one of the AUX values
class adc_log_entry;
  int unsigned kinds;
  thread_t     thread;
  int unsigned aux[$];
  bit          optional;
  int          group = -1;
  cycle_t      cycle;
  int          source = LOG_SRC_NONE;

  // Exact entry and event cycle, for an event with one kind, one AUX and a port cause
  function bit exact();
    return $countones(kinds) == 1 && aux.size() == 1 && !optional && source != LOG_SRC_NONE;
  endfunction

  function err_log_t word();
    err_log_t entry;
    int unsigned kind;
    kind = 0;
    while (!kinds[kind]) kind++;
    entry.kind = err_kind_e'(kind);
    entry.reserved = '0;
    entry.thread = thread;
    entry.aux = 16'(aux[0]);
    return entry;
  endfunction

  function cycle_t event_cycle();
    return cycle + LOG_EVENT_DELAY;
  endfunction

  function bit fits(err_log_t entry);
    if (!kinds[entry.kind] || entry.thread != thread) return 0;
    if (aux.size() == 0) return 1;
    foreach (aux[i]) if (aux[i] == entry.aux) return 1;
    return 0;
  endfunction

  function string name();
    string text;
    text = "";
    for (int k = 0; k < ERR_KINDS; k++) if (kinds[k]) begin
      err_kind_e kind;
      kind = err_kind_e'(k);
      text = {text, (text == "") ? "" : "/", kind.name()};
    end
    text = $sformatf("%s thread %0d aux", text, thread);
    foreach (aux[i]) text = $sformatf("%s %0d", text, aux[i]);
    return text;
  endfunction
endclass

typedef class adc_head_bound;

class adc_ref_model;
  adc_tb_cfg cfg;
  cycle_t now;

  // Release bound of finished heads, judged from the ports
  adc_head_bound bound;

  // Packets
  adc_packet by_id[int unsigned];
  adc_packet by_thread[NUM_THREADS];
  adc_packet waiting[3][$];
  adc_packet domain_open[int unsigned][$];
  adc_packet retag_open[int unsigned][$];

  // Last pass of a thread of each domain, or first record of a re-tag into it, after which
  // the ordered turn may still be moving
  cycle_t turn_moved[int unsigned];
  seq_t next_seq;
  longint next_order;
  int unsigned open_packets;
  int unsigned inflight;
  int unsigned inflight_max;
  bit keep_history;
  bit keep_class_log;
  class_e class_log[$];
  adc_packet history[$];

  // Copy run in progress on the stream
  adc_packet copy_packet;

  // Dispatch shown on the bus but not yet taken, per thread
  bit      presented[NUM_THREADS];
  domain_t presented_domain[NUM_THREADS];

  // Error log entries expected and entries read but not yet explained
  adc_log_entry log_expected[$];
  adc_log_entry log_timed[$];
  bit           keep_timed;

  // The log cycle by cycle as the testbench's reader sees it. It is exact while every
  // event has a port cause and surely happens, and is given up at the first other one.
  adc_log_entry window_events[cycle_t][$];
  bit           window_pops[cycle_t];
  bit           window_clears[cycle_t];
  adc_log_entry window_entries[$];
  bit           window_overflow;
  cycle_t       window_applied;
  bit           window_exact;
  string        window_broken;
  int unsigned  window_lost;

  err_log_t     log_unmatched[$];
  cycle_t       log_unmatched_cycle[$];
  int unsigned  log_read;
  bit           log_lossy;
  int unsigned  log_missing;

  // WDOG_LIMIT as seen by the watchdog: value from each change cycle on
  cycle_t      limit_change[$];
  int unsigned limit_value[$];

  // Thread enables as written by software
  thread_mask_t thread_enable = '1;
  cycle_t enable_change_cycle;

  // Domains where a flush may drop packets, with the cycle the model first saw each and,
  // where known, the order of the first packet that the flush finds in its domain
  bit     flush_domain[int unsigned];
  cycle_t flush_start[int unsigned];
  longint flush_from[int unsigned];

  // Packets whose flush drop is in the beat of this cycle, known before the cycle's
  // completions and semaphore messages are taken
  bit flush_beat_ids[int unsigned];

  // Outcome groups: events that are logged all together or not at all. An accepted
  // completion stands for the group left out, and frees its semaphores as auto releases.
  int          group_next;
  int unsigned group_members[int];
  int unsigned group_hits[int];
  int unsigned group_kinds[int][$];
  adc_packet   group_packet[int];
  int unsigned group_auto_release[int];

  // Counts for the register check
  int unsigned dispatch_count[3];
  int unsigned record_count[REC_STATUS_KINDS];
  int unsigned retag_count;
  int unsigned window_auto_release;
  int unsigned error_exact[ERR_KINDS];
  int unsigned error_either[$];
  int unsigned error_optional[$];
  int unsigned records_total;

  function new(adc_tb_cfg cfg);
    this.cfg = cfg;
    bound = new(this);
  endfunction

  function void reset();
    bound.reset();
    by_id.delete();
    foreach (by_thread[t]) by_thread[t] = null;
    foreach (waiting[c]) waiting[c].delete();
    domain_open.delete();
    retag_open.delete();
    turn_moved.delete();
    next_seq = '0;
    open_packets = 0;
    inflight = 0;
    inflight_max = 0;
    copy_packet = null;
    thread_enable = '1;
    flush_domain.delete();
    flush_from.delete();
    flush_start.delete();
    flush_beat_ids.delete();
    group_next = 0;
    group_members.delete();
    group_hits.delete();
    group_kinds.delete();
    group_packet.delete();
    group_auto_release.delete();
    dispatch_count = '{default: 0};
    record_count = '{default: 0};
    retag_count = 0;
    window_auto_release = 0;
    error_exact = '{default: 0};
    error_either.delete();
    error_optional.delete();
    records_total = 0;
    presented = '{default: 0};
    log_expected.delete();
    log_timed.delete();
    window_events.delete();
    window_pops.delete();
    window_clears.delete();
    window_entries.delete();
    window_overflow = 0;
    window_applied = now;
    window_exact = 1;
    window_broken = "";
    window_lost = 0;
    log_unmatched.delete();
    log_unmatched_cycle.delete();
    log_read = 0;
    log_lossy = 0;
    log_missing = 0;
    history.delete();
    limit_change.delete();
    limit_value.delete();
    limit_change.push_back(0);
    limit_value.push_back(32'h10000);
  endfunction

  function void error(string message);
    adc_tb_report::error(message);
  endfunction

  // Error event for the counters and the log. Several kinds in the mask mean that the
  // specification leaves the kind free; an optional event may not happen at all.
  function void log_event(int unsigned kinds, thread_t thread, int unsigned aux[$], bit optional = 0,
                         int source = LOG_SRC_NONE, int group = -1);
    void'(expect_event(kinds, thread, aux, optional, source, group));
  endfunction

  function adc_log_entry expect_event(int unsigned kinds, thread_t thread, int unsigned aux[$], bit optional = 0,
                                     int source = LOG_SRC_NONE, int group = -1);
    adc_log_entry entry;
    int unsigned kind;
    entry = new();
    entry.kinds = kinds;
    entry.thread = thread;
    entry.aux = aux;
    entry.optional = optional || group >= 0;
    entry.group = group;
    entry.cycle = now;
    entry.source = source;
    log_expected.push_back(entry);
    if (keep_timed) log_timed.push_back(entry);
    if (source == LOG_SRC_NONE || entry.optional) window_break($sformatf("%s has no fixed event cycle", entry.name()));
    else window_add(entry);
    if (group >= 0) begin
      group_members[group]++;
      group_kinds[group].push_back(kinds);
    end
    if (entry.optional) error_optional.push_back(kinds);
    else if ($countones(kinds) > 1) error_either.push_back(kinds);
    else begin
      kind = 0;
      while (!kinds[kind]) kind++;
      error_exact[kind]++;
    end
    adc_tb_report::trace($sformatf("error event %s", entry.name()));
    return entry;
  endfunction

  // An optional event of one kind, once the model knows whether it happened
  function void settle_event(adc_log_entry entry, bit happened);
    int unsigned kind;
    if (!entry.optional) return;
    drop_optional(entry.kinds);
    entry.optional = 0;
    if (happened) begin
      kind = 0;
      while (!entry.kinds[kind]) kind++;
      error_exact[kind]++;
      return;
    end
    foreach (log_expected[i])
      if (log_expected[i] == entry) begin
        log_expected.delete(i);
        return;
      end
    error($sformatf("error event %s from cycle %0d reached the log, but it did not happen", entry.name(), entry.cycle));
  endfunction

  function void log_exact(err_kind_e kind, thread_t thread, int unsigned aux, int source = LOG_SRC_NONE);
    int unsigned values[$];
    values.push_back(aux);
    log_event(1 << kind, thread, values, 0, source);
  endfunction

  function void window_break(string reason);
    if (!window_exact) return;
    window_exact = 0;
    window_broken = reason;
    adc_tb_report::trace($sformatf("log window no longer exact: %s", reason));
  endfunction

  // Events of one cycle in source order
  function void window_add(adc_log_entry entry);
    cycle_t at;
    int place;
    at = entry.event_cycle();
    if (at <= window_applied) begin
      window_break($sformatf("%s for cycle %0d, which is past", entry.name(), at));
      return;
    end
    if (!window_events.exists(at)) window_events[at] = {};
    place = window_events[at].size();
    while (place > 0 && window_events[at][place-1].source > entry.source) place--;
    window_events[at].insert(place, entry);
  endfunction

  // ERRLOG_POP with its access phase in `access`, acting in the next cycle
  function void window_pop(cycle_t access);
    if (access + 1 <= window_applied) window_break($sformatf("pop of cycle %0d, which is past", access + 1));
    window_pops[access + 1] = 1;
  endfunction

  function void window_clear(cycle_t access);
    if (access <= window_applied) window_break($sformatf("OVERFLOW clear of cycle %0d, which is past", access));
    window_clears[access] = 1;
  endfunction

  function void window_apply(cycle_t cycle);
    bit lost;
    if (window_pops.exists(cycle) && window_entries.size() != 0) void'(window_entries.pop_front());
    lost = 0;
    if (window_events.exists(cycle)) begin
      foreach (window_events[cycle][i])
        if (i < 2 && window_entries.size() < ERRLOG_DEPTH) begin
          window_entries.push_back(window_events[cycle][i]);
        end else begin
          lost = 1;
          window_lost++;
        end
      window_events.delete(cycle);
    end
    if (window_clears.exists(cycle)) begin
      if (lost) window_break("OVERFLOW cleared in the cycle of a lost event");
      window_overflow = 0;
    end
    if (lost) window_overflow = 1;
    window_pops.delete(cycle);
    window_clears.delete(cycle);
    window_applied = cycle;
  endfunction

  // The log as a read with its access phase in `access` returns it: the state of the setup
  // phase, with a pop that acts in that cycle already applied
  function void window_view(cycle_t access, output int unsigned count, output bit overflow, output adc_log_entry head);
    while (window_applied < access - 2) window_apply(window_applied + 1);
    count = window_entries.size();
    head = (count != 0) ? window_entries[0] : null;
    if (window_pops.exists(access - 1) && count != 0) begin
      count--;
      head = (count != 0) ? window_entries[1] : null;
    end
    overflow = window_overflow;
  endfunction

  // Domains the tracker can hold for a thread in its table: the last packet's domain, its
  // re-tag target, and the domain of a new dispatch being linked
  function void table_domains(thread_t thread, ref int unsigned domains[$]);
    adc_packet packet;
    packet = by_thread[thread];
    domains.delete();
    if (packet != null) begin
      domains.push_back(packet.domain());
      if (packet.cmp_seen && packet.retag) domains.push_back(packet.retag_domain);
    end else begin
      domains.push_back(0);
    end
    if (presented[thread]) domains.push_back(presented_domain[thread]);

    // A thread returns to the pool before its record leaves, and can then be linked to a
    // descriptor some cycles before the dispatch is shown on the bus
    if (packet == null || packet.state == PKT_DONE || (packet.state == PKT_TIMEOUT && packet.late_seen))
      foreach (waiting[c, i]) domains.push_back(waiting[c][i].domain());
  endfunction

  function void log_completion(int unsigned kinds, thread_t thread, int port);
    int unsigned domains[$];
    table_domains(thread, domains);
    log_event(kinds, thread, domains, 0, port);
  endfunction

  function void note_presented(dispatch_t dispatch);
    presented[dispatch.thread] = 1;
    presented_domain[dispatch.thread] = dispatch.desc.domain;
  endfunction

  // Entry read from ERRLOG_DATA
  function void on_log_entry(err_log_t entry, cycle_t cycle);
    log_read++;
    adc_tb_report::trace($sformatf("log entry kind %s thread %0d aux %0d", entry.kind.name(), entry.thread, entry.aux));
    if (!match_log(entry)) begin
      log_unmatched.push_back(entry);
      log_unmatched_cycle.push_back(cycle);
    end
  endfunction

  // The oldest event with a single kind and value is taken first, so that a loose event
  // cannot take the entry of an exact one
  function bit match_log(err_log_t entry);
    for (int pass = 0; pass < 2; pass++)
      foreach (log_expected[i])
        if (log_expected[i].fits(entry) &&
            (pass == 1 || ($countones(log_expected[i].kinds) == 1 && log_expected[i].aux.size() == 1 && !log_expected[i].optional))) begin
          if (log_expected[i].group >= 0) group_hits[log_expected[i].group]++;
          log_expected.delete(i);
          return 1;
        end
    return 0;
  endfunction

  // An entry may be read before the model sees its cause (a grant held by backpressure)
  function void retry_log(cycle_t cycle, bit final_check);
    for (int i = log_unmatched.size() - 1; i >= 0; i--) begin
      if (match_log(log_unmatched[i])) begin
        log_unmatched.delete(i);
        log_unmatched_cycle.delete(i);
      end else if (final_check || cycle - log_unmatched_cycle[i] > 2000) begin
        error($sformatf("error log entry kind %s thread %0d aux %0d, which the model does not expect",
                        log_unmatched[i].kind.name(), log_unmatched[i].thread, log_unmatched[i].aux));
        log_unmatched.delete(i);
        log_unmatched_cycle.delete(i);
      end
    end
  endfunction

  function int new_group(adc_packet packet);
    int group;
    group = group_next++;
    group_members[group] = 0;
    group_hits[group] = 0;
    group_packet[group] = packet;
    group_auto_release[group] = 0;
    return group;
  endfunction

  function void drop_optional(int unsigned kinds);
    foreach (error_optional[i]) if (error_optional[i] == kinds) begin
      error_optional.delete(i);
      return;
    end
  endfunction

  // Once the log is read, each group was logged whole or not at all, and its events
  // become exact counts either way
  function void settle_groups();
    foreach (group_members[group]) begin
      adc_packet packet;
      bit taken;
      packet = group_packet[group];
      if (group_hits[group] != 0 && group_hits[group] != group_members[group]) begin
        error($sformatf("%0d of the %0d events of one outcome reached the log (%s)", group_hits[group], group_members[group],
                        (packet != null) ? packet.name() : "release of a revoked thread"));
        continue;
      end
      taken = (group_members[group] != 0 && group_hits[group] == group_members[group]);
      for (int i = 0; i < group_kinds[group].size(); i++) begin
        int unsigned kind;
        drop_optional(group_kinds[group][i]);
        kind = 0;
        while (!group_kinds[group][i][kind]) kind++;
        if (taken) error_exact[kind]++;
      end
      if (packet != null && !taken) window_auto_release += group_auto_release[group];
      if (packet != null && taken && !packet.flushed)
        error($sformatf("%s was logged late, but it left with its own records rather than a flush drop", packet.name()));
      if (packet != null && taken && packet.flush_cmp_values)
        error($sformatf("%s was logged late, but its flush drop carries the completion's handle and length", packet.name()));
    end
    group_members.delete();
  endfunction

  // After the drain every expected entry has been read, and with the window exact the
  // events that were never read are exactly those it dropped
  function void check_log_drained();
    int unsigned shown;
    retry_log(now, 1);
    if (!log_lossy) settle_groups();
    shown = 0;
    foreach (log_expected[i])
      if (log_lossy && !log_expected[i].optional) begin
        log_missing++;
      end else if (!log_expected[i].optional) begin
        if (shown < 8) error($sformatf("error event %s from cycle %0d never reached the log", log_expected[i].name(), log_expected[i].cycle));
        shown++;
      end
    if (window_exact) begin
      while (window_events.size() != 0) window_apply(window_applied + 1);
      if (log_missing != window_lost)
        error($sformatf("%0d error events were never read, and the log dropped %0d of them", log_missing, window_lost));
    end
  endfunction

  // Descriptor accepted on a stream
  function adc_packet on_desc(class_e cls, desc_t desc, cycle_t cycle);
    adc_packet packet;
    int unsigned id;
    id = packet_id(desc.handle);
    if ((desc.handle & HANDLE_REWRITE) != 0) error($sformatf("source sent handle %h with the rewrite bit", desc.handle));
    if (by_id.exists(id)) error($sformatf("source reused packet id %0d", id));
    packet = new();
    packet.id = id;
    packet.cls = cls;
    packet.desc = desc;
    packet.accept_cycle = cycle;
    by_id[id] = packet;
    waiting[cls].push_back(packet);
    open_packets++;
    if (keep_history) history.push_back(packet);
    return packet;
  endfunction

  function bit thread_reusable(thread_t thread);
    adc_packet old;
    old = by_thread[thread];
    if (old == null) return 1;
    case (old.state)
      PKT_RUNNING: return 0;
      PKT_TIMEOUT: return old.late_seen;
      default: return 1;
    endcase
  endfunction

  // Dispatch handshake
  function adc_packet on_dispatch(dispatch_t dispatch, cycle_t cycle);
    adc_packet packet;
    adc_packet head;
    int unsigned id;
    int unsigned cls;
    cls = int'(dispatch.cls);
    id = packet_id(dispatch.desc.handle);
    if (cls > 2) begin
      error($sformatf("dispatch with class %0d", cls));
      return null;
    end
    if (!by_id.exists(id)) begin
      error($sformatf("dispatch of descriptor %h that was never accepted", dispatch.desc));
      return null;
    end
    packet = by_id[id];
    if (packet.dispatched) begin
      error($sformatf("%s dispatched twice", packet.name()));
      return null;
    end
    if (waiting[cls].size() == 0) begin
      error($sformatf("dispatch of packet %0d with no descriptor of class %0d waiting", id, cls));
    end else begin
      head = waiting[cls][0];
      if (head != packet) begin
        error($sformatf("class %0d dispatched packet %0d ahead of packet %0d", cls, id, head.id));
        for (int i = 0; i < waiting[cls].size(); i++) if (waiting[cls][i] == packet) begin
          waiting[cls].delete(i);
          break;
        end
      end else begin
        void'(waiting[cls].pop_front());
      end
    end
    if (packet.desc != dispatch.desc) error($sformatf("dispatch of packet %0d changed the descriptor: %h, sent %h", id, dispatch.desc, packet.desc));
    if (packet.cls != dispatch.cls) error($sformatf("packet %0d sent as class %0d, dispatched as %0d", id, packet.cls, dispatch.cls));
    if (dispatch.seq != next_seq) error($sformatf("dispatch sequence %0d, expected %0d", dispatch.seq, next_seq));
    next_seq = dispatch.seq + 1;
    if (!thread_reusable(dispatch.thread)) error($sformatf("thread %0d dispatched while it still holds %s", dispatch.thread, by_thread[dispatch.thread].name()));
    if (!thread_enable[dispatch.thread] && cycle > enable_change_cycle + 8) error($sformatf("disabled thread %0d dispatched", dispatch.thread));

    packet.dispatched = 1;
    packet.seq = dispatch.seq;
    packet.thread = dispatch.thread;
    packet.dispatch_cycle = cycle;
    packet.order = next_order++;
    packet.state = PKT_RUNNING;
    by_thread[dispatch.thread] = packet;
    presented[dispatch.thread] = 0;
    domain_open[packet.domain()].push_back(packet);
    dispatch_count[cls]++;
    if (keep_class_log) class_log.push_back(dispatch.cls);
    adc_tb_report::trace($sformatf("dispatch %s", packet.name()));
    inflight++;
    if (inflight > inflight_max) inflight_max = inflight;
    bound.on_dispatch(packet);
    return packet;
  endfunction

  // Outcome decode of an accepted completion
  function void decode(adc_packet packet, completion_t cmp);
    bit bad;
    bad = 0;
    case (cmp.op)
      OP_ENQUEUE: bad = (cmp.queues[0] >= cfg.num_queues());
      OP_DROP: bad = 0;
      OP_COPIES: begin
        if (cfg.build == BUILD_INGRESS || cmp.copies == 0 || cmp.copies > MAX_COPIES) bad = 1;
        else for (int i = 0; i < int'(cmp.copies); i++) if (cmp.queues[i] >= cfg.num_queues()) bad = 1;
      end
      default: bad = 1;
    endcase
    packet.cmp = cmp;
    packet.retag = cmp.retag;
    packet.retag_domain = cmp.retag_domain;
    if (bad) begin
      packet.cmp_status = REC_DROP_MALFORMED;
      packet.copies = 1;
    end else if (cmp.op == OP_DROP) begin
      packet.cmp_status = REC_DROP;
      packet.copies = 1;
    end else begin
      packet.cmp_status = REC_ENQUEUE;
      packet.copies = (cmp.op == OP_COPIES) ? int'(cmp.copies) : 1;
    end
  endfunction

  function void open_retag(adc_packet packet);
    if (packet.retag) retag_open[packet.retag_domain].push_back(packet);
  endfunction

  function void close_retag(adc_packet packet);
    if (!retag_open.exists(packet.retag_domain)) return;
    if (packet.retag) turn_moved[packet.retag_domain] = now;
    for (int i = 0; i < retag_open[packet.retag_domain].size(); i++) if (retag_open[packet.retag_domain][i] == packet) begin
      retag_open[packet.retag_domain].delete(i);
      break;
    end
  endfunction

  function void mark_passed(adc_packet packet, cycle_t cycle);
    if (packet.pass_cycle < 0 || cycle < packet.pass_cycle) packet.pass_cycle = cycle;
    if (!turn_moved.exists(packet.domain()) || turn_moved[packet.domain()] < cycle) turn_moved[packet.domain()] = cycle;
  endfunction

  // Completion handshake on port 0 or 1; returns the packet if it was accepted
  function adc_packet on_completion(int port, completion_t cmp, cycle_t cycle);
    adc_packet packet;
    packet = by_thread[cmp.thread];
    adc_tb_report::trace($sformatf("completion port %0d thread %0d seq %0d op %s retag %0d/%0d", port, cmp.thread, cmp.seq, cmp.op.name(), cmp.retag, cmp.retag_domain));
    if (int'(cmp.thread[THREAD_W-1]) != port) begin
      log_completion(1 << ERR_WRONG_PORT, cmp.thread, port);
      return null;
    end
    if (packet == null || packet.seq[STAMP_W-1:0] != cmp.seq[STAMP_W-1:0]) begin
      log_completion(1 << ERR_UNKNOWN, cmp.thread, port);
      return null;
    end
    if (packet.handshake_cycle < 0) packet.handshake_cycle = cycle;
    case (packet.state)
      PKT_RUNNING: begin
        // From the beat of its flush drop on the thread is surely revoked, and before it
        // the completion is accepted or late as the revoke falls
        if (flush_beat_ids.exists(packet.id) || packet.revoke_seen) begin
          packet.state = PKT_TIMEOUT;
          packet.late_seen = 1;
          packet.late_cycle = cycle;
          log_completion(1 << ERR_LATE, cmp.thread, port);
          return null;
        end
        if (in_flush_window(packet)) begin
          int unsigned domains[$];
          table_domains(cmp.thread, domains);
          packet.window_group = new_group(packet);
          log_event(1 << ERR_LATE, cmp.thread, domains, 1, port, packet.window_group);
        end
        packet.cmp_seen = 1;
        packet.cmp_cycle = cycle;
        decode(packet, cmp);
        mark_passed(packet, cycle);
        packet.state = PKT_DONE;
        if (packet.cmp_status == REC_DROP_MALFORMED) begin
          log_exact(ERR_MALFORMED, cmp.thread, packet.domain(), port);
          packet.retag = 0;
        end else begin
          if (packet.retag) retag_count++;
          open_retag(packet);
        end
        bound.on_completion(packet, cycle);
        return packet;
      end

      // The thread returns to the pool when its release is handed to the enqueue arbiter,
      // which the ports do not show; once its first record is out it is surely free.
      PKT_DONE: begin
        if (packet.released) log_completion(1 << ERR_UNKNOWN, cmp.thread, port);
        else log_completion((1 << ERR_DUPLICATE) | (1 << ERR_UNKNOWN), cmp.thread, port);
      end
      PKT_TIMEOUT: begin
        if (!packet.late_seen) begin
          packet.late_seen = 1;
          packet.late_cycle = cycle;
          log_completion(1 << ERR_LATE, cmp.thread, port);
        end else if (packet.released && cycle > packet.late_cycle) begin
          log_completion(1 << ERR_UNKNOWN, cmp.thread, port);
        end else begin
          log_completion((1 << ERR_LATE) | (1 << ERR_UNKNOWN), cmp.thread, port);
        end
      end
      default: error($sformatf("completion for %s in state %s", packet.name(), packet.state.name()));
    endcase
    return null;
  endfunction

  // A running packet of a domain whose flush has started and whose drop has not left yet.
  // The revoke falls in this window, at least one cycle before the drop's beat.
  function bit in_flush_window(adc_packet packet);
    domain_t domain;
    domain = packet.domain();
    if (!flush_domain.exists(domain) || packet.flushed || packet.state != PKT_RUNNING) return 0;
    return !flush_start.exists(domain) || packet.dispatch_cycle <= flush_start[domain];
  endfunction

  // First record of each flush drop in the beat of this cycle
  function void peek_beat(logic [AXIS_W-1:0] data, logic [AXIS_KEEP_W-1:0] keep);
    record_t records[2];
    flush_beat_ids.delete();
    records[0] = data[RECORD_W-1:0];
    records[1] = data[AXIS_W-1:RECORD_W];
    for (int i = 0; i < 2; i++)
      if ((i == 0 || keep == 16'hFFFF) && records[i].status == REC_DROP_FLUSH) flush_beat_ids[packet_id(records[i].handle)] = 1;
  endfunction

  // Software release through QUAR_RELEASE, acting from the cycle after the write
  function void on_quar_release(thread_t thread, cycle_t cycle);
    adc_packet packet;
    packet = by_thread[thread];
    if (packet != null && packet.state == PKT_TIMEOUT && !packet.late_seen) begin
      packet.late_seen = 1;
      packet.late_cycle = cycle + 1;
    end
  endfunction

  function void expire(adc_packet packet, cycle_t cycle);
    packet.state = PKT_TIMEOUT;
    packet.timed_out = 1;
    packet.expiry_cycle = cycle;
    mark_passed(packet, cycle);
    log_exact(ERR_TIMEOUT, packet.thread, packet.domain(), LOG_SRC_TIMEOUT);
    bound.on_expiry(packet, cycle);
  endfunction

  function int unsigned limit_at(cycle_t cycle);
    for (int i = limit_change.size() - 1; i >= 0; i--) if (limit_change[i] <= cycle) return limit_value[i];
    return limit_value[0];
  endfunction

  // Register write in cycle `cycle`; the watchdog sees the new value from the next cycle
  function void set_limit(int unsigned limit, cycle_t cycle);
    limit_change.push_back(cycle + 1);
    limit_value.push_back(limit);
    adc_tb_report::trace($sformatf("watchdog limit %0d from cycle %0d", limit, cycle + 1));
  endfunction

  // The watchdog rule of the specification. A thread is armed from its dispatch until its
  // thread end (three cycles after the completion handshake) or its expiry slot. In every
  // cycle the lowest-numbered due thread takes the slot. It expires unless its end comes
  // in that cycle, and the tracker drops the expiry when the completion came first.
  function void tick(cycle_t cycle);
    int unsigned limit;
    now = cycle;
    retry_log(cycle, 0);
    foreach (flush_domain[domain]) if (!flush_start.exists(domain)) flush_start[domain] = cycle;
    limit = limit_at(cycle - 3);
    foreach (by_thread[t]) begin
      adc_packet packet;
      packet = by_thread[t];
      if (packet == null || packet.due || packet.due_taken || packet.state == PKT_QUEUED) continue;
      if (packet.end_cycle() >= 0 && packet.end_cycle() < cycle) continue;
      if (limit != 0 && cycle >= packet.dispatch_cycle + 3 && cycle - packet.dispatch_cycle >= cycle_t'(limit)) begin
        packet.due = 1;
        packet.due_cycle = cycle;
      end
    end
    foreach (by_thread[t]) begin
      adc_packet packet;
      packet = by_thread[t];
      if (packet == null || !packet.due || packet.due_taken) continue;
      if (packet.end_cycle() >= 0 && packet.end_cycle() < cycle) continue;
      packet.due_taken = 1;
      if (packet.end_cycle() != cycle && packet.state == PKT_RUNNING) expire(packet, cycle);
      return;
    end
  endfunction

  // Ordering rule between a released packet and an older one still open
  function bit must_follow(adc_packet younger, pkt_fate_e younger_fate, adc_packet older, pkt_fate_e older_fate);
    domain_t dispatch_domain;
    domain_t final_domain;
    cycle_t younger_event;
    dispatch_domain = younger.domain();
    final_domain = younger.final_domain(younger_fate);
    if (older_fate == FATE_COMPLETED && older.retag) begin
      if (final_domain != older.retag_domain) return 0;
      if (older.domain() == dispatch_domain) return 1;
      younger_event = (younger_fate == FATE_COMPLETED) ? younger.cmp_cycle : younger.expiry_cycle;
      return older.cmp_cycle < younger_event;
    end
    return older.domain() == dispatch_domain || older.domain() == final_domain;
  endfunction

  function void check_pair(adc_packet younger, pkt_fate_e younger_fate, adc_packet older);
    if (flush_domain.exists(older.domain()) || flush_domain.exists(younger.domain())) return;
    case (older.state)
      PKT_RUNNING: begin
        if (must_follow(younger, younger_fate, older, FATE_RUNNING))
          error($sformatf("%s released while older %s is still running", younger.name(), older.name()));
      end
      PKT_DONE, PKT_TIMEOUT: begin
        if (must_follow(younger, younger_fate, older, older.state == PKT_DONE ? FATE_COMPLETED : FATE_TIMEOUT))
          error($sformatf("%s released ahead of older %s", younger.name(), older.name()));
      end
      default: ;
    endcase
  endfunction

  function void check_order(adc_packet packet, pkt_fate_e fate);
    domain_t dispatch_domain;
    domain_t final_domain;
    dispatch_domain = packet.domain();
    final_domain = packet.final_domain(fate);
    if (domain_open.exists(dispatch_domain))
      for (int i = 0; i < domain_open[dispatch_domain].size(); i++) begin
        adc_packet older;
        older = domain_open[dispatch_domain][i];
        if (older.order >= packet.order) break;
        check_pair(packet, fate, older);
      end
    if (final_domain != dispatch_domain && domain_open.exists(final_domain))
      for (int i = 0; i < domain_open[final_domain].size(); i++) begin
        adc_packet older;
        older = domain_open[final_domain][i];
        if (older.order >= packet.order) break;
        check_pair(packet, fate, older);
      end
    if (retag_open.exists(final_domain))
      for (int i = 0; i < retag_open[final_domain].size(); i++) begin
        adc_packet older;
        older = retag_open[final_domain][i];
        if (older != packet && older.order < packet.order && older.domain() != dispatch_domain && older.domain() != final_domain)
          check_pair(packet, fate, older);
      end
  endfunction

  function void close_domain(adc_packet packet);
    domain_t domain;
    domain = packet.domain();
    for (int i = 0; i < domain_open[domain].size(); i++) if (domain_open[domain][i] == packet) begin
      domain_open[domain].delete(i);
      break;
    end
    if (domain_open[domain].size() == 0) domain_open.delete(domain);
    close_retag(packet);
  endfunction

  // First record of a packet settles its fate
  function pkt_fate_e settle(adc_packet packet, record_t record);
    bit flush_ok;
    flush_ok = flush_domain.exists(packet.domain()) || (packet.retag && flush_domain.exists(packet.retag_domain));
    if (flush_from.exists(packet.domain()) && packet.order < flush_from[packet.domain()] && !packet.retag) flush_ok = 0;
    if (record.status == REC_DROP_FLUSH && flush_ok) begin
      packet.flushed = 1;
      if (packet.state == PKT_RUNNING) packet.state = PKT_TIMEOUT;
      return (packet.state == PKT_DONE) ? FATE_COMPLETED : FATE_TIMEOUT;
    end
    case (packet.state)
      PKT_RUNNING: begin
        error($sformatf("record %s for %s, which has neither completed nor expired", record.status.name(), packet.name()));
        return FATE_RUNNING;
      end
      PKT_TIMEOUT: return FATE_TIMEOUT;
      default: return FATE_COMPLETED;
    endcase
  endfunction

  function void check_record(adc_packet packet, pkt_fate_e fate, record_t record);
    int unsigned index;
    handle_t handle;
    length_t length;
    queue_t expected_queue;
    rec_status_e status;
    bit last;
    bit either_handle;
    index = packet.records_seen;
    either_handle = 0;
    if (packet.flushed) begin
      status = REC_DROP_FLUSH;
      either_handle = packet.cmp_seen;
      handle = packet.desc.handle;
      length = packet.desc.length;
      expected_queue = '0;
      last = 1;
    end else if (fate == FATE_TIMEOUT) begin
      status = packet.context_bad ? REC_DROP_FLUSH : REC_DROP_TIMEOUT;
      handle = packet.desc.handle;
      length = packet.desc.length;
      expected_queue = '0;
      last = 1;
    end else begin
      status = packet.cmp_status;
      handle = packet.cmp.handle;
      length = packet.cmp.length;
      either_handle = 0;
      expected_queue = (status == REC_ENQUEUE) ? packet.cmp.queues[index] : '0;
      last = (index == packet.copies - 1);
    end
    if (record.status != status) error($sformatf("%s record %0d status %s, expected %s", packet.name(), index, record.status.name(), status.name()));
    if (packet.flushed && packet.cmp_seen)
      packet.flush_cmp_values = (record.handle != packet.desc.handle || record.length != packet.desc.length) &&
                                record.handle == packet.cmp.handle && record.length == packet.cmp.length;
    if (either_handle) begin
      if (!((record.handle == packet.desc.handle && record.length == packet.desc.length) ||
            (packet.cmp_seen && record.handle == packet.cmp.handle && record.length == packet.cmp.length)))
        error($sformatf("%s record handle %h length %0d matches neither the descriptor nor the completion", packet.name(), record.handle, record.length));
    end else begin
      if (record.handle != handle) error($sformatf("%s record handle %h, expected %h", packet.name(), record.handle, handle));
      if (record.length != length) error($sformatf("%s record length %0d, expected %0d", packet.name(), record.length, length));
    end
    if (record.queue != expected_queue) error($sformatf("%s record %0d queue %0d, expected %0d", packet.name(), index, record.queue, expected_queue));
    if (record.cls != packet.cls) error($sformatf("%s record class %0d, expected %0d", packet.name(), record.cls, packet.cls));
    if (int'(record.copy) != index) error($sformatf("%s record copy %0d, expected %0d", packet.name(), record.copy, index));
    if (record.last != last) error($sformatf("%s record %0d last %0d, expected %0d", packet.name(), index, record.last, last));
    if (record.reserved != 1'b0) error($sformatf("%s record reserved bit set", packet.name()));
  endfunction

  // Record taken by the queue manager
  function void on_record(record_t record, cycle_t cycle);
    adc_packet packet;
    int unsigned id;
    pkt_fate_e fate;
    now = cycle;
    records_total++;
    adc_tb_report::trace($sformatf("record handle %h status %s queue %0d copy %0d last %0d", record.handle, record.status.name(), record.queue, record.copy, record.last));
    if (int'(record.status) < REC_STATUS_KINDS) record_count[record.status]++;
    else error($sformatf("record with status %0d", record.status));
    id = packet_id(record.handle);
    if (copy_packet != null && copy_packet.id != id) begin
      error($sformatf("record of packet %0d inside the copies of %s", id, copy_packet.name()));
      copy_packet = null;
    end
    if (!by_id.exists(id) || !by_id[id].dispatched) begin
      error($sformatf("record %h for no open packet (handle %h)", record, record.handle));
      return;
    end
    packet = by_id[id];
    if (packet.records_seen == 0) begin
      fate = settle(packet, record);
      packet.records_expected = (fate == FATE_COMPLETED && !packet.flushed) ? packet.copies : 1;
      packet.first_record_cycle = cycle;
      check_order(packet, fate);
      packet.released = 1;
      close_domain(packet);
      bound.on_first_record(packet, cycle);
    end else begin
      fate = (packet.state == PKT_DONE) ? FATE_COMPLETED : FATE_TIMEOUT;
    end
    check_record(packet, fate, record);
    packet.records_seen++;
    packet.last_record_cycle = cycle;
    if (packet.records_seen >= packet.records_expected) begin
      packet.finished = 1;
      copy_packet = null;
      open_packets--;
      inflight--;
      by_id.delete(id);
    end else begin
      copy_packet = packet;
    end
  endfunction

  // Everything dispatched has left, and nothing is left half done
  function void check_drained();
    int unsigned shown;
    shown = 0;
    foreach (by_id[id]) begin
      adc_packet packet;
      packet = by_id[id];
      if (shown < 8) begin
        if (!packet.dispatched) error($sformatf("packet %0d accepted but never dispatched", id));
        else error($sformatf("%s lost: %0d of its records seen, state %s", packet.name(), packet.records_seen, packet.state.name()));
      end
      shown++;
    end
    if (copy_packet != null) error($sformatf("copies of %s cut short", copy_packet.name()));
  endfunction

  // Error counters against the events the model saw
  function void check_error_counts(int unsigned counts[ERR_KINDS], int unsigned checked_kinds);
    int unsigned either_of[ERR_KINDS];
    int unsigned total_counted;
    int unsigned total_expected;
    either_of = '{default: 0};
    total_counted = 0;
    total_expected = 0;
    foreach (error_either[i]) begin
      if ((error_either[i] & checked_kinds) == 0) continue;
      total_expected++;
      for (int k = 0; k < ERR_KINDS; k++) if (error_either[i][k]) either_of[k]++;
    end
    foreach (error_optional[i])
      for (int k = 0; k < ERR_KINDS; k++) if (error_optional[i][k]) either_of[k]++;
    for (int k = 0; k < ERR_KINDS; k++) begin
      if (!checked_kinds[k]) continue;
      total_counted += counts[k];
      total_expected += error_exact[k];
      if (counts[k] < error_exact[k] || counts[k] > error_exact[k] + either_of[k])
        error($sformatf("error counter %0d is %0d, expected %0d to %0d", k, counts[k], error_exact[k], error_exact[k] + either_of[k]));
    end
    if (total_counted < total_expected || total_counted > total_expected + error_optional.size())
      error($sformatf("error counters add up to %0d, expected %0d to %0d", total_counted, total_expected,
                      total_expected + error_optional.size()));
  endfunction
endclass

// Register block as software sees it, cycle by cycle. An action in cycle x is visible from
// cycle x + 1. A write acts in its access phase, except ERRLOG_POP, which acts in the
// cycle after it and frees its place for the entries logged in that cycle. An error event
// of cycle E is logged in E and sets its status bit and moves its counter in E + 1, and a
// counted handshake of cycle H moves its counter in H + 1. OVERFLOW rises in E and sets
// IRQ_STATUS bit 16 in E + 2. A read returns what is visible in its setup phase.
class adc_reg_model;
  localparam int unsigned POP_DELAY = 1;
  localparam logic [APB_DATA_W-1:0] IRQ_MASK = 32'h1_FFFF;

  typedef struct {
    logic [APB_DATA_W-1:0]   data;
    logic [APB_DATA_W/8-1:0] strb;
  } counter_write_t;

  typedef struct {
    err_log_t              entries[$];
    bit                    overflow;
    logic [APB_DATA_W-1:0] irq_status;
    logic [APB_DATA_W-1:0] irq_enable;
    logic [APB_DATA_W-1:0] counters[int unsigned];
  } reg_state_t;

  adc_tb_cfg cfg;

  // Configuration registers in program order
  logic [APB_DATA_W-1:0] stored[int unsigned];

  // State visible from cycle applied + 1, and the one before it
  cycle_t     applied;
  reg_state_t state;
  reg_state_t previous;

  // Actions by the cycle in which they act
  err_log_t              events[cycle_t][$];
  int                    event_sources[cycle_t][$];
  bit                    pops[cycle_t];
  logic [APB_DATA_W-1:0] irq_sets[cycle_t];
  logic [APB_DATA_W-1:0] irq_clears[cycle_t];
  bit                    overflow_clears[cycle_t];
  logic [APB_DATA_W-1:0] enable_writes[cycle_t];
  logic [APB_DATA_W-1:0] enable_written;
  int unsigned           increments[int unsigned][cycle_t];
  counter_write_t        counter_writes[int unsigned][cycle_t];

  int unsigned lost_events;
  int unsigned kept_events;
  int unsigned popped_entries;

  // Cycles in which events met a full or nearly full log
  int unsigned meet_mixed_full;
  int unsigned meet_last_place;
  int unsigned meet_pop_full;

  function new(adc_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void error(string message);
    adc_tb_report::error(message);
  endfunction

  function bit is_counter(int unsigned addr);
    return (addr >= REG_CNT_DISPATCH && addr < REG_CNT_DISPATCH + 12) || (addr >= REG_CNT_REC && addr < REG_CNT_REC + 20) ||
           (addr >= REG_CNT_RETAG && addr < REG_CNT_RETAG + 12) || (addr >= REG_CNT_ERR && addr < REG_CNT_ERR + 4 * ERR_KINDS);
  endfunction

  function bit mapped(int unsigned addr);
    if (addr[1:0] != 0 || addr >= (1 << APB_ADDR_W)) return 0;
    if (addr <= REG_ERRLOG_STATUS) return 1;
    if (addr >= REG_THREAD_EN && addr < REG_QUAR_STATUS + 32) return 1;
    return is_counter(addr);
  endfunction

  // Bits of a THREAD_EN word that hold threads of this build
  function logic [APB_DATA_W-1:0] thread_bits(int unsigned word);
    logic [APB_DATA_W-1:0] bits;
    for (int i = 0; i < APB_DATA_W; i++) bits[i] = (word * 32 + i < NUM_THREADS);
    return bits;
  endfunction

  // Writable bits of the RW configuration registers
  function logic [APB_DATA_W-1:0] rw_mask(int unsigned addr);
    case (addr)
      REG_CTRL: return 32'h1;
      REG_STARVE_LIMIT: return 32'hFF;
      REG_WDOG_LIMIT: return 32'hF_FFFF;
      default: if (addr >= REG_THREAD_EN && addr < REG_THREAD_EN + 32) return thread_bits((addr - REG_THREAD_EN) / 4);
    endcase
    return '0;
  endfunction

  function logic [APB_DATA_W-1:0] build_word();
    return {16'(cfg.num_queues()), 8'(cfg.max_copies()), 7'b0, cfg.build == BUILD_EGRESS};
  endfunction

  // Reset values, the domain table initialized and no traffic since
  function void start(cycle_t cycle);
    stored.delete();
    stored[REG_CTRL] = 32'h1;
    stored[REG_STARVE_LIMIT] = 32'h8;
    stored[REG_WDOG_LIMIT] = 32'h1_0000;
    for (int w = 0; w < 8; w++) stored[REG_THREAD_EN + 4 * w] = thread_bits(w);
    applied = cycle;
    state.entries.delete();
    state.overflow = 0;
    state.irq_status = '0;
    state.irq_enable = '0;
    state.counters.delete();
    for (int addr = REG_CNT_DISPATCH; addr < REG_CNT_ERR + 4 * ERR_KINDS; addr += 4) if (is_counter(addr)) state.counters[addr] = '0;
    previous = state;
    enable_written = '0;
    events.delete();
    event_sources.delete();
    pops.delete();
    irq_sets.delete();
    irq_clears.delete();
    overflow_clears.delete();
    enable_writes.delete();
    increments.delete();
    counter_writes.delete();
    lost_events = 0;
    kept_events = 0;
    popped_entries = 0;
    meet_mixed_full = 0;
    meet_last_place = 0;
    meet_pop_full = 0;
  endfunction

  function void check_future(cycle_t cycle, string what);
    if (cycle <= applied) error($sformatf("register model: %s for cycle %0d, which was already applied", what, cycle));
  endfunction

  // Error event of cycle `cycle`. Events of one cycle are kept in source order, and an
  // event without a source goes behind those already given.
  function void add_event(cycle_t cycle, err_log_t entry, int source = LOG_SRC_APPEND);
    int at;
    check_future(cycle, "error event");
    if (!events.exists(cycle)) begin
      events[cycle] = {};
      event_sources[cycle] = {};
    end
    at = events[cycle].size();
    while (at > 0 && event_sources[cycle][at-1] > source) at--;
    events[cycle].insert(at, entry);
    event_sources[cycle].insert(at, source);
  endfunction

  function void add_increment(int unsigned addr, cycle_t cycle);
    if (!increments.exists(addr) || !increments[addr].exists(cycle)) increments[addr][cycle] = 0;
    increments[addr][cycle]++;
  endfunction

  // Handshake of cycle `cycle` counted by `addr`
  function void add_count(int unsigned addr, cycle_t cycle);
    check_future(cycle, "counted handshake");
    add_increment(addr, cycle + 1);
  endfunction

  function void apply(cycle_t cycle);
    logic [APB_DATA_W-1:0] set;
    bit lost;
    previous = state;

    // The pop goes first and frees its place for the entries of its cycle
    if (pops.exists(cycle) && state.entries.size() != 0) begin
      void'(state.entries.pop_front());
      popped_entries++;
      if (events.exists(cycle) && state.entries.size() == ERRLOG_DEPTH - 1) meet_pop_full++;
    end

    set = '0;
    lost = 0;
    if (events.exists(cycle)) begin
      int unsigned room;
      bit tracker;
      bit sem_unit;
      room = ERRLOG_DEPTH - state.entries.size();
      tracker = 0;
      sem_unit = 0;
      foreach (event_sources[cycle][i]) begin
        if (event_sources[cycle][i] < LOG_SRC_SEM_REQUEST) tracker = 1;
        else if (event_sources[cycle][i] < LOG_SRC_APPEND) sem_unit = 1;
      end
      if (tracker && sem_unit && events[cycle].size() > room) meet_mixed_full++;
      if (room == 1 && events[cycle].size() >= 2) meet_last_place++;
      for (int i = 0; i < events[cycle].size(); i++) begin
        set[events[cycle][i].kind] = 1'b1;
        add_increment(REG_CNT_ERR + 4 * int'(events[cycle][i].kind), cycle + 1);
        if (i < 2 && state.entries.size() < ERRLOG_DEPTH) begin
          state.entries.push_back(events[cycle][i]);
          kept_events++;
        end else begin
          lost = 1;
          lost_events++;
        end
      end
    end
    if (overflow_clears.exists(cycle)) begin
      if (lost) error("register model: OVERFLOW cleared in the cycle of a lost event, an order the documents leave open");
      state.overflow = 0;
    end
    if (set != 0) irq_sets[cycle + 1] = (irq_sets.exists(cycle + 1) ? irq_sets[cycle + 1] : '0) | set;

    // Bit 16 takes OVERFLOW going to 1, visible from the next cycle, as its event
    if (lost && !state.overflow) begin
      state.overflow = 1;
      irq_sets[cycle + 2] = (irq_sets.exists(cycle + 2) ? irq_sets[cycle + 2] : '0) | (32'h1 << 16);
    end

    // A set in the cycle of a clearing write wins
    if (irq_clears.exists(cycle)) state.irq_status &= ~irq_clears[cycle];
    if (irq_sets.exists(cycle)) state.irq_status |= irq_sets[cycle];
    if (enable_writes.exists(cycle)) state.irq_enable = enable_writes[cycle];

    // A write to a counter wins over the increment of its cycle
    foreach (state.counters[addr]) begin
      if (counter_writes.exists(addr) && counter_writes[addr].exists(cycle))
        state.counters[addr] = strobe_merge(state.counters[addr], counter_writes[addr][cycle].data, counter_writes[addr][cycle].strb);
      else if (increments.exists(addr) && increments[addr].exists(cycle))
        state.counters[addr] += increments[addr][cycle];
    end
    applied = cycle;
  endfunction

  function void apply_through(cycle_t cycle);
    while (applied < cycle) apply(applied + 1);
  endfunction

  // Level of irq_o in cycle `cycle`
  function bit irq_at(cycle_t cycle);
    apply_through(cycle - 1);
    return (state.irq_status & state.irq_enable) != 0;
  endfunction

  function int unsigned log_count();
    return state.entries.size();
  endfunction

  function logic [APB_DATA_W-1:0] log_word(err_log_t entry);
    return {4'(entry.kind), 4'b0, 8'(entry.thread), 16'(entry.aux)};
  endfunction

  function logic [APB_DATA_W-1:0] value(reg_state_t view, int unsigned addr);
    if (!mapped(addr)) return '0;
    if (stored.exists(addr)) return stored[addr];
    if (view.counters.exists(addr)) return view.counters[addr];
    case (addr)
      REG_STATUS: return 32'h1;
      REG_THREADS: return 32'(NUM_THREADS) << 16;
      REG_BUILD: return build_word();
      REG_IRQ_STATUS: return view.irq_status;
      REG_IRQ_ENABLE: return view.irq_enable;
      REG_ERRLOG_DATA: return (view.entries.size() != 0) ? log_word(view.entries[0]) : '0;
      REG_ERRLOG_STATUS: return {23'b0, view.overflow, 2'b0, 6'(view.entries.size())};
      default: return '0;
    endcase
  endfunction

  // Read data of a read with its access phase in cycle `cycle`: the state visible in the
  // setup phase, cycle - 1. A pop that acts in the setup phase is already out of the log.
  function logic [APB_DATA_W-1:0] read(int unsigned addr, cycle_t cycle);
    reg_state_t view;
    apply_through(cycle - 1);
    if (applied != cycle - 1) error($sformatf("register model: read of cycle %0d after cycle %0d was applied", cycle, applied));
    view = previous;
    if (pops.exists(cycle - 1) && view.entries.size() != 0) void'(view.entries.pop_front());
    return value(view, addr);
  endfunction

  // Write whose access phase is in cycle `cycle`
  function void write(int unsigned addr, logic [APB_DATA_W-1:0] data, logic [APB_DATA_W/8-1:0] strb, cycle_t cycle);
    logic [APB_DATA_W-1:0] bits;
    if (!mapped(addr)) return;
    bits = strobe_merge('0, data, strb);
    if (stored.exists(addr)) begin
      stored[addr] = strobe_merge(stored[addr], data, strb) & rw_mask(addr);
    end else if (is_counter(addr)) begin
      check_future(cycle, "counter write");
      counter_writes[addr][cycle] = '{data: data, strb: strb};
    end else begin
      case (addr)
        REG_IRQ_STATUS: begin
          check_future(cycle, "IRQ_STATUS write");
          irq_clears[cycle] = (irq_clears.exists(cycle) ? irq_clears[cycle] : '0) | (bits & IRQ_MASK);
        end
        REG_IRQ_ENABLE: begin
          check_future(cycle, "IRQ_ENABLE write");
          enable_written = strobe_merge(enable_written, data, strb) & IRQ_MASK;
          enable_writes[cycle] = enable_written;
        end
        REG_ERRLOG_STATUS: if (bits[8]) begin
          check_future(cycle, "OVERFLOW clear");
          overflow_clears[cycle] = 1;
        end
        REG_ERRLOG_POP: begin
          check_future(cycle + POP_DELAY, "pop");
          pops[cycle + POP_DELAY] = 1;
        end
        default: ;
      endcase
    end
  endfunction
endclass
