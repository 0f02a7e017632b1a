// Port-level monitor of the release bound of finished heads

// Release bound of a finished head, as the specification gives it (Release engine)
localparam int unsigned HEAD_BOUND = 2 * NUM_THREADS + 8;

// A head that becomes finished in cycle 1 of its completion is released in cycle 2 and its
// record is taken in cycle 3 at the earliest. Behind it may wait 8 releases in the arbiter's
// queue, 2 in the skid and 2 in the output beat, six beats of unicast records.
localparam int unsigned HEAD_PORT_SLACK = 8;

// Cycles of history kept for the counted-cycle lookup and the event lists
localparam int unsigned HEAD_HISTORY = 65536;

// Other re-tag completions counted as competing for the inserter start this many cycles
// before the head became finished, since they may still hold the inserter then
localparam int unsigned HEAD_BUSY_LEAD = 4;

class adc_head_bound;
  adc_ref_model model;

  // Counted cycles up to each cycle, kept modulo HEAD_HISTORY
  int          counted[HEAD_HISTORY];
  int          counted_now;
  cycle_t      last_cycle = -1;
  int unsigned expiries_due;

  // Port evidence per domain
  cycle_t left_mark[int unsigned];
  cycle_t flush_mark[int unsigned];
  longint retag_in_order[int unsigned][$];
  cycle_t retag_in_cycle[int unsigned][$];
  longint retag_cmp_order[int unsigned][$];
  cycle_t retag_cmp_cycle[int unsigned][$];
  int unsigned inserter_id[$];
  cycle_t      inserter_cycle[$];
  adc_packet   last_of_domain[int unsigned];
  adc_packet   previous_of[int unsigned];

  // A re-tag head leaves its domain also while an older re-tag into its target is pending, so
  // the packet behind it is judged then too
  bit          retag_moves;

  // Results
  bit          keep_waits;
  int          wait_of[int unsigned];
  int          pair_wait_of[int unsigned];
  int unsigned measured;
  int unsigned wait_max;
  string       wait_max_name = "none";
  int unsigned pairs;
  int unsigned pair_max;
  int unsigned insertions_max;
  int unsigned busy_max;

  // Samples for the coverage sampler, which drains them
  int unsigned cover_insertions[$];
  int unsigned cover_busy[$];

  function new(adc_ref_model model);
    this.model = model;
  endfunction

  function void reset();
    expiries_due = 0;
    left_mark.delete();
    flush_mark.delete();
    retag_in_order.delete();
    retag_in_cycle.delete();
    retag_cmp_order.delete();
    retag_cmp_cycle.delete();
    inserter_id.delete();
    inserter_cycle.delete();
    last_of_domain.delete();
    previous_of.delete();
  endfunction

  // Once per cycle, before the records of the cycle are taken
  function void tick(cycle_t cycle, bit ready, bit beat, logic [AXIS_W-1:0] data, logic [AXIS_KEEP_W-1:0] keep);
    int step;
    record_t records[2];
    step = ready ? 1 : 0;
    step -= int'(expiries_due);
    expiries_due = 0;

    // Records past a packet's first one are copies that held the arbiter
    if (beat) begin
      records[0] = data[RECORD_W-1:0];
      records[1] = data[AXIS_W-1:RECORD_W];
      if (records[0].copy != 0) step--;
      if (keep == 16'hFFFF && records[1].copy != 0) step--;
    end
    counted_now += step;
    counted[cycle % HEAD_HISTORY] = counted_now;
    last_cycle = cycle;
  endfunction

  function int counted_at(cycle_t cycle);
    if (cycle > last_cycle) cycle = last_cycle;
    if (last_cycle - cycle >= HEAD_HISTORY) cycle = last_cycle - HEAD_HISTORY + 1;
    if (cycle < 0) return 0;
    return counted[cycle % HEAD_HISTORY];
  endfunction

  function int counted_between(cycle_t from, cycle_t to);
    int count;
    if (from > to) from = to;
    count = counted_at(to) - counted_at(from);
    return (count < 0) ? 0 : count;
  endfunction

  function void on_dispatch(adc_packet packet);
    int unsigned domain;
    domain = packet.domain();
    previous_of[packet.id] = last_of_domain.exists(domain) ? last_of_domain[domain] : null;
    last_of_domain[domain] = packet;
  endfunction

  // An older packet open in the target, or an older re-tag into it not yet released, sends
  // the re-tag through the inserter (or holds it back, which the ports cannot tell apart)
  function bit needs_inserter(adc_packet packet);
    int unsigned target;
    target = packet.retag_domain;
    if (model.domain_open.exists(target) && model.domain_open[target].size() != 0 &&
        model.domain_open[target][0].order < packet.order)
      return 1;
    if (model.retag_open.exists(target))
      for (int i = 0; i < model.retag_open[target].size(); i++)
        if (model.retag_open[target][i] != packet && model.retag_open[target][i].order < packet.order) return 1;
    return 0;
  endfunction

  // Accepted completion; a malformed one has its re-tag cleared already
  function void on_completion(adc_packet packet, cycle_t cycle);
    int unsigned target;
    if (!packet.retag || packet.retag_domain == packet.domain()) return;
    target = packet.retag_domain;
    retag_cmp_order[target].push_back(packet.order);
    retag_cmp_cycle[target].push_back(cycle);
    while (retag_cmp_cycle[target][0] + HEAD_HISTORY < cycle) begin
      void'(retag_cmp_order[target].pop_front());
      void'(retag_cmp_cycle[target].pop_front());
    end
    if (needs_inserter(packet)) begin
      inserter_id.push_back(packet.id);
      inserter_cycle.push_back(cycle);
      while (inserter_cycle[0] + HEAD_HISTORY < cycle) begin
        void'(inserter_id.pop_front());
        void'(inserter_cycle.pop_front());
      end
    end
  endfunction

  // Expiry in this cycle, applied in the next
  function void on_expiry(adc_packet packet, cycle_t cycle);
    expiries_due++;
  endfunction

  // Latest first record of a packet re-tagged into the domain that is older than `order`
  function cycle_t older_retag_left(int unsigned domain, longint order);
    if (!retag_in_order.exists(domain)) return -1;
    for (int i = retag_in_order[domain].size() - 1; i >= 0; i--)
      if (retag_in_order[domain][i] < order) return retag_in_cycle[domain][i];
    return -1;
  endfunction

  function cycle_t left_at(int unsigned domain);
    return left_mark.exists(domain) ? left_mark[domain] : -1;
  endfunction

  function cycle_t flushed_at(int unsigned domain);
    return flush_mark.exists(domain) ? flush_mark[domain] : -1;
  endfunction

  // An open packet of the domain older than `packet`, other than `skip`
  function bit older_open(int unsigned domain, adc_packet packet, adc_packet skip);
    if (!model.domain_open.exists(domain)) return 0;
    for (int i = 0; i < model.domain_open[domain].size(); i++) begin
      adc_packet other;
      other = model.domain_open[domain][i];
      if (other.order >= packet.order) return 0;
      if (other != packet && other != skip) return 1;
    end
    return 0;
  endfunction

  // A completed re-tag into the domain, older than `packet`, with no record yet. It may still
  // be pending, which holds back a re-tag of `packet` into the same domain.
  function bit older_retag_open(int unsigned domain, adc_packet packet);
    if (!model.retag_open.exists(domain)) return 0;
    for (int i = 0; i < model.retag_open[domain].size(); i++)
      if (model.retag_open[domain][i] != packet && model.retag_open[domain][i].order < packet.order) return 1;
    return 0;
  endfunction

  function cycle_t latest(cycle_t a, cycle_t b);
    return (a > b) ? a : b;
  endfunction

  // Younger re-tags into the domain completed while the head waited
  function int unsigned insertions_during(int unsigned domain, longint order, cycle_t from, cycle_t to);
    int unsigned count;
    count = 0;
    if (!retag_cmp_cycle.exists(domain)) return 0;
    for (int i = retag_cmp_cycle[domain].size() - 1; i >= 0 && retag_cmp_cycle[domain][i] > from; i--)
      if (retag_cmp_cycle[domain][i] < to && retag_cmp_order[domain][i] > order) count++;
    return count;
  endfunction

  function int unsigned inserter_busy(int unsigned id, cycle_t from, cycle_t to);
    int unsigned count;
    count = 0;
    for (int i = inserter_cycle.size() - 1; i >= 0 && inserter_cycle[i] > from; i--)
      if (inserter_cycle[i] < to && inserter_id[i] != id) count++;
    return count;
  endfunction

  function void note_insertions(int unsigned value);
    if (cover_insertions.size() >= 64) void'(cover_insertions.pop_front());
    cover_insertions.push_back(value);
  endfunction

  function void note_busy(int unsigned value);
    if (cover_busy.size() >= 64) void'(cover_busy.pop_front());
    cover_busy.push_back(value);
  endfunction

  // First record of a packet, taken in cycle `taken`
  function void on_first_record(adc_packet packet, cycle_t taken);
    int unsigned domain;
    domain = packet.domain();
    judge(packet, taken);

    if (!left_mark.exists(domain) || taken > left_mark[domain]) left_mark[domain] = taken;
    if (packet.state == PKT_DONE && packet.retag && packet.retag_domain != domain && !packet.flushed) begin
      retag_in_order[packet.retag_domain].push_back(packet.order);
      retag_in_cycle[packet.retag_domain].push_back(taken);
      while (retag_in_cycle[packet.retag_domain][0] + HEAD_HISTORY < taken) begin
        void'(retag_in_order[packet.retag_domain].pop_front());
        void'(retag_in_cycle[packet.retag_domain].pop_front());
      end
    end
    if (packet.flushed) begin
      if (model.flush_domain.exists(domain)) flush_mark[domain] = taken;
      if (packet.retag && model.flush_domain.exists(packet.retag_domain)) flush_mark[packet.retag_domain] = taken;
    end
    previous_of.delete(packet.id);
  endfunction

  // A re-tag into a domain whose older packets are still open. Each of them must have finished
  // with a re-tag of its own and left by it, which may take the bound, and this packet the
  // bound after it.
  function void judge_behind_movers(adc_packet packet, int unsigned effective, cycle_t start, cycle_t taken);
    int wait_cycles;
    for (int i = 0; i < model.domain_open[effective].size(); i++) begin
      adc_packet older;
      older = model.domain_open[effective][i];
      if (older.order >= packet.order) break;
      if (older.flushed || older.state != PKT_DONE || !older.retag || older.retag_domain == effective ||
          (!retag_moves && older_retag_open(older.retag_domain, older)))
        return;
      start = latest(start, older.cmp_cycle + 1);
      start = latest(start, older_retag_left(older.retag_domain, older.order));
    end
    if (start > taken) start = taken;
    wait_cycles = counted_between(start, taken);
    pairs++;
    if (wait_cycles > int'(pair_max)) pair_max = wait_cycles;
    if (wait_cycles > int'(2 * HEAD_BOUND + HEAD_PORT_SLACK))
      adc_tb_report::error($sformatf("%s, re-tagged into domain %0d, left %0d cycles after it and the older packets that left that domain by re-tag were finished, above twice the bound of %0d",
                                     packet.name(), effective, wait_cycles, HEAD_BOUND));
  endfunction

  // The wait of a packet from the latest cycle in which the ports allow it to have become
  // the finished head of its list, to its first record
  function void judge(adc_packet packet, cycle_t taken);
    bit completed;
    cycle_t done;
    cycle_t start;
    int unsigned own;
    int unsigned effective;
    int wait_cycles;
    int unsigned insertions;
    adc_packet previous;

    if (packet.flushed) return;
    completed = (packet.state == PKT_DONE);
    if (completed) done = packet.cmp_cycle + 1;
    else if (packet.timed_out) done = packet.expiry_cycle + 1;
    else return;
    own = packet.domain();
    effective = (completed && packet.retag) ? packet.retag_domain : own;

    start = latest(done, left_at(own));
    start = latest(start, flushed_at(own));
    start = latest(start, older_retag_left(own, packet.order));
    if (effective != own) begin
      start = latest(start, left_at(effective));
      start = latest(start, flushed_at(effective));
      start = latest(start, older_retag_left(effective, packet.order));
    end

    // An older packet of the domain left it without a record, at a cycle the ports do not show
    if (!older_open(own, packet, null) && effective != own && older_open(effective, packet, null)) begin
      judge_behind_movers(packet, effective, start, taken);
    end else if (!older_open(own, packet, null)) begin
      if (start > taken) start = taken;
      wait_cycles = counted_between(start, taken);
      insertions = insertions_during(effective, packet.order, start, taken);
      measured++;
      if (keep_waits) wait_of[packet.id] = wait_cycles;
      if (wait_cycles > int'(wait_max)) begin
        wait_max = wait_cycles;
        wait_max_name = packet.name();
      end
      if (insertions > insertions_max) insertions_max = insertions;
      if (insertions != 0) note_insertions(insertions);
      if (wait_cycles > int'(HEAD_BOUND + HEAD_PORT_SLACK)) begin
        adc_tb_report::error($sformatf("%s waited %0d cycles as a finished head of domain %0d (from cycle %0d, %0d younger re-tags into it meanwhile), above the bound of %0d",
                                       packet.name(), wait_cycles, effective, start, insertions, HEAD_BOUND));
      end
    end

    // The packet before it in its domain re-tagged away and has no record yet, so only this
    // record shows that it left. Both may take the bound, the re-tag to leave and this one
    // after it.
    if (effective != own || !previous_of.exists(packet.id) || previous_of[packet.id] == null) return;
    previous = previous_of[packet.id];
    if (previous.flushed || previous.state != PKT_DONE || !previous.retag || previous.retag_domain == own ||
        previous.first_record_cycle >= 0 || older_open(own, packet, previous) ||
        (!retag_moves && older_retag_open(previous.retag_domain, previous)))
      return;
    begin
      cycle_t previous_start;
      int unsigned busy;
      previous_start = latest(previous.cmp_cycle + 1, left_at(own));
      previous_start = latest(previous_start, flushed_at(own));
      previous_start = latest(previous_start, older_retag_left(own, previous.order));
      previous_start = latest(previous_start, older_retag_left(previous.retag_domain, previous.order));
      start = latest(start, previous_start);
      if (start > taken) start = taken;
      wait_cycles = counted_between(start, taken);
      busy = inserter_busy(previous.id, previous_start - HEAD_BUSY_LEAD, taken);
      pairs++;
      if (keep_waits) pair_wait_of[previous.id] = wait_cycles;
      if (wait_cycles > int'(pair_max)) pair_max = wait_cycles;
      if (busy > busy_max) busy_max = busy;
      note_busy(busy);
      if (wait_cycles > int'(2 * HEAD_BOUND + HEAD_PORT_SLACK)) begin
        adc_tb_report::error($sformatf("%s left domain %0d by re-tag and %s followed it %0d cycles after both were finished (%0d other re-tags needed the inserter meanwhile), above twice the bound of %0d",
                                       previous.name(), own, packet.name(), wait_cycles, busy, HEAD_BOUND));
      end
    end
  endfunction
endclass
