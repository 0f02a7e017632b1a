// Semaphore checker: exclusion, ordered turns and error grants

typedef enum {
  EXPECT_OK,
  EXPECT_ERR_THREAD,
  EXPECT_ERR_REQUEST
} grant_expect_e;

class adc_sem_request;
  adc_packet     packet;
  sem_req_t      req;
  cycle_t        req_cycle;
  grant_expect_e outcome;
  bit            in_window;
  bit            granted;
  cycle_t        cancel_cycle = -1;

  // Second request for the semaphore of its thread's pending request, whose error grant
  // is held until that request is answered
  bit            held;

  // Taken into an idle unit, so the grant is made exactly four cycles after the handshake
  bit            exact;

  // Accepted request of the thread whose grant may have been made before this request was
  // taken, in which case this one is judged as the thread's only request, and otherwise as
  // a second pending request. The ERR_SEM_REQUEST that only the second reading gives is
  // expected as optional until the checker knows which.
  adc_sem_request maybe_second_of;
  adc_log_entry   second_event;

  // Taken while its thread had held error grants still to come, so it may have waited in
  // the check register. Such a request keeps the turn of its handshake, and `turn_sure` says
  // that the thread surely had it then. Older threads of the domain that had surely not
  // passed when the thread skipped are kept in `skip_blockers`.
  bit             waited;
  bit             turn_sure;
  adc_packet      skip_blockers[$];

  // A request that waits is pending until its final check, so an end of its thread during
  // the wait cancels it, refused or not. Its held grants are kept in `held_before`, and the
  // ERR_SEM_REQUEST of a refused one stays optional in `wait_event` until the checker knows
  // whether the end came first. `must_cancel` is set once a held grant was surely made after
  // the end reached the unit.
  adc_sem_request held_before[$];
  adc_log_entry   wait_event;
  bit             must_cancel;

  // First release taken after the handshake while the request surely still waited, and the
  // idle port cycle that showed the wait
  cycle_t         release_in_wait = -1;
  cycle_t         wait_seen = -1;
endclass

class adc_sem_owner;
  adc_packet packet;
  bit        ordered;
  cycle_t    grant_cycle;
  cycle_t    release_cycle = -1;
endclass

class adc_sem_checker;
  adc_tb_cfg    cfg;
  adc_ref_model model;

  // Cycles after which a cancelled node has surely left its queue, and after which a freed
  // semaphore has surely logged its revoke
  int unsigned node_settle = 300;
  int unsigned free_settle = 16;

  // Cycles after the last pass in a domain, and after a dispatch, by which a thread with no
  // older unpassed thread surely has its turn. Each listed thread adds up to two cycles of
  // the turn engine, and each step can wait for one step of every other thread.
  int unsigned turn_settle = 3 * NUM_THREADS + 8;

  adc_sem_request pending[$];
  adc_sem_owner   owner[NUM_SEMS];
  bit             parity_injected;

  // Grant port: last cycle without a grant, last handshake, and the recent grants
  cycle_t      last_idle = -1;
  cycle_t      last_taken = -1;
  cycle_t      port_shown[$];
  cycle_t      port_taken[$];

  // Last release or skip handshake
  cycle_t      last_release = -1;

  // Requests whose grant was predicted exactly, by offset of the thread's end (for coverage)
  int          exact_offsets[$];
  bit          exact_held[$];
  int unsigned exact_checked;
  bit          exact_packets[int unsigned];

  cycle_t      grant_cycle[NUM_THREADS];
  int unsigned grants_ok;
  int unsigned grants_error[4];
  int unsigned ordered_grants;
  int unsigned auto_release_exact;

  function new(adc_tb_cfg cfg, adc_ref_model model);
    this.cfg = cfg;
    this.model = model;
  endfunction

  function void reset();
    pending.delete();
    foreach (owner[s]) owner[s] = null;
    parity_injected = 0;
    grants_ok = 0;
    grants_error = '{default: 0};
    ordered_grants = 0;
    auto_release_exact = 0;
    last_idle = -1;
    last_taken = -1;
    port_shown.delete();
    port_taken.delete();
    last_release = -1;
    exact_offsets.delete();
    exact_held.delete();
    exact_checked = 0;
    exact_packets.delete();
  endfunction

  function void error(string message);
    adc_tb_report::error(message);
  endfunction

  function adc_packet match(thread_t thread, seq_t seq);
    adc_packet packet;
    packet = model.by_thread[thread];
    if (packet == null || packet.seq[STAMP_W-1:0] != seq[STAMP_W-1:0]) return null;
    return packet;
  endfunction

  // Completion handshake or expiry cycle of the packet, or -1 while it runs. The unit sees
  // the thread as ended from two cycles later.
  function cycle_t end_cycle(adc_packet packet);
    if (packet.cmp_seen) return packet.cmp_cycle;
    if (packet.expiry_cycle >= 0) return packet.expiry_cycle;
    if (packet.flushed) return packet.first_record_cycle;
    return -1;
  endfunction

  // A thread revoked by a flush, ended from the beat of its drop
  function bit revoked_by_flush(adc_packet packet);
    return !packet.cmp_seen && packet.expiry_cycle < 0 && (packet.flushed || packet.revoke_seen || model.flush_beat_ids.exists(packet.id));
  endfunction

  function bit ended_at(adc_packet packet, cycle_t cycle);
    cycle_t ended;
    if (revoked_by_flush(packet)) return 1;
    ended = end_cycle(packet);
    return ended >= 0 && cycle >= ended + 2;
  endfunction

  function bit may_have_expired(adc_packet packet, cycle_t cycle);
    return packet.expiry_cycle >= 0 && packet.expiry_cycle <= cycle;
  endfunction

  // Last cycle in which the unit can still make a grant of the packet, or -1 while it runs.
  // The end reaches the unit two cycles after a completion handshake or an expiry. A revoke
  // reaches it no later than the beat of the flush drop, which is all the ports show.
  function cycle_t last_grant_cycle(adc_packet packet);
    if (packet.cmp_seen) return packet.cmp_cycle + 2;
    if (packet.expiry_cycle >= 0) return packet.expiry_cycle + 2;
    if (packet.flushed) return packet.first_record_cycle;
    return -1;
  endfunction

  // Whether a grant first shown in `shown` can have been made by cycle `made`. The output
  // buffer shows a grant in the cycle after it is made unless grants wait ahead of it, so a
  // grant made by then is shown by made + 1, or later only while the port has held a grant
  // in every cycle since and it is one of the four that the buffer can hold.
  function bit made_by(cycle_t made, cycle_t shown);
    int unsigned ahead;
    if (shown <= made + 1) return 1;
    if (last_idle >= made + 1) return 0;
    ahead = 0;
    foreach (port_shown[i]) if (port_taken[i] < 0 || port_taken[i] >= made + 1) ahead++;
    return ahead < 4;
  endfunction

  // An exact request is answered when its grant is made in cycle c + 4. A completion or
  // expiry in cycle e drops it unless c + 4 <= e + 2.
  function bit exact_delivered(adc_sem_request entry);
    cycle_t ended;
    ended = end_cycle(entry.packet);
    return ended < 0 || entry.req_cycle + 4 <= ended + 2;
  endfunction

  function bit exact_still(adc_sem_request entry);
    if (!entry.exact) return 0;
    if (entry.packet.flushed || model.flush_domain.exists(entry.packet.domain())) begin
      entry.exact = 0;
      return 0;
    end
    return 1;
  endfunction

  function void note_exact(adc_sem_request entry, bit held);
    cycle_t ended;
    ended = end_cycle(entry.packet);
    exact_checked++;
    exact_packets[entry.packet.id] = 1;
    if (ended < 0) return;
    exact_offsets.push_back(int'(ended - entry.req_cycle));
    exact_held.push_back(held);
  endfunction

  // No other request is open, the last cancelled node has left and the semaphore has been
  // free for a while, so nothing competes with this request for the grant select
  function bit unit_idle(sem_req_t req, cycle_t cycle);
    if (parity_injected) return 0;
    foreach (pending[i]) begin
      if (pending[i].cancel_cycle < 0) return 0;
      if (pending[i].cancel_cycle + node_settle >= cycle) return 0;
    end
    if (owner[req.sem] != null && (owner[req.sem].release_cycle < 0 || owner[req.sem].release_cycle + free_settle >= cycle))
      return 0;
    return 1;
  endfunction

  function void log_sem(err_kind_e kind, thread_t thread, sem_t sem, bit optional = 0, int source = LOG_SRC_NONE,
                        int group = -1);
    int unsigned aux[$];
    aux.push_back(sem);
    model.log_event(1 << kind, thread, aux, optional, source, group);
  endfunction

  // A rejected request queues nothing, so it does not count even while its error grant waits.
  // An end in cycle e cancels the pending request in e + 3, after the check of a request
  // taken in e + 1, so a request in e or e + 1 still finds it pending.
  function adc_sem_request pending_of(adc_packet packet, cycle_t cycle);
    foreach (pending[i])
      if (pending[i].packet == packet && !pending[i].granted && (pending[i].cancel_cycle < 0 || cycle <= pending[i].cancel_cycle + 1) &&
          pending[i].outcome == EXPECT_OK)
        return pending[i];
    return null;
  endfunction

  function bit has_pending(adc_packet packet, cycle_t cycle);
    return pending_of(packet, cycle) != null;
  endfunction

  // Held error grants of the thread still to be shown
  function bit held_open(thread_t thread);
    foreach (pending[i]) if (pending[i].held && !pending[i].granted && pending[i].req.thread == thread) return 1;
    return 0;
  endfunction

  // A request of a thread with no pending request waits in the check register until the
  // thread's held error grants have been made. We count a held grant until it is shown, and
  // one shown in the request's own cycle is noted after the request, because we cannot tell
  // whether it was made before the check.
  function bit waits_for_held(thread_t thread, cycle_t cycle);
    if (!held_open(thread)) return 0;
    return model.by_thread[thread] == null || !has_pending(model.by_thread[thread], cycle);
  endfunction

  // Whether the grant of an accepted request can have been made by `cycle`, so that a request
  // of its thread taken then is no second request. A grant is made four cycles after its
  // request at the earliest, and three cycles after the release or end that frees its
  // semaphore from another owner.
  function bit may_be_answered(adc_sem_request entry, cycle_t cycle);
    adc_sem_owner held;
    cycle_t freed;
    if (cycle < entry.req_cycle + 4) return 0;
    held = owner[entry.req.sem];
    if (held == null || held.packet == entry.packet || model.in_flush_window(held.packet)) return 1;
    freed = held.release_cycle;
    if (end_cycle(held.packet) >= 0 && (freed < 0 || end_cycle(held.packet) < freed)) freed = end_cycle(held.packet);
    return freed >= 0 && cycle >= freed + 3;
  endfunction

  // A request that may have come after the grant of its thread's earlier request, once the
  // checker knows whether it was a second request
  function void settle_second(adc_sem_request entry, bit second);
    adc_sem_request first;
    first = entry.maybe_second_of;
    entry.maybe_second_of = null;
    if (second) begin
      entry.outcome = EXPECT_ERR_REQUEST;
      entry.held = first.req.sem == entry.req.sem;
      entry.exact = 0;
    end
    if (entry.second_event != null) model.settle_event(entry.second_event, second);
    entry.second_event = null;
    if (second) settle_wait(entry, 1);
  endfunction

  function void settle_wait(adc_sem_request entry, bit happened);
    if (entry.wait_event == null) return;
    model.settle_event(entry.wait_event, happened);
    entry.wait_event = null;
  endfunction

  // The grant of an earlier request shown in `shown` tells for each later request of the
  // thread whether it was made before that request was taken. The port does not always
  // tell, and the request's own answer decides then.
  function void settle_after(adc_sem_request first, cycle_t shown);
    foreach (pending[i])
      if (pending[i].maybe_second_of == first) begin
        if (shown <= pending[i].req_cycle + 1) settle_second(pending[i], 0);
        else if (!made_by(pending[i].req_cycle, shown)) settle_second(pending[i], 1);
      end
  endfunction

  function void on_request(sem_req_t req, cycle_t cycle);
    adc_sem_request entry;
    adc_sem_request first;
    adc_packet packet;
    bit waits;
    int source;
    entry = new();
    entry.req = req;
    entry.req_cycle = cycle;
    packet = match(req.thread, req.seq);
    entry.packet = packet;

    // The event of a request that waits for its thread's held error grants has no fixed cycle
    waits = waits_for_held(req.thread, cycle);
    source = waits ? LOG_SRC_NONE : LOG_SRC_SEM_REQUEST;
    if (waits)
      model.window_break($sformatf("request of thread %0d for semaphore %0d waits for held error grants", req.thread, req.sem));

    if (packet == null || ended_at(packet, cycle)) begin
      entry.outcome = EXPECT_ERR_THREAD;
      entry.packet = null;
      log_sem(ERR_SEM_THREAD, req.thread, req.sem, 0, source);
    end else begin
      // A skip counts before a request checked in the same cycle, and a release after it
      first = pending_of(packet, cycle);
      if (req.mode == SEM_ORDERED && packet.skip_cycle >= 0 && packet.skip_cycle <= cycle) entry.outcome = EXPECT_ERR_REQUEST;
      else if (owner[req.sem] != null && owner[req.sem].packet == packet &&
               (owner[req.sem].release_cycle < 0 || owner[req.sem].release_cycle >= cycle))
        entry.outcome = EXPECT_ERR_REQUEST;
      else entry.outcome = EXPECT_OK;

      // The earlier request may have been answered already, and then this one is no second
      // request and waits for the thread's held error grants, if any are still to come
      if (first != null && may_be_answered(first, cycle)) begin
        entry.maybe_second_of = first;
        if (held_open(req.thread)) begin
          source = LOG_SRC_NONE;
          waits = 1;
          model.window_break($sformatf("request of thread %0d for semaphore %0d may wait for held error grants", req.thread, req.sem));
        end
        if (entry.outcome == EXPECT_OK) begin
          int unsigned aux[$];
          aux.push_back(req.sem);
          entry.second_event = model.expect_event(1 << ERR_SEM_REQUEST, req.thread, aux, 1);
        end
      end else if (first != null) begin
        entry.outcome = EXPECT_ERR_REQUEST;
        entry.held = first.req.sem == req.sem;
      end
      if (entry.outcome == EXPECT_ERR_REQUEST && waits) begin
        int unsigned aux[$];
        aux.push_back(req.sem);
        entry.wait_event = model.expect_event(1 << ERR_SEM_REQUEST, req.thread, aux, 1);
      end else if (entry.outcome == EXPECT_ERR_REQUEST) begin
        log_sem(ERR_SEM_REQUEST, req.thread, req.sem, 0, source);
      end

      // A request that waits for held error grants keeps the turn of its handshake, so a
      // skip during the wait cancels it only if the thread did not have the turn then
      entry.waited = waits;
      if (waits) note_held_before(entry);
      if (waits && req.mode == SEM_ORDERED && entry.outcome == EXPECT_OK) entry.turn_sure = turn_settled(packet, cycle);

      // Checked while the thread still runs, then cancelled by its end
      if (end_cycle(packet) >= 0) entry.cancel_cycle = end_cycle(packet);
      entry.exact = entry.outcome == EXPECT_OK && req.mode == SEM_UNORDERED && unit_idle(req, cycle) && !waits &&
                    entry.maybe_second_of == null && !model.flush_domain.exists(packet.domain());

      // A flush may have revoked the thread already, and then the request is refused
      if (model.in_flush_window(packet)) begin
        entry.in_window = 1;
        log_sem(ERR_SEM_THREAD, req.thread, req.sem, 1);
      end
    end

    // An error grant of a request checked up to two cycles later can take the select slot
    foreach (pending[i]) if (pending[i].req_cycle >= cycle - 2) pending[i].exact = 0;
    pending.push_back(entry);
  endfunction

  // Whether the packet surely had its ordered turn in `cycle`. A cancelled node of its thread
  // that may still be linked puts a join in READY, where a skip cancels it, so it counts
  // as no sure turn.
  function bit turn_settled(adc_packet packet, cycle_t cycle);
    domain_t domain;
    domain = packet.domain();
    if (model.flush_domain.exists(domain) || model.retag_open.exists(domain)) return 0;
    if (packet.dispatch_cycle + turn_settle > cycle) return 0;
    if (model.turn_moved.exists(domain) && model.turn_moved[domain] + turn_settle > cycle) return 0;
    if (model.domain_open.exists(domain))
      for (int i = 0; i < model.domain_open[domain].size(); i++) begin
        adc_packet older;
        older = model.domain_open[domain][i];
        if (older.order >= packet.order) break;
        if (older.pass_cycle < 0 || older.pass_cycle + turn_settle > cycle) return 0;
      end
    foreach (pending[i])
      if (pending[i].req.thread == packet.thread && pending[i].outcome == EXPECT_OK && pending[i].cancel_cycle >= 0 &&
          pending[i].cancel_cycle + node_settle >= cycle)
        return 0;
    return 1;
  endfunction

  // Held grants of the thread that were surely counted when the request was checked
  function void note_held_before(adc_sem_request entry);
    foreach (pending[i])
      if (pending[i].held && !pending[i].granted && pending[i].req.thread == entry.req.thread && pending[i].maybe_second_of == null &&
          pending[i].req_cycle + 3 <= entry.req_cycle)
        entry.held_before.push_back(pending[i]);
  endfunction

  function bit waits_on(adc_sem_request entry, adc_sem_request held);
    foreach (entry.held_before[i]) if (entry.held_before[i] == held) return 1;
    return 0;
  endfunction

  // A held grant shown in `cycle` that was surely made after the end of a waiting request's
  // thread reached the unit ends that request's wait too late, so it is cancelled
  function void held_shown(adc_sem_request held, cycle_t cycle);
    foreach (pending[i]) begin
      adc_sem_request entry;
      cycle_t last;
      entry = pending[i];
      if (entry.granted || entry.must_cancel || entry.packet == null || entry.in_window) continue;
      if (!waits_on(entry, held)) continue;
      last = last_grant_cycle(entry.packet);
      if (last < 0 || made_by(last, cycle)) continue;
      entry.must_cancel = 1;
      settle_wait(entry, 0);
    end
  endfunction

  // Both channels close while the request waits. A cycle in which the port shows no grant
  // and a held grant of the thread is still to come lies within the wait, so a release
  // taken since the handshake broke it.
  function bit surely_waiting(adc_sem_request entry);
    if (!entry.waited || entry.maybe_second_of != null || entry.packet == null || entry.in_window || parity_injected) return 0;
    foreach (entry.held_before[i]) if (!entry.held_before[i].granted) return 1;
    return 0;
  endfunction

  // An end before the port showed the wait may have ended it, so a release is judged once
  // the end is known
  function void check_wait_release(adc_sem_request entry);
    cycle_t ended;
    if (entry.release_in_wait < 0) return;
    if (revoked_by_flush(entry.packet) || model.flush_domain.exists(entry.packet.domain())) return;
    ended = end_cycle(entry.packet);
    if (ended >= 0 && ended + 2 <= entry.wait_seen) return;
    error($sformatf("release or skip taken in cycle %0d while the request of %s for semaphore %0d from cycle %0d waited for held error grants (still waiting in cycle %0d)",
                    entry.release_in_wait, entry.packet.name(), entry.req.sem, entry.req_cycle, entry.wait_seen));
    entry.release_in_wait = -1;
  endfunction

  // Older threads of the packet's domain that have not passed, or passed too recently for
  // the turn to have reached the packet, before a skip of the packet checked in cycle + 1
  function void note_blockers(adc_sem_request entry, cycle_t cycle);
    domain_t domain;
    domain = entry.packet.domain();
    if (!model.domain_open.exists(domain)) return;
    for (int i = 0; i < model.domain_open[domain].size(); i++) begin
      adc_packet older;
      older = model.domain_open[domain][i];
      if (older.order >= entry.packet.order) break;
      if (older.pass_cycle < 0 || older.pass_cycle + 3 > cycle) entry.skip_blockers.push_back(older);
    end
  endfunction

  // A blocker noted at the skip may since have turned out to have expired before it
  function bit skip_blocked(adc_sem_request entry);
    cycle_t skipped;
    skipped = entry.packet.skip_cycle;
    if (model.flush_domain.exists(entry.packet.domain())) return 0;
    foreach (entry.skip_blockers[i]) begin
      adc_packet older;
      older = entry.skip_blockers[i];
      if ((older.pass_cycle < 0 || older.pass_cycle + 3 > skipped) && !may_have_expired(older, skipped - 3)) return 1;
    end
    return 0;
  endfunction

  function bit owner_gone(adc_sem_owner held, cycle_t cycle);
    cycle_t ended;
    if (held.release_cycle >= 0 && held.release_cycle < cycle) return 1;
    ended = end_cycle(held.packet);
    if (ended >= 0 && ended < cycle) return 1;
    if (may_have_expired(held.packet, cycle - 1)) return 1;
    return 0;
  endfunction

  function void check_turn(adc_packet packet, cycle_t cycle);
    domain_t domain;
    domain = packet.domain();
    if (!model.domain_open.exists(domain)) return;
    for (int i = 0; i < model.domain_open[domain].size(); i++) begin
      adc_packet older;
      older = model.domain_open[domain][i];
      if (older.order >= packet.order) break;
      if (older.pass_cycle >= 0 && older.pass_cycle < cycle) continue;
      if (may_have_expired(older, cycle - 1)) continue;
      error($sformatf("ordered grant to %s overtakes %s, which has not passed", packet.name(), older.name()));
    end
  endfunction

  // First cycle a grant is shown
  function void on_grant(sem_gnt_t gnt, cycle_t cycle);
    adc_sem_request entry;
    int index;
    cycle_t ended;
    bit wrong_thread;
    // A GNT_OK answers an accepted request, even one made after a rejected request for the
    // same semaphore whose error grant has not left yet
    index = -1;
    if (gnt.status == GNT_OK)
      foreach (pending[i])
        if (!pending[i].granted && pending[i].req.thread == gnt.thread && pending[i].req.seq == gnt.seq &&
            pending[i].req.sem == gnt.sem && pending[i].outcome == EXPECT_OK && !pending[i].must_cancel) begin
          index = i;
          break;
        end
    // A GNT_ERR_THREAD answers a request taken after its thread's end, or one taken in a flush window
    if (index < 0 && gnt.status == GNT_ERR_THREAD)
      foreach (pending[i])
        if (!pending[i].granted && pending[i].req.thread == gnt.thread && pending[i].req.seq == gnt.seq &&
            pending[i].req.sem == gnt.sem && (pending[i].outcome == EXPECT_ERR_THREAD || pending[i].in_window) && !pending[i].must_cancel) begin
          index = i;
          break;
        end
    // A GNT_ERR_REQUEST answers a refused request, one that may have been a second request,
    // or an ordered one that a later skip may have cancelled. An accepted request cancelled by
    // its thread's end is passed over, because a grant held behind others on the port may
    // seem to have been made before the end.
    if (index < 0 && gnt.status == GNT_ERR_REQUEST)
      foreach (pending[i])
        if (!pending[i].granted && pending[i].req.thread == gnt.thread && pending[i].req.seq == gnt.seq &&
            pending[i].req.sem == gnt.sem && !pending[i].must_cancel &&
            (pending[i].outcome == EXPECT_ERR_REQUEST || pending[i].maybe_second_of != null ||
             (pending[i].req.mode == SEM_ORDERED && pending[i].packet != null && pending[i].packet.skip_cycle > pending[i].req_cycle))) begin
          index = i;
          break;
        end
    // A request cancelled by its thread's end draws no grant made after the end, so a later
    // error grant for the same semaphore answers a rejected request of the thread
    if (index < 0)
      foreach (pending[i])
        if (!pending[i].granted && pending[i].req.thread == gnt.thread && pending[i].req.seq == gnt.seq &&
            pending[i].req.sem == gnt.sem) begin
          if (pending[i].outcome == EXPECT_OK && pending[i].cancel_cycle >= 0 && pending[i].packet != null &&
              last_grant_cycle(pending[i].packet) >= 0 && !made_by(last_grant_cycle(pending[i].packet), cycle) &&
              gnt.status != GNT_ERR_THREAD)
            continue;
          index = i;
          break;
        end
    if (index < 0) begin
      error($sformatf("grant %s to thread %0d seq %0d semaphore %0d without a request", gnt.status.name(), gnt.thread, gnt.seq, gnt.sem));
      return;
    end
    entry = pending[index];
    entry.granted = 1;
    pending.delete(index);
    check_wait_release(entry);

    // A waiting request whose thread's end reached the unit before the wait was over
    if (entry.must_cancel)
      error($sformatf("grant %s to thread %0d seq %0d for semaphore %0d: the request of cycle %0d still waited for held error grants when its thread ended in cycle %0d, which cancels it",
                      gnt.status.name(), gnt.thread, gnt.seq, gnt.sem, entry.req_cycle, end_cycle(entry.packet)));
    else settle_wait(entry, gnt.status == GNT_ERR_REQUEST);

    // A thread that ran at the handshake had the request judged as from a running thread,
    // however long the request then waited
    wrong_thread = gnt.status == GNT_ERR_THREAD && entry.outcome != EXPECT_ERR_THREAD && !entry.in_window;
    if (wrong_thread)
      error($sformatf("grant GNT_ERR_THREAD to %s for semaphore %0d, requested in cycle %0d while the thread was running", entry.packet.name(),
                      gnt.sem, entry.req_cycle));
    if (entry.maybe_second_of != null) begin
      if (gnt.status == GNT_OK && !entry.maybe_second_of.granted)
        error($sformatf("grant GNT_OK to %s for semaphore %0d shown ahead of any grant for its request of cycle %0d", entry.packet.name(),
                        gnt.sem, entry.maybe_second_of.req_cycle));
      settle_second(entry, gnt.status == GNT_ERR_REQUEST || (gnt.status != GNT_OK && !entry.maybe_second_of.granted));
    end

    // Unordered requests for one semaphore are served in request order
    if (gnt.status == GNT_OK && entry.req.mode == SEM_UNORDERED && entry.outcome == EXPECT_OK)
      foreach (pending[i])
        if (pending[i].req_cycle < entry.req_cycle && pending[i].req.sem == gnt.sem && pending[i].req.mode == SEM_UNORDERED &&
            pending[i].outcome == EXPECT_OK && pending[i].cancel_cycle < 0 && !may_have_expired(pending[i].packet, cycle))
          error($sformatf("unordered grant of semaphore %0d to thread %0d overtakes the earlier request of thread %0d",
                          gnt.sem, gnt.thread, pending[i].req.thread));

    if (gnt.status == GNT_OK) grants_ok++;
    else grants_error[gnt.status]++;

    // Grants of an accepted request, owed error grants included, stop with the thread's end
    if (entry.outcome == EXPECT_OK && entry.packet != null && !wrong_thread) begin
      cycle_t last;
      last = last_grant_cycle(entry.packet);
      if (last >= 0 && !made_by(last, cycle))
        error($sformatf("grant %s to %s semaphore %0d shown in cycle %0d, made after the end of the thread at cycle %0d",
                        gnt.status.name(), entry.packet.name(), gnt.sem, cycle, end_cycle(entry.packet)));
    end
    if (exact_still(entry)) begin
      cycle_t due;
      due = entry.req_cycle + 5;
      if (last_taken + 1 > due) due = last_taken + 1;
      if (!exact_delivered(entry))
        error($sformatf("grant %s to %s semaphore %0d requested in cycle %0d, which its end at cycle %0d drops",
                        gnt.status.name(), entry.packet.name(), gnt.sem, entry.req_cycle, end_cycle(entry.packet)));
      else if (gnt.status != GNT_OK || cycle != due)
        error($sformatf("grant %s to %s semaphore %0d shown in cycle %0d, expected GNT_OK in cycle %0d",
                        gnt.status.name(), entry.packet.name(), gnt.sem, cycle, due));
      note_exact(entry, due != entry.req_cycle + 5);
    end
    settle_after(entry, cycle);
    if (entry.held) held_shown(entry, cycle);
    port_shown.push_back(cycle);
    port_taken.push_back(-1);
    if (port_shown.size() > 8) begin
      void'(port_shown.pop_front());
      void'(port_taken.pop_front());
    end

    if (gnt.status == GNT_ERR_PARITY) begin
      if (!parity_injected) error($sformatf("parity error grant to thread %0d with no parity fault", gnt.thread));
      return;
    end
    case (entry.outcome)
      EXPECT_OK:
        if (gnt.status == GNT_ERR_THREAD) begin
          return;
        end else if (gnt.status == GNT_ERR_REQUEST && entry.req.mode == SEM_ORDERED && entry.packet.skip_cycle > entry.req_cycle) begin
          int unsigned aux[$];

          // The ports do not show the turn, so a skip after the handshake may cancel the
          // request or leave it queued. For a request that waited for held error grants we
          // rule out the cancel when the thread surely had its turn at the handshake, and
          // the GNT_OK below when an older thread had surely not passed at the skip.
          if (entry.turn_sure)
            error($sformatf("grant GNT_ERR_REQUEST to %s for semaphore %0d: the ordered request of cycle %0d had its turn, so the skip of cycle %0d cannot cancel it",
                            entry.packet.name(), gnt.sem, entry.req_cycle, entry.packet.skip_cycle));
          aux.push_back(gnt.sem);
          aux.push_back(entry.packet.skip_sem);
          model.log_event(1 << ERR_SEM_REQUEST, gnt.thread, aux);
        end else if (gnt.status != GNT_OK && entry.cancel_cycle < 0) begin
          error($sformatf("unjustified error grant %s to %s for semaphore %0d", gnt.status.name(), entry.packet.name(), gnt.sem));
        end
      EXPECT_ERR_THREAD:
        if (gnt.status != GNT_ERR_THREAD)
          error($sformatf("grant %s to thread %0d seq %0d, which is not running that packet", gnt.status.name(), gnt.thread, gnt.seq));
      EXPECT_ERR_REQUEST:
        if (gnt.status != GNT_ERR_REQUEST && !wrong_thread)
          error($sformatf("grant %s to %s, expected GNT_ERR_REQUEST", gnt.status.name(), entry.packet.name()));
    endcase
    if (gnt.status != GNT_OK) return;

    if (entry.packet == null) begin
      error($sformatf("grant GNT_OK to thread %0d seq %0d, which is not running", gnt.thread, gnt.seq));
      return;
    end
    // A semaphore still held by a thread of a domain being flushed moves on only by the revoke
    if (owner[gnt.sem] != null && owner[gnt.sem].release_cycle < 0 && owner[gnt.sem].packet != entry.packet &&
        model.in_flush_window(owner[gnt.sem].packet)) begin
      owner[gnt.sem].packet.revoke_seen = 1;
      owner[gnt.sem].release_cycle = cycle - 1;
      log_sem(ERR_SEM_REVOKE, owner[gnt.sem].packet.thread, gnt.sem);
    end
    ended = end_cycle(entry.packet);
    if (owner[gnt.sem] != null && !owner_gone(owner[gnt.sem], cycle))
      error($sformatf("semaphore %0d granted to %s while %s holds it", gnt.sem, entry.packet.name(), owner[gnt.sem].packet.name()));
    if (entry.req.mode == SEM_ORDERED) begin
      ordered_grants++;
      check_turn(entry.packet, cycle);
      if (entry.outcome == EXPECT_OK && entry.waited && entry.packet.skip_cycle > entry.req_cycle && skip_blocked(entry))
        error($sformatf("grant GNT_OK to %s for semaphore %0d: the ordered request of cycle %0d had no turn at the skip of cycle %0d, which must cancel it",
                        entry.packet.name(), gnt.sem, entry.req_cycle, entry.packet.skip_cycle));
    end
    grant_cycle[gnt.thread] = cycle;
    owner[gnt.sem] = new();
    owner[gnt.sem].packet = entry.packet;
    owner[gnt.sem].ordered = (entry.req.mode == SEM_ORDERED);
    owner[gnt.sem].grant_cycle = cycle;

    // A grant made before the thread's end is delivered and then freed with the others
    if (ended >= 0) begin
      owner[gnt.sem].release_cycle = cycle;
      if (entry.packet.cmp_seen) auto_release_exact++;
      else if (entry.packet.expiry_cycle >= 0) log_sem(ERR_SEM_REVOKE, gnt.thread, gnt.sem);
      else if (entry.packet.flushed) log_sem(ERR_SEM_REVOKE, gnt.thread, gnt.sem);
    end
  endfunction

  function void on_release(sem_rel_t rel, cycle_t cycle);
    adc_packet packet;
    last_release = cycle;
    packet = match(rel.thread, rel.seq);
    if (packet == null || ended_at(packet, cycle)) begin
      log_sem(ERR_SEM_STALE, rel.thread, rel.sem, 0, LOG_SRC_SEM_RELEASE);
      return;
    end

    // Between the start of a flush and the beat of the thread's drop, the message is taken
    // from a running thread or found stale. A stale release leaves the semaphore to the
    // revoke, so the two events come together or not at all.
    if (model.in_flush_window(packet)) begin
      if (rel.op == SEM_SKIP) begin
        log_sem(ERR_SEM_STALE, rel.thread, rel.sem, 1);
      end else if (owner[rel.sem] != null && owner[rel.sem].packet == packet && owner[rel.sem].release_cycle < 0) begin
        int group;
        group = model.new_group(null);
        owner[rel.sem].release_cycle = cycle;
        log_sem(ERR_SEM_STALE, rel.thread, rel.sem, 1, LOG_SRC_NONE, group);
        log_sem(ERR_SEM_REVOKE, rel.thread, rel.sem, 1, LOG_SRC_NONE, group);
        return;
      end else begin
        int unsigned aux[$];
        aux.push_back(rel.sem);
        model.log_event((1 << ERR_SEM_REQUEST) | (1 << ERR_SEM_STALE), rel.thread, aux);
        return;
      end
    end
    if (rel.op == SEM_SKIP) begin
      if (packet.skip_cycle >= 0 || (packet.pass_cycle >= 0 && packet.pass_cycle < cycle)) return;

      // Whether the skip cancels a waiting ordered request shows only at its grant
      foreach (pending[i])
        if (pending[i].packet == packet && !pending[i].granted && pending[i].cancel_cycle < 0 && pending[i].req.mode == SEM_ORDERED) begin
          model.window_break($sformatf("skip of %s with an ordered request pending", packet.name()));
          if (pending[i].waited) note_blockers(pending[i], cycle);
        end
      packet.skip_cycle = cycle;
      packet.skip_sem = rel.sem;
      model.mark_passed(packet, cycle);
      return;
    end
    if (owner[rel.sem] != null && owner[rel.sem].packet == packet && owner[rel.sem].release_cycle < 0)
      owner[rel.sem].release_cycle = cycle;
    else
      log_sem(ERR_SEM_REQUEST, rel.thread, rel.sem, 0, LOG_SRC_SEM_RELEASE);
  endfunction

  // A completion handshake that was accepted
  function void on_completion(adc_packet packet, cycle_t cycle);
    bit held;
    held = 0;
    foreach (owner[s])
      if (owner[s] != null && owner[s].packet == packet && owner[s].release_cycle < 0) begin
        owner[s].release_cycle = cycle;
        held = 1;
        if (packet.window_group >= 0) begin
          log_sem(ERR_SEM_REVOKE, packet.thread, sem_t'(s), 1, LOG_SRC_NONE, packet.window_group);
          model.group_auto_release[packet.window_group]++;
        end else begin
          auto_release_exact++;
        end
      end
    if (held) packet.held_semaphore = 1;
    foreach (pending[i]) if (pending[i].packet == packet && pending[i].cancel_cycle < 0) pending[i].cancel_cycle = cycle;
  endfunction

  // Semaphores still held when an expiry reaches the unit are revoked. A release checked
  // before that still frees its semaphore. A flush revokes its thread in the cycle it
  // releases the drop, at least one cycle before the drop's beat, so a semaphore still
  // held with no release taken by that beat is surely revoked.
  function void tick(cycle_t cycle);
    // An exact grant that is due must be on the port by the first cycle the port is free
    foreach (pending[i])
      if (exact_still(pending[i]) && cycle >= pending[i].req_cycle + 5 && last_idle == cycle) begin
        pending[i].exact = 0;
        if (exact_delivered(pending[i]))
          error($sformatf("no grant of semaphore %0d to %s, requested in cycle %0d and due in cycle %0d",
                          pending[i].req.sem, pending[i].packet.name(), pending[i].req_cycle, pending[i].req_cycle + 5));
        else note_exact(pending[i], cycle > pending[i].req_cycle + 5);
      end

    foreach (model.by_thread[t]) begin
      adc_packet packet;
      bit revoked;
      packet = model.by_thread[t];
      if (packet == null || packet.revokes_noted) continue;
      revoked = packet.flushed && !packet.cmp_seen && packet.expiry_cycle < 0;
      if (!revoked && (packet.expiry_cycle < 0 || cycle < packet.expiry_cycle + 2)) continue;
      packet.revokes_noted = 1;
      foreach (owner[s])
        if (owner[s] != null && owner[s].packet == packet && owner[s].release_cycle < 0) begin
          owner[s].release_cycle = cycle;
          log_sem(ERR_SEM_REVOKE, packet.thread, sem_t'(s));
        end
      foreach (pending[i])
        if (pending[i].packet == packet && pending[i].cancel_cycle < 0)
          pending[i].cancel_cycle = revoked ? packet.first_record_cycle : packet.expiry_cycle;
    end
  endfunction

  // Grant port in every cycle, after the grant shown in it was noted
  function void on_port(bit valid, bit ready, cycle_t cycle);
    if (!valid) begin
      last_idle = cycle;
      foreach (pending[i])
        if (pending[i].release_in_wait < 0 && last_release > pending[i].req_cycle && surely_waiting(pending[i])) begin
          pending[i].release_in_wait = last_release;
          pending[i].wait_seen = cycle;
        end
    end
    if (valid && ready) begin
      last_taken = cycle;
      if (port_taken.size() != 0) port_taken[$] = cycle;
    end
  endfunction

  // A parity failure resets the semaphore: no owner, and its waiters get GNT_ERR_PARITY
  function void on_parity(sem_t sem);
    parity_injected = 1;
    owner[sem] = null;
  endfunction

  // Requests that are still owed a grant when traffic has stopped. A request that may have
  // come after its thread's earlier grant and drew no answer was a second request only if
  // that grant never came.
  function void check_drained();
    foreach (pending[i]) if (pending[i].maybe_second_of != null) settle_second(pending[i], !pending[i].maybe_second_of.granted);
    foreach (pending[i]) begin
      adc_sem_request entry;
      entry = pending[i];
      check_wait_release(entry);

      // The error grant of a rejected request is sent even if its thread ends first, unless
      // the request still waited for held error grants then
      if (entry.outcome == EXPECT_OK && entry.cancel_cycle >= 0) continue;
      if ((entry.wait_event != null || entry.must_cancel) && entry.cancel_cycle >= 0) begin
        settle_wait(entry, 0);
        continue;
      end
      if (entry.outcome == EXPECT_OK && entry.packet != null && (entry.packet.state == PKT_TIMEOUT || entry.packet.flushed)) continue;
      error($sformatf("request of thread %0d for semaphore %0d at cycle %0d was never answered", entry.req.thread, entry.req.sem, entry.req_cycle));
    end
  endfunction
endclass
