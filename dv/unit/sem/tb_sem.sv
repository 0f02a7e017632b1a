// Unit testbench of the ordered semaphore unit
module tb_sem;
  import adc_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int NS = NUM_SEMS;
  localparam int ND = 8;
  localparam int RQ_MAX = 1 << 16;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam int MAX_REPORTS = 40;
  localparam int PORT0_LAST = PORT_THREADS - 1;

  // A node of an ended thread may still be linked this long after the end
  localparam longint UNLINK_WINDOW = 700;

  // A semaphore that is free with a waiter that has surely joined must be granted in this time
  localparam longint LIVE_LIMIT = 3000;

  // Grants performed but not yet taken on the channel, at most
  localparam int OUT_GRANTS = 4;

  // Request record states
  localparam int RQ_WAIT = 0;
  localparam int RQ_JOIN = 1;
  localparam int RQ_OWED = 2;
  localparam int RQ_GRANTED = 3;
  localparam int RQ_CANCEL = 4;
  localparam int RQ_OPTIONAL = 5;

  // Agent states
  localparam int AG_OFF = 0;
  localparam int AG_IDLE = 1;
  localparam int AG_WAIT = 2;
  localparam int AG_DONE = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Unit ports
  logic         accept;
  logic         req_valid;
  logic         req_ready;
  sem_req_t     req_data;
  logic         rel_valid;
  logic         rel_ready;
  sem_rel_t     rel_data;
  logic         gnt_valid;
  logic         gnt_ready;
  sem_gnt_t     gnt_data;
  thread_mask_t thr_running;
  thread_mask_t thr_turn;
  thread_mask_t thr_passed;
  stamp_t       thr_stamp          [       NT];
  logic         pass_valid;
  thread_t      pass_thread;
  thread_end_t  thread_end         [END_SLOTS];
  err_event_t   err                [        2];
  logic         grant_count;
  logic         auto_release_count;

  adc_sem dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .accept_i            (accept),
      .sem_req_valid_i     (req_valid),
      .sem_req_ready_o     (req_ready),
      .sem_req_data_i      (req_data),
      .sem_rel_valid_i     (rel_valid),
      .sem_rel_ready_o     (rel_ready),
      .sem_rel_data_i      (rel_data),
      .sem_gnt_valid_o     (gnt_valid),
      .sem_gnt_ready_i     (gnt_ready),
      .sem_gnt_data_o      (gnt_data),
      .thr_running_i       (thr_running),
      .thr_turn_i          (thr_turn),
      .thr_passed_i        (thr_passed),
      .thr_stamp_i         (thr_stamp),
      .pass_valid_o        (pass_valid),
      .pass_thread_o       (pass_thread),
      .thread_end_i        (thread_end),
      .err_o               (err),
      .grant_count_o       (grant_count),
      .auto_release_count_o(auto_release_count)
  );

  // Random numbers, the same on every simulator
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic int below(int limit);
    return (limit <= 0) ? 0 : int'(rand32() % limit);
  endfunction

  function automatic bit chance(int per_mille);
    return below(1000) < per_mille;
  endfunction

  // Results
  int     errors = 0;
  int     test_errors = 0;
  int     tests_passed = 0;
  int     tests_failed = 0;
  int     checks = 0;
  string  test_name = "";
  longint cycle = 0;

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (test_errors <= MAX_REPORTS) begin
      $display("tb_sem: ERROR [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    int          thread;
    seq_t        seq;
    int          sem;
    bit          ordered;
    int          state;
    longint      lo;
    longint      hi;
    longint      turn_at;
    gnt_status_e owed;
    end_kind_e   end_kind;
    bit          seen;
    bit          reported;
    longint      errors_before;
    bit          held_wait;
  } request_t;

  typedef struct {
    int          thread;
    seq_t        seq;
    int          sem;
    gnt_status_e status;
  } grant_t;

  typedef struct {
    err_kind_e kind;
    int        thread;
    int        sem;
  } event_t;

  request_t    rq                [   RQ_MAX];
  int          rq_next;

  // Thread state, as driven to the unit
  bit          drv_running       [       NT];
  bit          drv_turn          [       NT];
  bit          drv_passed        [       NT];
  stamp_t      drv_stamp         [       NT];
  seq_t        thread_seq        [       NT];
  int          thread_dom        [       NT];
  longint      passed_due        [       NT];
  longint      running_due       [       NT];
  bit          end_sent          [       NT];
  longint      born              [       NT];
  int          domain_list       [       ND] [$];
  int          free_pool         [        $];
  longint      free_due          [       NT];
  seq_t        seq_counter;

  // Unit state as the model sees it
  int          owner             [       NS];
  int          waiters           [       NS] [$];
  longint      free_since        [       NS];
  int          pend              [       NT];
  bit          skipped           [       NT];
  longint      unlink_until      [       NT];
  int          optional_ids      [        $];

  // Expectations
  grant_t      exp_fifo          [        $];
  int          exp_fifo_behind   [        $];
  longint      exp_fifo_number   [        $];
  longint      errors_pushed     [       NT];
  longint      held_done         [       NT];
  event_t      exp_reports       [        $];
  bit          exp_err0_valid;
  event_t      exp_err0;
  bit          exp_err1_valid;
  bit          exp_err1_optional;
  int          exp_err1_id;
  event_t      exp_err1;
  bit          exp_pass_valid;
  int          exp_pass_thread;
  bit          exp_grant_count;
  longint      exp_auto_release;
  longint      seen_auto_release;
  longint      grants_ok;
  longint      grants_err;

  // Request in the check register that may wait for the held error grants of its thread, and
  // the error grant and event that its first check refused it with
  int          wait_thread;
  bit          wait_refused;
  grant_t      wait_answer;
  event_t      wait_event;
  bit          wait_sure;
  bit          wait_reported;

  // Refused requests whose thread ended while they may still have waited, so that their error
  // grant and event come together or not at all
  int          refusal_ids       [        $];
  bit          refusal_logged    [        $];

  // Handshakes waiting for their check cycle
  bit          chk_req_valid;
  sem_req_t    chk_req;
  bit          chk_rel_valid;
  sem_rel_t    chk_rel;

  // Thread state of the handshake cycle, which the checks use
  bit          chk_req_match;
  bit          chk_req_turn;
  bit          chk_req_passed;
  bit          chk_rel_match;
  bit          chk_rel_passed;
  bit          ended_now         [       NT];
  bit          chk_end_valid     [END_SLOTS];
  thread_end_t chk_end           [END_SLOTS];

  // Parity injection of the current cycle
  int          parity_sem;
  int          parity_sem_next;

  // Grant and error event logs for directed checks
  grant_t      grant_log         [        $];
  event_t      event_log         [        $];

  // Threads whose stored sequence number was given a parity error
  bit          seq_flipped       [       NT];

  function automatic void model_reset();
    rq_next = 0;
    for (int t = 0; t < NT; t++) begin
      drv_running[t] = 1'b0;
      drv_turn[t] = 1'b0;
      drv_passed[t] = 1'b0;
      drv_stamp[t] = '0;
      thread_seq[t] = '0;
      thread_dom[t] = 0;
      passed_due[t] = NEVER;
      running_due[t] = NEVER;
      end_sent[t] = 1'b0;
      born[t] = 0;
      pend[t] = -1;
      skipped[t] = 1'b0;
      unlink_until[t] = -1;
      free_due[t] = NEVER;
      seq_flipped[t] = 1'b0;
      held_done[t] = -1;
    end
    for (int d = 0; d < ND; d++) begin
      domain_list[d].delete();
    end
    free_pool.delete();
    for (int t = 0; t < NT; t++) begin
      free_pool.push_back(t);
    end
    for (int s = 0; s < NS; s++) begin
      owner[s] = -1;
      waiters[s].delete();
      free_since[s] = NEVER;
    end
    optional_ids.delete();
    exp_fifo.delete();
    exp_fifo_behind.delete();
    exp_fifo_number.delete();
    for (int t = 0; t < NT; t++) begin
      errors_pushed[t] = 0;
    end
    exp_reports.delete();
    exp_err0_valid = 1'b0;
    exp_err1_valid = 1'b0;
    exp_err1_optional = 1'b0;
    exp_pass_valid = 1'b0;
    exp_grant_count = 1'b0;
    exp_auto_release = 0;
    seen_auto_release = 0;
    grants_ok = 0;
    grants_err = 0;
    wait_thread = -1;
    wait_refused = 1'b0;
    wait_sure = 1'b0;
    wait_reported = 1'b0;
    refusal_ids.delete();
    refusal_logged.delete();
    chk_req_valid = 1'b0;
    chk_rel_valid = 1'b0;
    for (int i = 0; i < END_SLOTS; i++) begin
      chk_end_valid[i] = 1'b0;
    end
    parity_sem = -1;
    parity_sem_next = -1;
    grant_log.delete();
    event_log.delete();
  endfunction

  function automatic int new_request(int thread, seq_t seq, int sem, bit ordered, int state);
    int id;
    id = rq_next % RQ_MAX;
    rq_next++;
    rq[id].thread = thread;
    rq[id].seq = seq;
    rq[id].sem = sem;
    rq[id].ordered = ordered;
    rq[id].state = state;
    rq[id].lo = NEVER;
    rq[id].hi = NEVER;
    rq[id].turn_at = NEVER;
    rq[id].owed = GNT_OK;
    rq[id].end_kind = END_COMPLETE;
    rq[id].seen = 1'b0;
    rq[id].reported = 1'b0;
    rq[id].errors_before = errors_pushed[thread];
    rq[id].held_wait = 1'b0;
    return id;
  endfunction

  // Error grant of a rejected request. A second request for the semaphore of the pending one
  // waits for the answer to that request.
  function automatic void expect_error_grant(int t, seq_t seq, int s, gnt_status_e status,
                                             int behind);
    exp_fifo.push_back(make_grant(t, seq, s, status));
    exp_fifo_behind.push_back(behind);
    exp_fifo_number.push_back(errors_pushed[t]);
    errors_pushed[t]++;
  endfunction

  // The grant of an accepted request never leaves ahead of an error grant of an earlier request
  // of its thread
  function automatic void check_after_errors(int id);
    int t;
    t = rq[id].thread;
    foreach (exp_fifo[i]) begin
      if (exp_fifo[i].thread == t && exp_fifo_number[i] < rq[id].errors_before) begin
        fail($sformatf(
             "grant to thread %0d seq %08x ahead of the error grant of an earlier request",
             t,
             rq[id].seq
             ));
        break;
      end
    end
    checks++;
  endfunction

  // Held error grants of a thread not yet taken on the channel
  function automatic int held_left(int t);
    int n;
    n = 0;
    foreach (exp_fifo[i]) begin
      n += exp_fifo[i].thread == t && exp_fifo_behind[i] >= 0;
    end
    return n;
  endfunction

  // Held error grants that a request of the thread waited for, leaving out those held behind the
  // request itself once it is pending
  function automatic int held_ahead(int id);
    int n;
    n = 0;
    foreach (exp_fifo[i]) begin
      n += exp_fifo[i].thread == rq[id].thread && exp_fifo_behind[i] >= 0
          && exp_fifo_behind[i] != id;
    end
    return n;
  endfunction

  function automatic void join_queue(int id, longint lo, longint hi);
    rq[id].state = RQ_JOIN;
    rq[id].lo = lo;
    rq[id].hi = hi;
    waiters[rq[id].sem].push_back(id);
  endfunction

  function automatic void leave_queue(int id);
    int s;
    s = rq[id].sem;
    for (int i = 0; i < waiters[s].size(); i++) begin
      if (waiters[s][i] == id) begin
        waiters[s].delete(i);
        break;
      end
    end
  endfunction

  // A waiter that joined surely before another must be granted before it
  function automatic bit has_definite_predecessor(int id);
    int s;
    s = rq[id].sem;
    for (int i = 0; i < waiters[s].size(); i++) begin
      int other;
      other = waiters[s][i];
      if (other != id && rq[other].hi < rq[id].lo) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Whether the unit may already have decided the grant of a queued request before cycle x
  function automatic bit maybe_decided(int id, longint x);
    if (rq[id].state != RQ_JOIN) begin
      return 1'b0;
    end
    if (rq[id].lo > x - 2) begin
      return 1'b0;
    end
    if (owner[rq[id].sem] != -1) begin
      return 1'b0;
    end
    return !has_definite_predecessor(id);
  endfunction

  function automatic bit stamp_matches(int thread, seq_t seq);
    return thr_running[thread] && (thr_stamp[thread] == seq[STAMP_W-1:0]);
  endfunction

  function automatic event_t make_event(err_kind_e kind, int thread, int sem);
    event_t ev;
    ev.kind = kind;
    ev.thread = thread;
    ev.sem = sem;
    return ev;
  endfunction

  function automatic grant_t make_grant(int thread, seq_t seq, int sem, gnt_status_e status);
    grant_t g;
    g.thread = thread;
    g.seq = seq;
    g.sem = sem;
    g.status = status;
    return g;
  endfunction

  function automatic string event_text(event_t ev);
    return $sformatf("%s thread %0d sem %0d", ev.kind.name(), ev.thread, ev.sem);
  endfunction

  function automatic bit event_matches(err_event_t seen, event_t want);
    return seen.valid && seen.kind == want.kind && int'(seen.thread) == want.thread
        && int'(seen.aux) == want.sem;
  endfunction

  // Thread ends applied in this cycle
  function automatic void apply_end(thread_end_t ending);
    int u;
    int id;
    u = int'(ending.thread);
    ended_now[u] = 1'b1;
    for (int s = 0; s < NS; s++) begin
      if (owner[s] == u) begin
        owner[s] = -1;
        free_since[s] = cycle;
        if (s != parity_sem) begin
          if (ending.kind == END_COMPLETE) begin
            exp_auto_release++;
          end else begin
            exp_reports.push_back(make_event(ERR_SEM_REVOKE, u, s));
          end
        end
      end
    end
    id = pend[u];
    if (wait_thread == u) begin
      if (wait_refused) begin
        cancel_refusal(u);
      end
      wait_refused = 1'b0;
    end

    // A request that waits in the check register for the held error grants of its thread is
    // pending, so the end cancels it without a grant. More held grants left than the output
    // buffer holds means that one is still counted, so the request has surely not been checked
    // yet. Otherwise it may already be queued or granted, as any pending request.
    if (id >= 0 && rq[id].held_wait && rq[id].state == RQ_JOIN) begin
      if (held_ahead(id) > OUT_GRANTS) begin
        leave_queue(id);
        rq[id].state = RQ_CANCEL;
        pend[u] = -1;
        id = -1;
      end
    end

    if (id >= 0) begin
      if (rq[id].state == RQ_JOIN) begin
        bit maybe;
        maybe = maybe_decided(id, cycle);
        leave_queue(id);
        unlink_until[u] = cycle + UNLINK_WINDOW;
        if (maybe) begin
          rq[id].state = RQ_OPTIONAL;
          rq[id].end_kind = ending.kind;
          optional_ids.push_back(id);
        end else begin
          rq[id].state = RQ_CANCEL;
        end
      end else if (rq[id].state == RQ_OWED) begin
        rq[id].state = RQ_OPTIONAL;
        rq[id].end_kind = ending.kind;
        optional_ids.push_back(id);
      end else begin
        rq[id].state = RQ_CANCEL;
      end
      pend[u] = -1;
    end
    skipped[u] = 1'b0;
  endfunction

  // An end also forgets a broken sequence number, because the next request rewrites its word
  function automatic void forget_seq_flip(int u);
    seq_flipped[u] = 1'b0;
  endfunction

  // Parity failure of one entry in this cycle
  function automatic void apply_parity(int s);
    int keep[$];
    owner[s] = -1;
    free_since[s] = cycle;
    exp_reports.push_back(make_event(ERR_PARITY_SEM, 0, s));
    for (int i = 0; i < waiters[s].size(); i++) begin
      int id;
      id = waiters[s][i];
      if (rq[id].hi < cycle) begin
        rq[id].state = RQ_OWED;
        rq[id].owed  = GNT_ERR_PARITY;
      end else begin
        fail($sformatf("parity on sem %0d while thread %0d may be joining", s, rq[id].thread));
      end
    end
    waiters[s].delete();
  endfunction

  // Ordered requests see the turn in the cycle it is high and join two cycles later at the earliest
  function automatic void observe_turns();
    for (int t = 0; t < NT; t++) begin
      int id;
      id = pend[t];
      if (id >= 0 && rq[id].state == RQ_WAIT && thr_turn[t]) begin
        rq[id].turn_at = cycle;
        join_queue(id, cycle + 2, NEVER);
      end
    end
  endfunction

  // Whether a request checked now may wait in the check register, because its thread may have
  // held error grants and no pending request in the unit. The count of held grants walks the
  // whole error grant queue, so it is read last and only when needed. Verilator calls a function
  // without side effects even where && would skip it.
  function automatic bit request_may_wait(int t);
    bit may_wait;
    may_wait = 1'b1;
    if (pend[t] >= 0) begin
      may_wait = rq[pend[t]].state == RQ_OWED || maybe_decided(pend[t], cycle);
    end
    if (may_wait && cycle > held_done[t] + 2) begin
      may_wait = held_left(t) > 0;
    end
    return may_wait;
  endfunction

  // Event of a rejected request, which has no fixed cycle if the request may wait
  function automatic void expect_request_event(event_t ev, bit may_wait);
    if (may_wait) begin
      exp_reports.push_back(ev);
    end else begin
      exp_err0_valid = 1'b1;
      exp_err0 = ev;
    end
  endfunction

  // The request in the check register surely waits while more held error grants of its thread
  // are left than the output buffer holds, because one of them is then still counted
  function automatic void update_wait();
    if (wait_sure) begin
      wait_sure = held_left(wait_thread) > OUT_GRANTS;
    end
  endfunction

  // An end of the thread of a refused request that may still wait in the check register. The
  // request is pending until its final check, so while it surely waits, its error grant and event
  // are dropped. Once it may have been checked, both are optional, and once it surely has, both
  // stay.
  function automatic void cancel_refusal(int u);
    int entry;
    int report;
    int id;
    entry = -1;
    foreach (exp_fifo[i]) begin
      if (entry < 0 && exp_fifo[i].thread == u && exp_fifo[i].seq == wait_answer.seq
          && exp_fifo[i].sem == wait_answer.sem && exp_fifo[i].status == wait_answer.status
          && exp_fifo_behind[i] < 0) begin
        entry = i;
      end
    end
    if (entry < 0) begin
      return;
    end
    if (!wait_sure && held_left(u) == 0 && cycle > held_done[u] + 2) begin
      return;
    end

    report = -1;
    foreach (exp_reports[i]) begin
      if (report < 0 && exp_reports[i].kind == wait_event.kind
          && exp_reports[i].thread == wait_event.thread && exp_reports[i].sem == wait_event.sem)
      begin
        report = i;
      end
    end
    exp_fifo.delete(entry);
    exp_fifo_behind.delete(entry);
    exp_fifo_number.delete(entry);
    if (report >= 0) begin
      exp_reports.delete(report);
    end
    if (wait_sure) begin
      expect_true(report >= 0, $sformatf(
                  "%s logged while the request still waited", event_text(wait_event)));
      return;
    end

    id = new_request(u, wait_answer.seq, wait_answer.sem, 1'b0, RQ_OPTIONAL);
    rq[id].owed = wait_answer.status;
    optional_ids.push_back(id);
    refusal_ids.push_back(id);
    refusal_logged.push_back(report < 0);
  endfunction

  // Request and release checks of this cycle
  function automatic void check_messages();
    bit skip_now;
    int rel_pend;
    skip_now = 1'b0;
    rel_pend = -1;
    if (chk_rel_valid) begin
      int t;
      t = int'(chk_rel.thread);
      rel_pend = pend[t];
      skip_now = chk_rel.op == SEM_SKIP && chk_rel_match && !ended_now[t] && !chk_rel_passed &&
          !skipped[t];
    end

    if (chk_req_valid) begin
      int t;
      int s;
      bit may_wait;
      t = int'(chk_req.thread);
      s = int'(chk_req.sem);

      // the check register now holds this request, whatever became of the one before
      may_wait = request_may_wait(t);
      wait_thread = may_wait ? t : -1;
      wait_refused = 1'b0;
      wait_sure = 1'b0;
      wait_reported = 1'b0;
      if (may_wait && pend[t] < 0) begin
        wait_sure = held_left(t) > OUT_GRANTS;
      end

      if (!chk_req_match || ended_now[t]) begin
        expect_error_grant(t, chk_req.seq, s, GNT_ERR_THREAD, -1);
        expect_request_event(make_event(ERR_SEM_THREAD, t, s), may_wait);
      end else begin
        bit passed_now;
        bit second;
        passed_now = chk_req_passed || skipped[t] || (skip_now && int'(chk_rel.thread) == t);
        second = pend[t] >= 0;
        if (second && maybe_decided(
                pend[t], cycle
            ) && rq[pend[t]].sem != s && !(chk_req.mode == SEM_ORDERED && passed_now)) begin
          fail($sformatf("second request of thread %0d is ambiguous", t));
        end
        if (second || (chk_req.mode == SEM_ORDERED && passed_now)
            || (s != parity_sem && owner[s] == t)) begin
          expect_error_grant(t, chk_req.seq, s, GNT_ERR_REQUEST,
                             (second && rq[pend[t]].sem == s) ? pend[t] : -1);
          expect_request_event(make_event(ERR_SEM_REQUEST, t, s), may_wait);
          wait_refused = may_wait;
          wait_answer = make_grant(t, chk_req.seq, s, GNT_ERR_REQUEST);
          wait_event = make_event(ERR_SEM_REQUEST, t, s);
        end else if (s == parity_sem) begin
          int id;
          id = new_request(t, chk_req.seq, s, chk_req.mode == SEM_ORDERED, RQ_OWED);
          rq[id].owed = GNT_ERR_PARITY;
          pend[t] = id;
        end else begin
          int id;
          id = new_request(t, chk_req.seq, s, chk_req.mode == SEM_ORDERED, RQ_WAIT);
          pend[t] = id;
          rq[id].held_wait = held_left(t) > 0;
          if (chk_req.mode == SEM_UNORDERED || chk_req_turn) begin
            join_queue(id, cycle,
                       (cycle <= unlink_until[t] || rq[id].held_wait) ? NEVER : cycle);
          end
        end
      end
    end

    if (chk_rel_valid) begin
      int t;
      int s;
      t = int'(chk_rel.thread);
      s = int'(chk_rel.sem);
      if (!chk_rel_match || ended_now[t]) begin
        exp_err1_valid = 1'b1;
        exp_err1 = make_event(ERR_SEM_STALE, t, s);
      end else if (chk_rel.op == SEM_RELEASE) begin
        if (s == parity_sem) begin
          // dropped without a log
        end else if (owner[s] == t) begin
          owner[s] = -1;
          free_since[s] = cycle;
        end else begin
          bit pending_here;
          pending_here = pend[t] >= 0 && rq[pend[t]].sem == s && maybe_decided(pend[t], cycle);
          if (pending_here) begin
            fail($sformatf("release of sem %0d by thread %0d is ambiguous", s, t));
          end
          exp_err1_valid = 1'b1;
          exp_err1 = make_event(ERR_SEM_REQUEST, t, s);
        end
      end else if (skip_now) begin
        exp_pass_valid = 1'b1;
        exp_pass_thread = t;
        skipped[t] = 1'b1;

        // No skip is taken while a request of its thread waits in the check register, so a
        // request that waited has had its final check and is pending like any other
        if (rel_pend >= 0) begin
          int id;
          id = rel_pend;
          if (rq[id].state == RQ_WAIT
              || (rq[id].state == RQ_JOIN && rq[id].turn_at != NEVER
                  && rq[id].turn_at >= cycle - 2)) begin
            if (rq[id].state == RQ_JOIN) begin
              leave_queue(id);
            end
            rq[id].state = RQ_OWED;
            rq[id].owed = GNT_ERR_REQUEST;
            exp_err1_valid = 1'b1;
            exp_err1 = make_event(ERR_SEM_REQUEST, t, rq[id].sem);
          end else if (rq[id].state == RQ_JOIN && rq[id].hi == NEVER) begin
            exp_err1_valid = 1'b1;
            exp_err1_optional = 1'b1;
            exp_err1_id = id;
            exp_err1 = make_event(ERR_SEM_REQUEST, t, rq[id].sem);
          end
        end
      end
    end
  endfunction

  function automatic bit take_report(int t, int s, int except);
    foreach (optional_ids[i]) begin
      int o;
      o = optional_ids[i];
      if (o != except && rq[o].thread == t && rq[o].sem == s && rq[o].owed == GNT_OK
          && rq[o].end_kind != END_COMPLETE && rq[o].reported && !rq[o].seen) begin
        rq[o].reported = 1'b0;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A grant taken on the channel
  function automatic void observe_grant(sem_gnt_t g);
    int t;
    int s;
    int id;
    t = int'(g.thread);
    s = int'(g.sem);
    grant_log.push_back(make_grant(t, g.seq, s, g.status));

    // a grant whose sequence number failed parity answers the pending request, and its semaphore
    // stays free
    if (g.status == GNT_ERR_PARITY && seq_flipped[t]) begin
      id = pend[t];
      seq_flipped[t] = 1'b0;
      grants_err++;
      if (id >= 0 && rq[id].seq == g.seq && rq[id].sem == s
          && (rq[id].state == RQ_JOIN || rq[id].state == RQ_OWED)) begin
        if (rq[id].state == RQ_JOIN) begin
          expect_true(
              owner[s] == -1, $sformatf(
              "parity grant of sem %0d to thread %0d while thread %0d owns it", s, t, owner[s]));
          leave_queue(id);
        end
        check_after_errors(id);
        rq[id].state = RQ_GRANTED;
        pend[t] = -1;
        exp_reports.push_back(make_event(ERR_PARITY_SEM, 0, s));
        checks++;
        agent_granted(t, s, GNT_ERR_PARITY);
        return;
      end
      foreach (optional_ids[i]) begin
        int o;
        o = optional_ids[i];
        if (rq[o].thread == t && rq[o].seq == g.seq && rq[o].sem == s && rq[o].owed == GNT_OK
            && !rq[o].seen) begin
          // no automatic release or revoke may follow for this one
          rq[o].seen = 1'b1;
          rq[o].reported = 1'b1;
          exp_reports.push_back(make_event(ERR_PARITY_SEM, 0, s));
          checks++;
          return;
        end
      end
      fail($sformatf("parity grant of sem %0d to thread %0d without its request", s, t));
      return;
    end

    if (g.status == GNT_OK) begin
      grants_ok++;
      id = -1;
      for (int i = 0; i < waiters[s].size(); i++) begin
        int w;
        w = waiters[s][i];
        if (rq[w].thread == t && rq[w].seq == g.seq) begin
          id = w;
        end
      end
      if (id >= 0) begin
        expect_true(owner[s] == -1, $sformatf(
                    "grant of sem %0d to thread %0d while thread %0d owns it", s, t, owner[s]));
        expect_true(!has_definite_predecessor(id), $sformatf(
                    "grant of sem %0d to thread %0d overtakes an earlier waiter", s, t));
        if (rq[id].ordered) begin
          check_ordered(id);
        end
        check_after_errors(id);
        leave_queue(id);
        rq[id].state = RQ_GRANTED;
        owner[s] = t;
        free_since[s] = NEVER;
        if (pend[t] == id) begin
          pend[t] = -1;
        end
        agent_granted(t, s, GNT_OK);
        return;
      end
      foreach (optional_ids[i]) begin
        int o;
        o = optional_ids[i];
        if (rq[o].thread == t && rq[o].seq == g.seq && rq[o].sem == s && rq[o].owed == GNT_OK
            && !rq[o].seen) begin
          rq[o].seen = 1'b1;
          if (rq[o].end_kind == END_COMPLETE) begin
            exp_auto_release++;
          end else if (!rq[o].reported) begin
            // A revoke entry already taken for an earlier packet of the thread that was never
            // granted belongs to this grant instead.
            rq[o].reported = 1'b1;
            if (!take_report(t, s, o)) begin
              exp_reports.push_back(make_event(ERR_SEM_REVOKE, t, s));
            end
          end
          return;
        end
      end
      fail($sformatf("unexpected grant of sem %0d to thread %0d seq %08x", s, t, g.seq));
      return;
    end

    grants_err++;
    // Error grants of rejected requests leave in request order per thread. One that waits for
    // the first request of its thread leaves after the answer to it, and later error grants may
    // pass it.
    foreach (exp_fifo[i]) begin
      if (exp_fifo[i].thread == t) begin
        if (exp_fifo[i].seq == g.seq && exp_fifo[i].sem == s && exp_fifo[i].status == g.status
            && !(exp_fifo_behind[i] >= 0 && pend[t] == exp_fifo_behind[i])) begin
          if (exp_fifo_behind[i] >= 0) begin
            held_done[t] = cycle;
          end
          exp_fifo.delete(i);
          exp_fifo_behind.delete(i);
          exp_fifo_number.delete(i);
          checks++;
          return;
        end
        if (exp_fifo_behind[i] < 0) begin
          break;
        end
      end
    end
    id = pend[t];
    if (id >= 0 && rq[id].state == RQ_OWED && rq[id].seq == g.seq && rq[id].sem == s
        && rq[id].owed == g.status) begin
      check_after_errors(id);
      rq[id].state = RQ_GRANTED;
      pend[t] = -1;
      checks++;
      agent_granted(t, s, g.status);
      return;
    end
    foreach (optional_ids[i]) begin
      int o;
      o = optional_ids[i];
      if (rq[o].thread == t && rq[o].seq == g.seq && rq[o].sem == s && rq[o].owed == g.status
          && !rq[o].seen) begin
        rq[o].seen = 1'b1;
        return;
      end
    end
    fail($sformatf(
         "unexpected grant %s of sem %0d to thread %0d seq %08x", g.status.name(), s, t, g.seq));
  endfunction

  // No ordered grant overtakes an older thread of its domain
  function automatic void check_ordered(int id);
    int t;
    int d;
    bit listed;
    t = rq[id].thread;
    d = thread_dom[t];
    // A thread that has ended left its domain list, and it joined with its turn
    listed = 1'b0;
    for (int i = 0; i < domain_list[d].size(); i++) begin
      listed |= domain_list[d][i] == t;
    end
    if (!listed) begin
      return;
    end
    for (int i = 0; i < domain_list[d].size(); i++) begin
      int o;
      o = domain_list[d][i];
      if (o == t) begin
        break;
      end
      expect_true(drv_passed[o], $sformatf(
                  "ordered grant to thread %0d before older thread %0d passed", t, o));
      if (pend[o] >= 0 && rq[pend[o]].ordered && rq[pend[o]].sem == rq[id].sem
          && (rq[pend[o]].state == RQ_WAIT || rq[pend[o]].state == RQ_JOIN)) begin
        fail($sformatf(
             "ordered grant of sem %0d to thread %0d overtakes older thread %0d", rq[id].sem, t, o
             ));
      end
    end
  endfunction

  // An event on an error slot that is not a request or release error
  function automatic void observe_report(err_event_t ev);
    foreach (exp_reports[i]) begin
      if (event_matches(ev, exp_reports[i])) begin
        exp_reports.delete(i);
        checks++;
        return;
      end
    end
    foreach (refusal_ids[i]) begin
      int o;
      o = refusal_ids[i];
      if (!refusal_logged[i]
          && event_matches(ev, make_event(ERR_SEM_REQUEST, rq[o].thread, rq[o].sem))) begin
        refusal_logged[i] = 1'b1;
        return;
      end
    end
    if (ev.kind == ERR_SEM_REVOKE) begin
      foreach (optional_ids[i]) begin
        int o;
        o = optional_ids[i];
        if (rq[o].thread == int'(ev.thread) && rq[o].sem == int'(ev.aux) && rq[o].owed == GNT_OK
            && rq[o].end_kind != END_COMPLETE && !rq[o].reported) begin
          rq[o].reported = 1'b1;
          return;
        end
      end
    end
    fail($sformatf("unexpected error event %s thread %0d aux %0d", ev.kind.name(), ev.thread, ev.aux
         ));
  endfunction

  // Output checks of the cycle against the expectations of the previous one
  function automatic void check_outputs();
    for (int i = 0; i < 2; i++) begin
      if (err[i].valid) begin
        event_log.push_back(make_event(err[i].kind, int'(err[i].thread), int'(err[i].aux)));
      end
    end

    // slot 0: request errors in their exact cycle
    if (exp_err0_valid) begin
      expect_true(event_matches(err[0], exp_err0), $sformatf(
                  "err_o[0] missing %s", event_text(exp_err0)));
    end else if (err[0].valid) begin
      observe_report(err[0]);
    end

    // slot 1: release and skip errors in their exact cycle
    if (exp_err1_valid && exp_err1_optional) begin
      if (event_matches(err[1], exp_err1)) begin
        int id;
        id = exp_err1_id;
        leave_queue(id);
        rq[id].state = RQ_OWED;
        rq[id].owed  = GNT_ERR_REQUEST;
      end else if (err[1].valid) begin
        observe_report(err[1]);
      end
    end else if (exp_err1_valid) begin
      expect_true(event_matches(err[1], exp_err1), $sformatf(
                  "err_o[1] missing %s", event_text(exp_err1)));
    end else if (err[1].valid) begin
      observe_report(err[1]);
    end

    expect_true(pass_valid == exp_pass_valid, $sformatf(
                "pass_valid_o is %0b, expected %0b", pass_valid, exp_pass_valid));
    if (pass_valid && exp_pass_valid) begin
      expect_true(int'(pass_thread) == exp_pass_thread, $sformatf(
                  "pass_thread_o %0d, expected %0d", pass_thread, exp_pass_thread));
      pass_seen(exp_pass_thread);
    end
    expect_true(grant_count == exp_grant_count, "grant_count_o does not follow the OK grants");
    if (auto_release_count) begin
      seen_auto_release++;
    end
    exp_err0_valid = 1'b0;
    exp_err1_valid = 1'b0;
    exp_err1_optional = 1'b0;
    exp_pass_valid = 1'b0;
  endfunction

  // Progress: a free semaphore whose head surely joined is granted in bounded time
  function automatic void check_progress();
    for (int s = 0; s < NS; s++) begin
      if (owner[s] != -1 || waiters[s].size() == 0) begin
        free_since[s] = NEVER;
      end else if (free_since[s] != NEVER && cycle - free_since[s] > LIVE_LIMIT) begin
        fail($sformatf(
             "sem %0d free with %0d waiters since cycle %0d", s, waiters[s].size(), free_since[s]));
        for (int i = 0; i < waiters[s].size(); i++) begin
          int w;
          w = waiters[s][i];
          $display(
              "  waiter thread %0d ordered %0d lo %0d hi %0d turn %0d running %0d pend %0d linked %0d",
              rq[w].thread, rq[w].ordered, rq[w].lo, rq[w].hi, rq[w].turn_at,
              drv_running[rq[w].thread], dut.pend[rq[w].thread], dut.linked[rq[w].thread]);
        end
        free_since[s] = NEVER;
      end else if (owner[s] == -1 && waiters[s].size() > 0 && free_since[s] == NEVER) begin
        free_since[s] = cycle;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Threads, domains and stimulus
  // ---------------------------------------------------------------------------------------------

  // Test settings
  int          cfg_sems         [        $];
  int          cfg_domains;
  int          cfg_dispatch;
  int          cfg_max_threads;
  int          cfg_actions;
  int          cfg_ordered;
  int          cfg_hold;
  int          cfg_cool;
  int          cfg_skip;
  int          cfg_keep;
  int          cfg_expire;
  int          cfg_revoke;
  int          cfg_wdog;
  int          cfg_stale;
  int          cfg_not_held;
  int          cfg_after_pass;
  int          cfg_parity;
  int          cfg_backpressure;
  int          cfg_msg_gap;
  int          cfg_free_delay;
  bit          cfg_lifo;
  bit          cfg_early_end;
  bit          cfg_agents;

  // Agents
  int          ag_state         [       NT];
  int          ag_actions       [       NT];
  int          ag_cool          [       NT];
  int          ag_wait_sem      [       NT];
  bit          ag_skip_sent     [       NT];
  bit          ag_held          [       NT] [NS];
  longint      ag_release       [       NT] [NS];
  int          taken            [       NT];

  // Channel queues
  sem_req_t    req_queue        [        $];
  sem_rel_t    rel_queue        [        $];
  thread_end_t end_queue        [END_SLOTS] [ $];

  function automatic void config_default();
    cfg_sems.delete();
    for (int i = 0; i < 4; i++) begin
      cfg_sems.push_back(sm(i * 17 + 3));
    end
    cfg_domains = 3;
    cfg_dispatch = 300;
    cfg_max_threads = 40;
    cfg_actions = 4;
    cfg_ordered = 500;
    cfg_hold = 12;
    cfg_cool = 6;
    cfg_skip = 700;
    cfg_keep = 150;
    cfg_expire = 0;
    cfg_revoke = 0;
    cfg_wdog = 4000;
    cfg_stale = 0;
    cfg_not_held = 0;
    cfg_after_pass = 0;
    cfg_parity = 0;
    cfg_backpressure = 0;
    cfg_msg_gap = 0;
    cfg_free_delay = 6;
    cfg_lifo = 1'b0;
    cfg_early_end = 1'b0;
    cfg_agents = 1'b0;
  endfunction

  function automatic void agents_reset();
    for (int t = 0; t < NT; t++) begin
      ag_state[t] = AG_OFF;
      ag_actions[t] = 0;
      ag_cool[t] = 0;
      ag_wait_sem[t] = -1;
      ag_skip_sent[t] = 1'b0;
      for (int s = 0; s < NS; s++) begin
        ag_held[t][s] = 1'b0;
        ag_release[t][s] = NEVER;
      end
    end
    req_queue.delete();
    rel_queue.delete();
    for (int i = 0; i < END_SLOTS; i++) begin
      end_queue[i].delete();
    end
  endfunction

  function automatic void agent_granted(int t, int s, gnt_status_e status);
    if (ag_state[t] == AG_WAIT && ag_wait_sem[t] == s) begin
      ag_state[t] = AG_IDLE;
      ag_cool[t] = below(cfg_cool + 1);
      ag_wait_sem[t] = -1;
      if (status == GNT_OK) begin
        ag_held[t][s] = 1'b1;
        ag_release[t][s] = cycle + 1 + longint'(below(cfg_hold + 1));
      end
    end
  endfunction

  function automatic void pass_seen(int t);
    if (drv_running[t] && passed_due[t] == NEVER && !drv_passed[t]) begin
      passed_due[t] = cycle + 1 + longint'(below(3));
    end
  endfunction

  function automatic void dispatch(int t, int d);
    drv_running[t] = 1'b1;
    drv_turn[t] = 1'b0;
    drv_passed[t] = 1'b0;
    passed_due[t] = NEVER;
    running_due[t] = NEVER;
    end_sent[t] = 1'b0;
    thread_seq[t] = seq_counter;
    drv_stamp[t] = seq_counter[STAMP_W-1:0];
    seq_counter++;
    thread_dom[t] = d;
    born[t] = cycle;
    free_due[t] = NEVER;
    taken[t] = 0;
    domain_list[d].push_back(t);
    for (int i = 0; i < free_pool.size(); i++) begin
      if (free_pool[i] == t) begin
        free_pool.delete(i);
        break;
      end
    end
    ag_skip_sent[t] = 1'b0;
    for (int s = 0; s < NS; s++) begin
      ag_held[t][s] = 1'b0;
      ag_release[t][s] = NEVER;
    end
    ag_wait_sem[t] = -1;
    if (cfg_agents) begin
      ag_state[t] = AG_IDLE;
      ag_actions[t] = 1 + below(cfg_actions);
      ag_cool[t] = below(cfg_cool + 1);
    end else begin
      ag_state[t] = AG_OFF;
    end
  endfunction

  function automatic int port_slot(int t);
    return (t <= PORT0_LAST) ? 0 : 1;
  endfunction

  function automatic void end_thread(int t, end_kind_e kind);
    thread_end_t ending;
    int slot;
    if (end_sent[t] || !drv_running[t]) begin
      return;
    end
    end_sent[t]   = 1'b1;
    ag_state[t]   = AG_DONE;
    ending.valid  = 1'b1;
    ending.kind   = kind;
    ending.thread = thread_t'(t);
    case (kind)
      END_COMPLETE: slot = port_slot(t);
      END_EXPIRE: slot = 2;
      default: slot = 3;
    endcase
    end_queue[slot].push_back(ending);
  endfunction

  function automatic void send_req(int t, seq_t seq, int s, sem_mode_e mode);
    sem_req_t m;
    m.thread = thread_t'(t);
    m.seq = seq;
    m.sem = sem_t'(s);
    m.mode = mode;
    req_queue.push_back(m);
  endfunction

  function automatic void send_rel(int t, seq_t seq, int s, sem_op_e op);
    sem_rel_t m;
    m.thread = thread_t'(t);
    m.seq = seq;
    m.sem = sem_t'(s);
    m.op = op;
    rel_queue.push_back(m);
  endfunction

  function automatic int pick_sem(int t);
    int tries;
    tries = 0;
    while (tries < 8) begin
      int s;
      s = cfg_sems[below(cfg_sems.size())];
      if (!ag_held[t][s]) begin
        return s;
      end
      tries++;
    end
    return -1;
  endfunction

  // One agent step per running thread
  function automatic void agents_step();
    for (int t = 0; t < NT; t++) begin
      if (ag_state[t] == AG_OFF || ag_state[t] == AG_DONE || !drv_running[t]) begin
        continue;
      end

      // watchdog and random hangs
      if (cycle - born[t] > longint'(cfg_wdog) || chance(cfg_expire)) begin
        end_thread(t, END_EXPIRE);
        continue;
      end
      if (chance(cfg_revoke)) begin
        end_thread(t, END_REVOKE);
        continue;
      end

      // releases when their time has come
      foreach (cfg_sems[i]) begin
        int s;
        s = cfg_sems[i];
        if (ag_held[t][s] && ag_release[t][s] <= cycle) begin
          ag_held[t][s] = 1'b0;
          ag_release[t][s] = NEVER;
          send_rel(t, thread_seq[t], s, SEM_RELEASE);
        end
      end

      if (ag_state[t] != AG_IDLE) begin
        continue;
      end
      if (ag_cool[t] > 0) begin
        ag_cool[t]--;
        continue;
      end
      if (req_queue.size() > 2 || rel_queue.size() > 4) begin
        continue;
      end

      if (ag_actions[t] > 0) begin
        int s;
        s = pick_sem(t);
        if (s >= 0) begin
          bit ordered;
          ordered = !ag_skip_sent[t] && !drv_passed[t] && chance(cfg_ordered);
          send_req(t, thread_seq[t], s, ordered ? SEM_ORDERED : SEM_UNORDERED);
          ag_state[t] = AG_WAIT;
          ag_wait_sem[t] = s;
          ag_actions[t]--;
        end
      end else if (!ag_skip_sent[t] && chance(cfg_skip)) begin
        send_rel(t, thread_seq[t], 0, SEM_SKIP);
        ag_skip_sent[t] = 1'b1;
        ag_cool[t] = below(cfg_cool + 1);
      end else begin
        bit holding;
        holding = 1'b0;
        foreach (cfg_sems[i]) begin
          holding |= ag_held[t][cfg_sems[i]];
        end
        if (!holding || chance(cfg_keep)) begin
          end_thread(t, END_COMPLETE);
        end
      end
    end
  endfunction

  // Messages that break the rules, checked by the model like any other
  function automatic void inject_errors();
    if (chance(cfg_stale) && req_queue.size() < 2) begin
      int t;
      t = below(NT);
      send_req(t, drv_running[t] ? thread_seq[t] ^ (32'h1 << below(STAMP_W)) : rand32(),
               cfg_sems[below(cfg_sems.size())], chance(500) ? SEM_ORDERED : SEM_UNORDERED);
    end
    if (chance(cfg_stale) && rel_queue.size() < 2) begin
      int t;
      t = below(NT);
      send_rel(t, drv_running[t] ? thread_seq[t] ^ (32'h1 << below(STAMP_W)) : rand32(),
               cfg_sems[below(cfg_sems.size())], chance(300) ? SEM_SKIP : SEM_RELEASE);
    end
    if (chance(cfg_not_held) && rel_queue.size() < 2) begin
      int t;
      int s;
      t = below(NT);
      s = cfg_sems[below(cfg_sems.size())];
      if (ag_state[t] == AG_WAIT && ag_wait_sem[t] != s && owner[s] != t && !ag_held[t][s]) begin
        send_rel(t, thread_seq[t], s, SEM_RELEASE);
      end
    end
    if (chance(cfg_after_pass) && req_queue.size() < 2) begin
      int t;
      int s;
      t = below(NT);
      s = cfg_sems[below(cfg_sems.size())];
      if (ag_held[t][s] && ag_release[t][s] > cycle + 20 && drv_running[t]) begin
        send_req(t, thread_seq[t], s, chance(500) ? SEM_ORDERED : SEM_UNORDERED);
      end
    end
    if (chance(cfg_after_pass) && req_queue.size() < 2) begin
      int t;
      t = below(NT);
      if (ag_state[t] == AG_IDLE && drv_passed[t] && drv_running[t]) begin
        send_req(t, thread_seq[t], cfg_sems[below(cfg_sems.size())], SEM_ORDERED);
      end
    end
  endfunction

  // Parity flip on a semaphore whose outcome the model can tell exactly
  function automatic bit parity_safe(int s);
    if (owner[s] == -1 && waiters[s].size() > 0) begin
      return 1'b0;
    end
    foreach (optional_ids[i]) begin
      if (rq[optional_ids[i]].sem == s && !rq[optional_ids[i]].seen) begin
        return 1'b0;
      end
    end
    for (int i = 0; i < waiters[s].size(); i++) begin
      if (rq[waiters[s][i]].hi >= cycle) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void dispatch_step();
    if (cfg_agents && free_pool.size() > 0 && chance(cfg_dispatch)) begin
      int running;
      running = 0;
      for (int t = 0; t < NT; t++) begin
        running += drv_running[t];
      end
      if (running < cfg_max_threads) begin
        int t;
        t = cfg_lifo ? free_pool[free_pool.size()-1] : free_pool[below(free_pool.size())];
        dispatch(t, below(cfg_domains));
      end
    end
  endfunction

  // Turn and passed flags as a tracker would drive them
  function automatic void thread_flags_step();
    for (int t = 0; t < NT; t++) begin
      if (passed_due[t] <= cycle) begin
        drv_passed[t] = 1'b1;
        passed_due[t] = NEVER;
      end
      if (running_due[t] <= cycle) begin
        drv_running[t] = 1'b0;
        drv_turn[t] = 1'b0;
        drv_passed[t] = 1'b1;
        running_due[t] = NEVER;
      end
      if (free_due[t] <= cycle) begin
        free_due[t] = NEVER;
        free_pool.push_back(t);
      end
    end
    for (int d = 0; d < ND; d++) begin
      bit all_passed;
      all_passed = 1'b1;
      for (int i = 0; i < domain_list[d].size(); i++) begin
        int t;
        t = domain_list[d][i];
        if (all_passed && drv_running[t] && !drv_turn[t] && chance(600)) begin
          drv_turn[t] = 1'b1;
        end
        all_passed &= drv_passed[t];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clocked model and drivers
  // ---------------------------------------------------------------------------------------------

  bit model_on = 1'b0;
  bit req_taken = 1'b0;
  bit rel_taken = 1'b0;
  bit traffic_on = 1'b0;
  bit hold_grants = 1'b0;

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      cycle++;
      check_outputs();

      // grant taken in this cycle
      exp_grant_count = 1'b0;
      if (gnt_valid && gnt_ready) begin
        observe_grant(gnt_data);
        exp_grant_count = gnt_data.status == GNT_OK;
      end
      update_wait();

      // ends of the previous cycle, parity of this one, then the message checks
      parity_sem = parity_sem_next;
      parity_sem_next = -1;
      for (int t = 0; t < NT; t++) begin
        ended_now[t] = 1'b0;
      end
      for (int i = 0; i < END_SLOTS; i++) begin
        if (chk_end_valid[i]) begin
          apply_end(chk_end[i]);
          forget_seq_flip(int'(chk_end[i].thread));
        end
      end
      if (parity_sem >= 0) begin
        apply_parity(parity_sem);
      end
      observe_turns();
      check_messages();
      check_progress();

      // Both channels stay closed while a request surely waits in the check register. Each
      // wait is reported once.
      if (wait_sure && !wait_reported) begin
        expect_true(!(rel_valid && rel_ready), $sformatf(
                    "release of thread %0d taken while a request of thread %0d waited",
                    rel_data.thread,
                    wait_thread
                    ));
        expect_true(!rel_ready, $sformatf(
                    "sem_rel_ready_o high while a request of thread %0d waited", wait_thread));
        expect_true(!req_ready, $sformatf(
                    "sem_req_ready_o high while a request of thread %0d waited", wait_thread));
        wait_reported = rel_ready || req_ready;
      end

      // handshakes of this cycle, checked in the next
      req_taken = req_valid && req_ready;
      rel_taken = rel_valid && rel_ready;
      chk_req_valid = req_valid && req_ready;
      chk_req = req_data;
      chk_req_match = stamp_matches(int'(req_data.thread), req_data.seq);
      chk_req_turn = thr_turn[req_data.thread];
      chk_req_passed = thr_passed[req_data.thread];
      chk_rel_valid = rel_valid && rel_ready;
      chk_rel = rel_data;
      chk_rel_match = stamp_matches(int'(rel_data.thread), rel_data.seq);
      chk_rel_passed = thr_passed[rel_data.thread];
      for (int i = 0; i < END_SLOTS; i++) begin
        chk_end_valid[i] = thread_end[i].valid;
        chk_end[i] = thread_end[i];
      end
      if (!accept) begin
        expect_true(!req_ready && !rel_ready, "channel ready while accept_i is low");
      end
      expect_true(!(req_valid && req_ready && !accept), "request taken while accept_i is low");

      // threads react
      if (traffic_on) begin
        agents_step();
        inject_errors();
        dispatch_step();
      end
      thread_flags_step();
    end
  end

  // Inputs change after the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      req_taken = 1'b0;
      rel_taken = 1'b0;
      req_valid <= 1'b0;
      rel_valid <= 1'b0;
      gnt_ready <= 1'b0;
      for (int i = 0; i < END_SLOTS; i++) begin
        thread_end[i] <= '0;
      end
    end else begin
      // request channel, held until taken
      if (!req_valid || req_taken) begin
        if (req_queue.size() > 0 && chance(1000 - cfg_msg_gap)) begin
          req_data  <= req_queue.pop_front();
          req_valid <= 1'b1;
        end else begin
          req_valid <= 1'b0;
          req_data  <= sem_req_t'(rand32());
        end
      end

      // release channel
      if (!rel_valid || rel_taken) begin
        if (rel_queue.size() > 0 && chance(1000 - cfg_msg_gap)) begin
          rel_data  <= rel_queue.pop_front();
          rel_valid <= 1'b1;
        end else begin
          rel_valid <= 1'b0;
          rel_data  <= sem_rel_t'(rand32());
        end
      end

      // grant channel backpressure
      gnt_ready <= !hold_grants && !chance(cfg_backpressure);

      // thread ends, with running dropped in the end cycle or the one after
      for (int i = 0; i < END_SLOTS; i++) begin
        if (end_queue[i].size() > 0) begin
          thread_end_t ending;
          int t;
          ending = end_queue[i].pop_front();
          t = int'(ending.thread);
          thread_end[i] <= ending;
          if (cfg_early_end && chance(500)) begin
            drv_running[t] = 1'b0;
            drv_turn[t] = 1'b0;
            drv_passed[t] = 1'b1;
          end else begin
            running_due[t] = cycle + 1;
          end
          for (int k = 0; k < domain_list[thread_dom[t]].size(); k++) begin
            if (domain_list[thread_dom[t]][k] == t) begin
              domain_list[thread_dom[t]].delete(k);
              break;
            end
          end
          free_due[t] = cycle + 2 + longint'(below(cfg_free_delay + 1));
        end else begin
          thread_end[i] <= '0;
        end
      end

      // parity flips, seen by the unit in the next cycle
      if (cfg_parity > 0 && traffic_on && chance(cfg_parity)) begin
        int s;
        s = (chance(700) && cfg_sems.size() > 0) ? cfg_sems[below(cfg_sems.size())] : below(NS);
        if (parity_safe(s)) begin
          flip_parity(s, below($bits(dut.u_table.entry_q[0])));
        end
      end
    end

    for (int t = 0; t < NT; t++) begin
      thr_running[t] <= drv_running[t];
      thr_turn[t] <= drv_turn[t] && drv_running[t];
      thr_passed[t] <= drv_passed[t];
      thr_stamp[t] <= drv_stamp[t];
    end
  end

  // Break the parity of a thread's stored sequence number, leaving its value intact
  function automatic void flip_seq_parity(int t);
    dut.u_grant.u_seq_ram.mem[t][SEQ_W] = !dut.u_grant.u_seq_ram.mem[t][SEQ_W];
    seq_flipped[t] = 1'b1;
  endfunction

  // Flip one stored bit of a semaphore entry for the next cycle
  function automatic void flip_parity(int s, int position);
    position = position % $bits(dut.u_table.entry_q[0]);
    dut.u_table.entry_q[s][position] = !dut.u_table.entry_q[s][position];
    parity_sem_next = s;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test sequencing
  // ---------------------------------------------------------------------------------------------

  task automatic step(int count = 1);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic reset_unit(int hold_accept);
    model_on = 1'b0;
    traffic_on = 1'b0;
    rst_n = 1'b0;
    accept = 1'b0;
    model_reset();
    agents_reset();
    seq_counter = 32'h0003_ff00 + (rand32() & 32'hffff_0000);
    step(3);
    rst_n = 1'b1;
    model_on = 1'b1;
    step(hold_accept);
    accept = 1'b1;
  endtask

  task automatic start_test(string name);
    test_name   = name;
    test_errors = 0;
    config_default();
    reset_unit(2);
  endtask

  // Stop traffic, end every thread and let the unit drain
  task automatic drain();
    traffic_on = 1'b0;
    hold_grants = 1'b0;
    cfg_backpressure = 0;
    step(20);
    for (int t = 0; t < NT; t++) begin
      if (drv_running[t]) begin
        end_thread(t, END_COMPLETE);
      end
    end
    step(200);
    while (req_queue.size() > 0 || rel_queue.size() > 0) begin
      step(50);
    end
    step(400);
  endtask

  task automatic finish_test();
    drain();
    expect_true(exp_fifo.size() == 0, $sformatf("%0d error grants never came", exp_fifo.size()));
    foreach (exp_fifo[i]) begin
      if (i < 4) begin
        fail($sformatf(
             "missing %s grant to thread %0d", exp_fifo[i].status.name(), exp_fifo[i].thread));
      end
    end
    expect_true(exp_reports.size() == 0, $sformatf("%0d error events never came", exp_reports.size()
                ));
    foreach (exp_reports[i]) begin
      if (i < 4) begin
        fail($sformatf("missing event %s", event_text(exp_reports[i])));
      end
    end
    foreach (refusal_ids[i]) begin
      int o;
      o = refusal_ids[i];
      expect_true(rq[o].seen == refusal_logged[i], $sformatf(
                  "request of ended thread %0d for sem %0d: error grant %0s, event %0s",
                  rq[o].thread,
                  rq[o].sem,
                  rq[o].seen ? "taken" : "missing",
                  refusal_logged[i] ? "logged" : "missing"
                  ));
    end
    foreach (optional_ids[i]) begin
      int o;
      o = optional_ids[i];
      if (rq[o].reported && !rq[o].seen) begin
        fail($sformatf(
             "revoke of sem %0d logged for thread %0d without its grant", rq[o].sem, rq[o].thread));
      end
    end
    for (int t = 0; t < NT; t++) begin
      if (pend[t] >= 0) begin
        fail($sformatf("thread %0d still has a pending request", t));
      end
    end
    for (int s = 0; s < NS; s++) begin
      expect_true(waiters[s].size() == 0, $sformatf("sem %0d still has waiters", s));
    end
    expect_true(seen_auto_release == exp_auto_release, $sformatf(
                "%0d automatic releases counted, expected %0d", seen_auto_release, exp_auto_release
                ));
    expect_true(!gnt_valid, "grant still valid after the drain");
    $display("tb_sem: test %s: %0d OK grants, %0d error grants, %0d automatic releases", test_name,
             grants_ok, grants_err, seen_auto_release);
    if (test_errors == 0) begin
      tests_passed++;
      $display("tb_sem: test %s passed at cycle %0d", test_name, cycle);
    end else begin
      tests_failed++;
      $display("tb_sem: test %s FAILED with %0d errors", test_name, test_errors);
    end
  endtask

  // Waits for the next grant of the current packet of a thread, up to a limit

  task automatic wait_grant(int t, output gnt_status_e status);
    for (int n = 0; n < 400; n++) begin
      int k;
      k = 0;
      foreach (grant_log[i]) begin
        if (grant_log[i].thread == t && grant_log[i].seq == thread_seq[t]) begin
          if (k == taken[t]) begin
            status = grant_log[i].status;
            taken[t]++;
            return;
          end
          k++;
        end
      end
      step();
    end
    fail($sformatf("no grant for thread %0d", t));
    status = GNT_ERR_THREAD;
  endtask

  function automatic void expect_order(int sem, int order[$]);
    int seen[$];
    foreach (grant_log[i]) begin
      if (grant_log[i].sem == sem && grant_log[i].status == GNT_OK) begin
        seen.push_back(grant_log[i].thread);
      end
    end
    expect_true(seen.size() == order.size(), $sformatf(
                "sem %0d: %0d grants, expected %0d", sem, seen.size(), order.size()));
    foreach (order[i]) begin
      if (i < seen.size()) begin
        expect_true(seen[i] == order[i], $sformatf(
                    "sem %0d grant %0d went to thread %0d, expected %0d", sem, i, seen[i], order[i]
                    ));
      end
    end
  endfunction

  function automatic void expect_thread_order(int t, gnt_status_e order[$]);
    gnt_status_e seen[$];
    foreach (grant_log[i]) begin
      if (grant_log[i].thread == t && grant_log[i].seq == thread_seq[t]) begin
        seen.push_back(grant_log[i].status);
      end
    end
    expect_true(seen.size() == order.size(), $sformatf(
                "thread %0d: %0d grants, expected %0d", t, seen.size(), order.size()));
    foreach (order[i]) begin
      if (i < seen.size()) begin
        expect_true(seen[i] == order[i], $sformatf(
                    "thread %0d grant %0d is %s, expected %s", t, i, seen[i].name(), order[i].name()
                    ));
      end
    end
  endfunction

  function automatic int count_status(int t, gnt_status_e status);
    int n;
    n = 0;
    foreach (grant_log[i]) begin
      if (grant_log[i].thread == t && grant_log[i].status == status) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int count_events(err_kind_e kind, int t, int s);
    int n;
    n = 0;
    foreach (event_log[i]) begin
      n += event_log[i].kind == kind && event_log[i].thread == t && event_log[i].sem == s;
    end
    return n;
  endfunction

  // Directed tests name threads and semaphores of the full-size build, and a reduced build folds
  // them onto its own. The numbers are chosen to stay distinct after folding.
  function automatic int th(int n);
    return n % NT;
  endfunction

  function automatic int sm(int n);
    return n % NS;
  endfunction

  // Channels closed until the unit accepts, then a stale request in the first cycle
  task automatic test_accept();
    start_test("accept");
    accept = 1'b0;
    send_req(7, 32'h1234, 5, SEM_UNORDERED);
    send_rel(9, 32'h55, 5, SEM_SKIP);
    step(12);
    expect_true(req_queue.size() == 0 && rel_queue.size() == 0, "messages not presented");
    expect_true(req_valid && !req_ready && rel_valid && !rel_ready, "taken while accept_i low");
    accept = 1'b1;
    step(12);
    expect_true(count_status(7, GNT_ERR_THREAD) == 1, "stale request not answered");
    dispatch(4, 0);
    step(2);
    send_req(4, thread_seq[4], 5, SEM_UNORDERED);
    step(10);
    expect_order(5, '{4});
    send_rel(4, thread_seq[4], 5, SEM_RELEASE);
    step(4);
    finish_test();
  endtask

  // Unordered requests on one semaphore are granted in request order
  task automatic test_unordered_fifo();
    int order[$];
    start_test("unordered_fifo");
    for (int i = 0; i < 8; i++) begin
      dispatch(th(10 + 20 * i), i % 3);
    end
    step(3);
    send_req(th(10), thread_seq[th(10)], sm(9), SEM_UNORDERED);
    step(8);
    order = '{10, 150, 30, 130, 50, 110, 70, 90};
    foreach (order[i]) begin
      order[i] = th(order[i]);
    end
    for (int i = 1; i < order.size(); i++) begin
      send_req(order[i], thread_seq[order[i]], sm(9), SEM_UNORDERED);
    end
    step(30);
    foreach (order[i]) begin
      send_rel(order[i], thread_seq[order[i]], sm(9), SEM_RELEASE);
      step(6);
    end
    step(10);
    expect_order(sm(9), order);
    finish_test();
  endtask

  // Ordered requests are granted in dispatch order whatever the request order
  task automatic test_ordered_turn();
    int threads[$];
    int other;
    start_test("ordered_turn");
    threads = '{5, 9, 12, 200, 77};
    foreach (threads[i]) begin
      threads[i] = th(threads[i]);
      dispatch(threads[i], 1);
    end
    other = th(42);
    dispatch(other, 2);
    step(4);
    for (int i = threads.size() - 1; i >= 1; i--) begin
      send_req(threads[i], thread_seq[threads[i]], 3, SEM_ORDERED);
      step(2);
    end
    send_req(other, thread_seq[other], 3, SEM_ORDERED);
    step(20);
    expect_true(owner[3] == other, "domain 2 thread not granted first");
    send_rel(other, thread_seq[other], 3, SEM_RELEASE);
    send_req(threads[0], thread_seq[threads[0]], 3, SEM_ORDERED);
    step(20);
    foreach (threads[i]) begin
      gnt_status_e status;
      wait_grant(threads[i], status);
      expect_true(status == GNT_OK, $sformatf("thread %0d status %s", threads[i], status.name()));
      step(3);
      send_rel(threads[i], thread_seq[threads[i]], 3, SEM_RELEASE);
      step(2);
      send_rel(threads[i], thread_seq[threads[i]], 0, SEM_SKIP);
      step(6);
    end
    step(10);
    expect_order(3, '{other, threads[0], threads[1], threads[2], threads[3], threads[4]});
    finish_test();
  endtask

  // Several ordered semaphores while holding the turn, then the rules after passing
  task automatic test_request_errors();
    gnt_status_e status;
    start_test("request_errors");
    dispatch(20, 0);
    dispatch(21, 0);
    step(4);

    // the younger thread waits, a second request is rejected, a skip cancels the first
    send_req(21, thread_seq[21], 6, SEM_ORDERED);
    step(4);
    send_req(21, thread_seq[21], 7, SEM_UNORDERED);
    step(6);
    expect_true(count_status(21, GNT_ERR_REQUEST) == 1, "second request not rejected");
    send_rel(21, thread_seq[21], 0, SEM_SKIP);
    step(8);
    expect_true(count_status(21, GNT_ERR_REQUEST) == 2, "waiting request not cancelled by skip");

    // the older one takes two ordered semaphores in turn, releases, skips
    send_req(20, thread_seq[20], 6, SEM_ORDERED);
    wait_grant(20, status);
    expect_true(status == GNT_OK, "first ordered grant");
    send_rel(20, thread_seq[20], 6, SEM_RELEASE);
    step(3);
    send_req(20, thread_seq[20], sm(8), SEM_ORDERED);
    step(10);
    expect_true(count_status(20, GNT_OK) == 2, "second ordered grant");
    send_rel(20, thread_seq[20], sm(8), SEM_RELEASE);
    send_rel(20, thread_seq[20], 0, SEM_SKIP);
    step(8);

    // after passing, ordered is rejected and unordered allowed; a second skip is ignored
    send_req(20, thread_seq[20], 6, SEM_ORDERED);
    step(8);
    expect_true(count_status(20, GNT_ERR_REQUEST) == 1, "ordered request after passing");
    send_req(20, thread_seq[20], 6, SEM_UNORDERED);
    step(8);
    expect_true(count_status(20, GNT_OK) == 3, "unordered request after passing");
    send_rel(20, thread_seq[20], 0, SEM_SKIP);
    send_rel(20, thread_seq[20], 6, SEM_RELEASE);
    step(8);

    // two requests for one semaphore back to back, the second finds it pending or held
    send_req(20, thread_seq[20], sm(11), SEM_UNORDERED);
    send_req(20, thread_seq[20], sm(11), SEM_UNORDERED);
    step(10);
    expect_true(count_status(20, GNT_OK) == 4 && count_status(20, GNT_ERR_REQUEST) == 2,
                "request of a held semaphore");
    expect_true(owner[sm(11)] == 20 && waiters[sm(11)].size() == 0, "held semaphore changed");
    send_req(20, thread_seq[20], sm(11), SEM_UNORDERED);
    step(8);
    expect_true(count_status(20, GNT_ERR_REQUEST) == 3, "request of a held semaphore, later");

    // a request checked right behind a rejected one of its thread, for a free semaphore
    send_req(20, thread_seq[20], sm(11), SEM_UNORDERED);
    send_req(20, thread_seq[20], sm(12), SEM_UNORDERED);
    step(10);
    expect_true(count_status(20, GNT_ERR_REQUEST) == 4 && count_status(20, GNT_OK) == 5,
                "request right behind a rejected one");
    send_rel(20, thread_seq[20], sm(12), SEM_RELEASE);
    send_rel(20, thread_seq[20], sm(11), SEM_RELEASE);
    step(6);

    // an ordered request right behind a skip, before the tracker shows the thread passed
    dispatch(23, 5);
    step(3);
    send_rel(23, thread_seq[23], 0, SEM_SKIP);
    step(1);
    send_req(23, thread_seq[23], sm(10), SEM_ORDERED);
    step(10);
    expect_true(count_status(23, GNT_ERR_REQUEST) == 1, "ordered request one cycle after a skip");

    // skip and ordered request checked in one cycle: the skip comes first
    dispatch(22, 3);
    step(3);
    send_req(22, thread_seq[22], sm(10), SEM_ORDERED);
    send_rel(22, thread_seq[22], 0, SEM_SKIP);
    step(10);
    expect_true(count_status(22, GNT_ERR_REQUEST) + count_status(22, GNT_OK) == 1,
                "request with a skip in one cycle");
    send_rel(22, thread_seq[22], sm(10), SEM_RELEASE);
    step(6);
    finish_test();
  endtask

  // Grants to one thread leave in request order, also when the second request is rejected at once
  // while the grant of the first is still on its way. Another thread takes a semaphore just
  // before, so that the source arbiter favours the reject in the cycle where both compete.
  task automatic test_thread_order();
    int t;
    int other;
    start_test("thread_order");
    cfg_msg_gap = 0;
    for (int round = 0; round < 4; round++) begin
      t = th(40 + round);
      other = th(80 + round);
      dispatch(t, round);
      dispatch(other, round);
      step(3 + round % 2);

      // double request of one semaphore
      send_req(other, thread_seq[other], sm(50 + round), SEM_UNORDERED);
      step(8);
      send_req(t, thread_seq[t], sm(20 + round), SEM_UNORDERED);
      send_req(t, thread_seq[t], sm(20 + round), SEM_UNORDERED);
      step(12);
      expect_thread_order(t, '{GNT_OK, GNT_ERR_REQUEST});
      send_rel(t, thread_seq[t], sm(20 + round), SEM_RELEASE);
      send_rel(other, thread_seq[other], sm(50 + round), SEM_RELEASE);
      step(4);

      // after passing, a request and an ordered request right behind it
      send_rel(t, thread_seq[t], 0, SEM_SKIP);
      step(6);
      send_req(other, thread_seq[other], sm(50 + round), SEM_UNORDERED);
      step(8);
      send_req(t, thread_seq[t], sm(30 + round), SEM_UNORDERED);
      send_req(t, thread_seq[t], sm(30 + round), SEM_ORDERED);
      step(12);
      expect_thread_order(t, '{GNT_OK, GNT_ERR_REQUEST, GNT_OK, GNT_ERR_REQUEST});
      send_rel(t, thread_seq[t], sm(30 + round), SEM_RELEASE);
      send_rel(other, thread_seq[other], sm(50 + round), SEM_RELEASE);
      step(4);
    end
    finish_test();
  endtask

  // An error grant held for the first request of its thread holds back no error grant of another
  // thread, and an error grant never leaves behind the grant of a later request of its thread
  task automatic test_reject_order();
    gnt_status_e status;
    int holder;
    int first;
    int second;
    int i_error;
    int i_ok;
    start_test("reject_order");
    cfg_msg_gap = 0;
    holder = th(60);
    first = th(61);
    second = th(62);
    dispatch(holder, 0);
    dispatch(first, 1);
    dispatch(second, 2);
    step(4);
    send_req(holder, thread_seq[holder], sm(1), SEM_UNORDERED);
    wait_grant(holder, status);
    expect_true(status == GNT_OK, "holder not granted");
    step(4);

    // one request per cycle: a marked reject, then an unmarked one of another thread
    send_req(first, thread_seq[first], sm(1), SEM_UNORDERED);
    send_req(first, thread_seq[first], sm(1), SEM_UNORDERED);
    send_req(second, thread_seq[second], sm(2), SEM_UNORDERED);
    send_req(second, thread_seq[second], sm(3), SEM_UNORDERED);
    for (int n = 0; n < 40 && count_status(second, GNT_OK) == 0; n++) begin
      step();
    end
    expect_true(count_status(second, GNT_OK) == 1, "second thread not granted");
    step(5);
    send_rel(second, thread_seq[second], sm(2), SEM_RELEASE);
    step(1);
    send_req(second, thread_seq[second], sm(3), SEM_UNORDERED);
    step(20);
    expect_true(count_status(second, GNT_OK) == 2, "second thread not granted again");
    i_error = -1;
    i_ok = -1;
    foreach (grant_log[i]) begin
      if (grant_log[i].thread == second && grant_log[i].status == GNT_ERR_REQUEST && i_error < 0)
      begin
        i_error = i;
      end
      if (grant_log[i].thread == second && grant_log[i].status == GNT_OK && grant_log[i].sem == sm(
              3
          )) begin
        i_ok = i;
      end
    end
    expect_true(i_error >= 0 && i_ok >= 0 && i_error < i_ok,
                "error grant of the rejected request after the grant of a later request");
    expect_true(count_status(first, GNT_ERR_REQUEST) == 0, "marked error grant left early");

    // the holder lets go, and the first thread's grants follow in request order
    send_rel(holder, thread_seq[holder], sm(1), SEM_RELEASE);
    send_rel(second, thread_seq[second], sm(3), SEM_RELEASE);
    step(20);
    expect_thread_order(first, '{GNT_OK, GNT_ERR_REQUEST});
    send_rel(first, thread_seq[first], sm(1), SEM_RELEASE);
    step(6);
    finish_test();
  endtask

  // Error grants held for the first requests of their threads never close the request channel
  // to the thread that those requests wait for
  task automatic test_reject_progress();
    gnt_status_e status;
    int holder;
    int waiter[3];
    start_test("reject_progress");
    cfg_msg_gap = 0;
    holder = th(70);
    dispatch(holder, 0);
    for (int i = 0; i < 3; i++) begin
      waiter[i] = th(71 + i);
      dispatch(waiter[i], 1 + i);
    end
    step(4);
    send_req(holder, thread_seq[holder], sm(1), SEM_UNORDERED);
    wait_grant(holder, status);
    expect_true(status == GNT_OK, "holder not granted");
    for (int i = 0; i < 3; i++) begin
      send_req(waiter[i], thread_seq[waiter[i]], sm(1), SEM_UNORDERED);
      send_req(waiter[i], thread_seq[waiter[i]], sm(1), SEM_UNORDERED);
    end
    step(12);

    // nested locking: the holder asks for another semaphore before letting go of the first
    send_req(holder, thread_seq[holder], sm(2), SEM_UNORDERED);
    wait_grant(holder, status);
    expect_true(status == GNT_OK, "nested request of the holder not granted");
    send_rel(holder, thread_seq[holder], sm(2), SEM_RELEASE);
    send_rel(holder, thread_seq[holder], sm(1), SEM_RELEASE);
    for (int i = 0; i < 3; i++) begin
      wait_grant(waiter[i], status);
      send_rel(waiter[i], thread_seq[waiter[i]], sm(1), SEM_RELEASE);
    end
    step(20);
    for (int i = 0; i < 3; i++) begin
      expect_thread_order(waiter[i], '{GNT_OK, GNT_ERR_REQUEST});
    end
    finish_test();
  endtask

  // Nested locking while every waiter of the semaphore has a second request for it, four waiters
  // and then eight
  task automatic test_reject_nested();
    gnt_status_e status;
    int holder;
    int waiter[$];
    int count[2] = '{4, 8};
    start_test("reject_nested");
    cfg_msg_gap = 0;
    foreach (count[r]) begin
      holder = th(100 + 20 * r);
      waiter.delete();
      dispatch(holder, 0);
      for (int i = 0; i < count[r]; i++) begin
        waiter.push_back(th(101 + 20 * r + i));
        dispatch(waiter[i], 1 + i % 3);
      end
      step(4);
      send_req(holder, thread_seq[holder], sm(1), SEM_UNORDERED);
      wait_grant(holder, status);
      expect_true(status == GNT_OK, "holder not granted");
      foreach (waiter[i]) begin
        send_req(waiter[i], thread_seq[waiter[i]], sm(1), SEM_UNORDERED);
        send_req(waiter[i], thread_seq[waiter[i]], sm(1), SEM_UNORDERED);
      end
      step(8 + 2 * count[r]);
      foreach (waiter[i]) begin
        expect_true(count_status(waiter[i], GNT_ERR_REQUEST) == 0, $sformatf(
                    "error grant of thread %0d ahead of its first request", waiter[i]));
      end

      send_req(holder, thread_seq[holder], sm(2), SEM_UNORDERED);
      wait_grant(holder, status);
      expect_true(status == GNT_OK, $sformatf(
                  "nested request of the holder not granted with %0d waiters", count[r]));
      send_rel(holder, thread_seq[holder], sm(2), SEM_RELEASE);
      send_rel(holder, thread_seq[holder], sm(1), SEM_RELEASE);
      foreach (waiter[i]) begin
        wait_grant(waiter[i], status);
        expect_true(status == GNT_OK, $sformatf("waiter %0d not granted first", waiter[i]));
        wait_grant(waiter[i], status);
        expect_true(status == GNT_ERR_REQUEST, $sformatf(
                    "no error grant for the second request of waiter %0d", waiter[i]));
        send_rel(waiter[i], thread_seq[waiter[i]], sm(1), SEM_RELEASE);
      end
      step(20);
      expect_thread_order(holder, '{GNT_OK, GNT_OK});
      foreach (waiter[i]) begin
        expect_thread_order(waiter[i], '{GNT_OK, GNT_ERR_REQUEST});
      end
    end
    finish_test();
  endtask

  // Six held error grants of one thread, a request of the thread while they wait, and an end of
  // a thread that still has some
  task automatic test_reject_held();
    gnt_status_e status;
    int holder;
    int many;
    int ends;
    start_test("reject_held");
    cfg_msg_gap = 0;
    holder = th(140);
    many = th(141);
    ends = th(142);
    dispatch(holder, 0);
    dispatch(many, 1);
    dispatch(ends, 2);
    step(4);
    send_req(holder, thread_seq[holder], sm(5), SEM_UNORDERED);
    wait_grant(holder, status);
    expect_true(status == GNT_OK, "holder not granted");

    // six requests behind the first, then a request for another semaphore right after the answer
    for (int i = 0; i < 7; i++) begin
      send_req(many, thread_seq[many], sm(5), SEM_UNORDERED);
    end
    send_req(ends, thread_seq[ends], sm(5), SEM_UNORDERED);
    send_req(ends, thread_seq[ends], sm(5), SEM_UNORDERED);
    send_req(ends, thread_seq[ends], sm(5), SEM_UNORDERED);
    step(30);
    expect_true(count_status(many, GNT_ERR_REQUEST) == 0, "held error grant left early");
    end_thread(ends, END_EXPIRE);
    step(30);
    expect_true(count_status(ends, GNT_ERR_REQUEST) == 2,
                "held error grants of an ended thread not sent");
    send_rel(holder, thread_seq[holder], sm(5), SEM_RELEASE);
    wait_grant(many, status);
    expect_true(status == GNT_OK, "thread not granted first");
    send_req(many, thread_seq[many], sm(6), SEM_UNORDERED);
    for (int i = 0; i < 6; i++) begin
      wait_grant(many, status);
      expect_true(status == GNT_ERR_REQUEST, "error grant missing after the answer");
    end
    wait_grant(many, status);
    expect_true(status == GNT_OK, "request after the held error grants not granted");
    expect_thread_order(many,
                        '{
                            GNT_OK,
                            GNT_ERR_REQUEST,
                            GNT_ERR_REQUEST,
                            GNT_ERR_REQUEST,
                            GNT_ERR_REQUEST,
                            GNT_ERR_REQUEST,
                            GNT_ERR_REQUEST,
                            GNT_OK
                        });
    send_rel(many, thread_seq[many], sm(5), SEM_RELEASE);
    send_rel(many, thread_seq[many], sm(6), SEM_RELEASE);
    step(10);
    finish_test();
  endtask

  // Grants of the thread's current packet for one semaphore, in the order they were taken
  function automatic void grants_for(int t, int s, ref gnt_status_e seen[$]);
    seen.delete();
    foreach (grant_log[i]) begin
      if (grant_log[i].thread == t && grant_log[i].seq == thread_seq[t] && grant_log[i].sem == s)
      begin
        seen.push_back(grant_log[i].status);
      end
    end
  endfunction

  // Waits until fewer than two requests are queued for the channel, or fails
  task automatic await_req_room(output bit room);
    for (int n = 0; n < 500 && req_queue.size() > 1; n++) begin
      step();
    end
    room = req_queue.size() <= 1;
    if (!room) begin
      fail("request channel closed for 500 cycles");
    end
  endtask

  // Sends a request once fewer than two messages wait ahead of it, and returns the cycle in which
  // the channel took it
  task automatic send_req_timed(int t, int s, output longint queued_at, output longint taken_at);
    bit room;
    await_req_room(room);
    send_req(t, thread_seq[t], s, SEM_UNORDERED);
    queued_at = cycle;
    taken_at  = NEVER;
    for (int n = 0; n < 2000 && taken_at == NEVER; n++) begin
      step();
      if (req_taken && int'(chk_req.thread) == t && int'(chk_req.sem) == s) begin
        taken_at = cycle;
      end
    end
  endtask

  // Many second requests for the semaphore that a thread waits for, from several threads at
  // once, while the owner of that semaphore asks for another one before letting it go. The
  // second round holds the grant channel at random and lets one waiter expire with its error
  // grants still held.
  task automatic test_second_many();
    localparam int WAITERS = 6;
    localparam longint NESTED_BOUND = 16;
    gnt_status_e status;
    gnt_status_e seen[$];
    gnt_status_e want[$];
    int holder;
    int waiter[WAITERS];
    int seconds[WAITERS];
    int left[WAITERS];
    bit other[WAITERS];
    int sem_wait;
    int sem_nested;
    int sem_other;
    int pending;
    bit room;
    longint queued_at;
    longint taken_at;
    start_test("second_many");
    cfg_msg_gap = 0;
    sem_wait = sm(25);
    sem_nested = sm(26);
    sem_other = sm(27);
    for (int round = 0; round < 2; round++) begin
      cfg_backpressure = (round == 0) ? 0 : 300;
      holder = th(150 + 8 * round);
      dispatch(holder, 0);
      for (int i = 0; i < WAITERS; i++) begin
        waiter[i] = th(151 + 8 * round + i);
        dispatch(waiter[i], 1 + i % 3);
        seconds[i] = 4 + below(37);
        left[i] = seconds[i];
        other[i] = chance(400);
      end
      step(4);
      send_req(holder, thread_seq[holder], sem_wait, SEM_UNORDERED);
      wait_grant(holder, status);
      expect_true(status == GNT_OK, "holder not granted");
      foreach (waiter[i]) begin
        send_req(waiter[i], thread_seq[waiter[i]], sem_wait, SEM_UNORDERED);
      end
      step(12);

      // second requests in random thread order, with a request for a free semaphore from some
      pending = 0;
      foreach (seconds[i]) begin
        pending += seconds[i];
      end
      while (pending > 0) begin
        int i;
        i = below(WAITERS);
        if (left[i] == 0) begin
          continue;
        end
        await_req_room(room);
        if (!room) begin
          break;
        end
        send_req(waiter[i], thread_seq[waiter[i]], sem_wait, SEM_UNORDERED);
        left[i]--;
        pending--;
        if (other[i] && left[i] == seconds[i] / 2) begin
          send_req(waiter[i], thread_seq[waiter[i]], sem_other, SEM_UNORDERED);
        end
      end
      foreach (waiter[i]) begin
        grants_for(waiter[i], sem_wait, seen);
        expect_true(seen.size() == 0, $sformatf(
                    "thread %0d has a grant before its first request is answered", waiter[i]));
      end

      // the owner's nested request goes through while the error grants are held
      send_req_timed(holder, sem_nested, queued_at, taken_at);
      expect_true(taken_at - queued_at <= NESTED_BOUND, $sformatf(
                  "nested request of the owner taken after %0d cycles", taken_at - queued_at));
      if (round == 1) begin
        end_thread(waiter[WAITERS-1], END_EXPIRE);
      end
      for (int n = 0; n < 200 && count_status(holder, GNT_OK) < 2; n++) begin
        step();
      end
      expect_true(count_status(holder, GNT_OK) == 2, "nested request of the owner not granted");
      send_rel(holder, thread_seq[holder], sem_nested, SEM_RELEASE);
      send_rel(holder, thread_seq[holder], sem_wait, SEM_RELEASE);

      // the waiters take the semaphore in turn, each followed by its held error grants
      foreach (waiter[i]) begin
        if (round == 1 && i == WAITERS - 1) begin
          continue;
        end
        for (int n = 0; n < 400 && count_status(waiter[i], GNT_OK) == 0; n++) begin
          step();
        end
        expect_true(count_status(waiter[i], GNT_OK) == 1, $sformatf(
                    "waiter %0d not granted", waiter[i]));
        step(1 + below(4));
        send_rel(waiter[i], thread_seq[waiter[i]], sem_wait, SEM_RELEASE);
      end
      for (int n = 0; n < 3000 && exp_fifo.size() > 0; n++) begin
        step();
      end
      step(20);
      foreach (waiter[i]) begin
        want.delete();
        if (!(round == 1 && i == WAITERS - 1)) begin
          want.push_back(GNT_OK);
        end
        for (int k = 0; k < seconds[i]; k++) begin
          want.push_back(GNT_ERR_REQUEST);
        end
        grants_for(waiter[i], sem_wait, seen);
        expect_true(seen == want, $sformatf(
                    "thread %0d: %0d grants for its semaphore, expected %0d in request order",
                    waiter[i],
                    seen.size(),
                    want.size()
                    ));
        grants_for(waiter[i], sem_other, seen);
        expect_true(seen.size() == int'(other[i]), $sformatf(
                    "thread %0d: %0d error grants for the other semaphore, expected %0d",
                    waiter[i],
                    seen.size(),
                    int'(other[i])
                    ));
      end
      foreach (waiter[i]) begin
        end_thread(waiter[i], END_COMPLETE);
      end
      end_thread(holder, END_COMPLETE);
      step(20);
    end
    finish_test();
  endtask

  // A grant from a queue whose thread still has an older error grant gives up its slot. The
  // grant channel is held while the error grants of other threads fill the output buffer, so the
  // source arbiter next favours the semaphore, and the thread's error grant and its new request
  // wait behind them.
  task automatic test_grant_waits();
    gnt_status_e seen[$];
    gnt_status_e want[$];
    int t;
    int given_up;
    start_test("grant_waits");
    cfg_msg_gap = 0;
    t = th(90);
    dispatch(t, 0);
    step(4);
    hold_grants = 1'b1;
    for (int i = 0; i < 4; i++) begin
      send_req(th(200 + i), 32'h0, sm(4), SEM_UNORDERED);
    end
    step(16);
    send_req(t, thread_seq[t] ^ 32'h1, sm(5), SEM_UNORDERED);
    send_req(t, thread_seq[t], sm(6), SEM_UNORDERED);
    step(16);
    expect_true(count_status(t, GNT_OK) == 0, "grant left while the channel was held");
    given_up = 0;
    hold_grants = 1'b0;
    for (int n = 0; n < 100 && count_status(t, GNT_OK) == 0; n++) begin
      step();
      if (dut.u_grant.grant_valid_q && dut.u_grant.grant_source_q[0] && dut.u_grant.head_gated)
      begin
        given_up++;
      end
    end
    expect_true(given_up > 0, "the semaphore grant never waited for the error grant");
    expect_true(count_status(t, GNT_ERR_THREAD) == 1 && count_status(t, GNT_OK) == 1,
                "thread not answered twice");
    seen.delete();
    foreach (grant_log[i]) begin
      if (grant_log[i].thread == t) begin
        seen.push_back(grant_log[i].status);
      end
    end
    want = '{GNT_ERR_THREAD, GNT_OK};
    expect_true(seen == want, "grants of the thread out of request order");
    send_rel(t, thread_seq[t], sm(6), SEM_RELEASE);
    step(6);
    finish_test();
  endtask

  // A request of a thread with held error grants waits in the check register, and an end of the
  // thread in that time cancels it without a grant. The grant channel is held so that some held
  // grants stay counted while the thread expires.
  task automatic test_held_end();
    localparam int SECONDS = 8;
    gnt_status_e status;
    gnt_status_e want[$];
    int holder;
    int waiter;
    int sem_held;
    int sem_late;
    start_test("held_end");
    cfg_msg_gap = 0;
    holder = th(170);
    waiter = th(171);
    sem_held = sm(28);
    sem_late = sm(29);
    dispatch(holder, 0);
    dispatch(waiter, 1);
    step(4);
    send_req(holder, thread_seq[holder], sem_held, SEM_UNORDERED);
    wait_grant(holder, status);
    expect_true(status == GNT_OK, "holder not granted");
    send_req(waiter, thread_seq[waiter], sem_held, SEM_UNORDERED);
    for (int i = 0; i < SECONDS; i++) begin
      send_req(waiter, thread_seq[waiter], sem_held, SEM_UNORDERED);
    end
    step(40);
    expect_true(count_status(waiter, GNT_ERR_REQUEST) == 0, "held error grant left early");

    // the answer is taken, then the channel closes and a new request waits behind the rest
    send_rel(holder, thread_seq[holder], sem_held, SEM_RELEASE);
    wait_grant(waiter, status);
    expect_true(status == GNT_OK, "waiter not granted first");
    hold_grants = 1'b1;
    send_req(waiter, thread_seq[waiter], sem_late, SEM_UNORDERED);
    step(12);
    expect_true(req_queue.size() == 0 && held_left(waiter) > OUT_GRANTS,
                "request not sent while the held error grants wait");
    end_thread(waiter, END_EXPIRE);
    step(12);
    hold_grants = 1'b0;
    for (int n = 0; n < 200 && held_left(waiter) > 0; n++) begin
      step();
    end
    step(20);

    want = '{GNT_OK};
    for (int i = 0; i < SECONDS; i++) begin
      want.push_back(GNT_ERR_REQUEST);
    end
    expect_thread_order(waiter, want);
    expect_true(count_events(ERR_SEM_THREAD, waiter, sem_late) == 0,
                "request of the ended thread logged as from a thread that is not running");
    expect_true(owner[sem_late] == -1 && !dut.u_table.entry_q[sem_late].owned,
                "request of the ended thread took its semaphore");
    step(10);
    finish_test();
  endtask

  // The waiter queues behind the holder with more second requests than the output buffer takes,
  // its GNT_OK is taken, and the grant channel is then held, so its held error grants stay in
  // the unit
  localparam int HELD_SECONDS = OUT_GRANTS + 4;

  task automatic held_setup(int holder, int waiter, int sem);
    gnt_status_e status;
    gnt_status_e seen[$];
    dispatch(holder, 0);
    dispatch(waiter, 1);
    step(4);
    send_req(holder, thread_seq[holder], sem, SEM_UNORDERED);
    wait_grant(holder, status);
    expect_true(status == GNT_OK, "holder not granted");
    send_req(waiter, thread_seq[waiter], sem, SEM_UNORDERED);
    for (int i = 0; i < HELD_SECONDS; i++) begin
      send_req(waiter, thread_seq[waiter], sem, SEM_UNORDERED);
    end
    step(40);
    grants_for(waiter, sem, seen);
    expect_true(seen.size() == 0, "grant left before the holder released");
    send_rel(holder, thread_seq[holder], sem, SEM_RELEASE);
    wait_grant(waiter, status);
    expect_true(status == GNT_OK, "waiter not granted first");
    hold_grants = 1'b1;
    step(4);
    expect_true(req_queue.size() == 0 && held_left(waiter) > OUT_GRANTS,
                "held error grants left while the grant channel was held");
  endtask

  // Request, release and end handshakes of one thread as the ports show them, and what the unit
  // did with its waiting request when the end or release was applied. Apart from the count of
  // cycles with the release channel open during the wait, these only check the stimulus. Cycles
  // are those of the unit, so a release taken in the final check cycle has watch_rel_at equal to
  // watch_final_at.
  localparam int END_BEFORE = 0;
  localparam int END_FIRST = 1;
  localparam int END_WAIT = 2;
  localparam int END_FINAL = 3;
  localparam int END_AFTER = 4;

  longint watch_req_at;
  longint watch_rel_at;
  longint watch_end_at;
  longint watch_final_at;
  longint watch_done_at;
  int     watch_end_phase;
  bit     watch_turn;
  bit     watch_passed;
  bit     watch_waited;
  bit     watch_owned_first;
  bit     watch_owned_final;
  int     watch_stall_ends;
  int     watch_check_ends;
  int     watch_first_rels;
  int     watch_held_rels;
  int     watch_open_rels;

  function automatic void watch_reset();
    watch_req_at = NEVER;
    watch_rel_at = NEVER;
    watch_end_at = NEVER;
    watch_final_at = NEVER;
    watch_done_at = NEVER;
    watch_end_phase = END_BEFORE;
    watch_turn = 1'b0;
    watch_passed = 1'b0;
    watch_waited = 1'b0;
    watch_owned_first = 1'b0;
    watch_owned_final = 1'b0;
    watch_stall_ends = 0;
    watch_check_ends = 0;
    watch_first_rels = 0;
    watch_held_rels = 0;
    watch_open_rels = 0;
  endfunction

  task automatic step_watch(int t, int count = 1);
    repeat (count) begin
      longint now;
      bit here;
      step();
      now = cycle + 1;
      if (req_taken && int'(chk_req.thread) == t) begin
        watch_req_at = cycle;
        watch_turn   = chk_req_turn;
        watch_passed = chk_req_passed;
      end
      if (rel_taken && int'(chk_rel.thread) == t) begin
        watch_rel_at = cycle;
      end
      for (int i = 0; i < END_SLOTS; i++) begin
        if (chk_end_valid[i] && int'(chk_end[i].thread) == t) begin
          watch_end_at = cycle;
        end
      end

      here = dut.req_valid_q && int'(dut.req_q.thread) == t;
      if (dut.ending[t]) begin
        if (here) begin
          watch_end_phase = (now == watch_req_at + 1) ? END_FIRST
              : dut.req_stall ? END_WAIT : END_FINAL;
        end else begin
          watch_end_phase = (watch_done_at < now) ? END_AFTER : END_BEFORE;
        end
      end
      if (here) begin
        bit rel_here;
        rel_here = dut.rel_valid_q && int'(dut.rel_thread_q) == t;
        if (dut.ending[t]) begin
          watch_stall_ends += dut.req_stall;
          watch_check_ends += !dut.req_stall && watch_waited;
        end
        if (rel_here && !watch_waited) begin
          watch_first_rels++;
        end
        if (dut.req_held_q && rel_ready) begin
          watch_open_rels++;
        end
        if (dut.req_stall && rel_valid && int'(rel_data.thread) == t) begin
          watch_held_rels++;
        end
        if (now == watch_req_at + 1) begin
          watch_owned_first = dut.req_sem_held && !dut.req_sem_fail;
        end
        if (!dut.req_stall) begin
          watch_done_at = now;
          if (watch_waited) begin
            watch_final_at = now;
            watch_owned_final = dut.req_sem_held;
          end
        end
        watch_waited |= dut.req_stall;
      end
    end
  endtask

  // A thread with held error grants requests another semaphore while the grant channel is held,
  // so the request waits in the check register, and the thread completes around the handshake.
  // For a handshake in cycle c the unit sees the end in c + offset. At offset 0 the thread
  // counted as ended at the handshake, so the request gets GNT_ERR_THREAD after the held grants.
  // From offset 1 on (completion in c - 1, c, c + 2 and c + 5) the request was pending when its
  // thread ended and is cancelled without a grant or an error event.
  task automatic test_held_end_offsets();
    int offsets[5] = '{0, 1, 2, 4, 7};
    start_test("held_end_offsets");
    cfg_msg_gap = 0;
    foreach (offsets[r]) begin
      int holder;
      int waiter;
      int sem_held;
      int sem_late;
      gnt_status_e seen[$];
      gnt_status_e want[$];
      holder = th(210 + 2 * r);
      waiter = th(211 + 2 * r);
      sem_held = sm(33);
      sem_late = sm(36);
      event_log.delete();
      held_setup(holder, waiter, sem_held);

      watch_reset();
      send_req(waiter, thread_seq[waiter], sem_late, SEM_UNORDERED);
      if (offsets[r] < 2) begin
        step_watch(waiter, offsets[r]);
      end else begin
        for (int n = 0; n < 20 && watch_req_at == NEVER; n++) begin
          step_watch(waiter);
        end
        step_watch(waiter, offsets[r] - 2);
      end
      end_thread(waiter, END_COMPLETE);
      step_watch(waiter, 16);
      expect_true(watch_end_at == watch_req_at + offsets[r], $sformatf(
                  "end seen %0d cycles after the handshake, expected %0d",
                  watch_end_at - watch_req_at,
                  offsets[r]
                  ));
      expect_true(watch_waited && watch_stall_ends == 1,
                  "end not applied while the request waited for the held error grants");

      hold_grants = 1'b0;
      for (int n = 0; n < 300 && held_left(waiter) > 0; n++) begin
        step_watch(waiter);
      end
      step_watch(waiter, 20);
      grants_for(waiter, sem_late, seen);
      want.delete();
      if (offsets[r] == 0) begin
        want.push_back(GNT_ERR_THREAD);
      end
      expect_true(seen == want, $sformatf(
                  "end at offset %0d: %0d grants for the waiting request, expected %0d",
                  offsets[r],
                  seen.size(),
                  want.size()
                  ));
      expect_true(count_events(ERR_SEM_THREAD, waiter, sem_late) == want.size(), $sformatf(
                  "end at offset %0d: %0d ERR_SEM_THREAD events, expected %0d",
                  offsets[r],
                  count_events(ERR_SEM_THREAD, waiter, sem_late),
                  want.size()
                  ));
      end_thread(holder, END_COMPLETE);
      step(20);
    end
    finish_test();
  endtask

  // As held_end_offsets, with the grant channel opened four cycles after the handshake and the
  // end swept over the cycles in which the held error grants leave. Wherever the end falls, the
  // request never gets GNT_ERR_THREAD. At least one end must be applied in the cycle that the
  // waiting request is checked at last, and that request is cancelled without a grant.
  task automatic test_held_end_check();
    localparam int DELAYS = 28;
    int hits;
    int waiting;
    int holder;
    int waiter;
    int sem_held;
    int sem_late;
    start_test("held_end_check");
    cfg_msg_gap = 0;
    holder = th(230);
    waiter = th(231);
    sem_held = sm(34);
    sem_late = sm(37);
    hits = 0;
    waiting = 0;
    for (int delay = 0; delay < DELAYS; delay++) begin
      gnt_status_e seen[$];
      bit rejected;
      event_log.delete();
      held_setup(holder, waiter, sem_held);

      watch_reset();
      send_req(waiter, thread_seq[waiter], sem_late, SEM_UNORDERED);
      for (int n = 0; n < 20 && watch_req_at == NEVER; n++) begin
        step_watch(waiter);
      end
      step_watch(waiter, 4);
      hold_grants = 1'b0;
      step_watch(waiter, delay);
      end_thread(waiter, (delay % 2 == 0) ? END_COMPLETE : END_EXPIRE);
      for (int n = 0; n < 300 && held_left(waiter) > 0; n++) begin
        step_watch(waiter);
      end
      step_watch(waiter, 30);
      expect_true(watch_waited, "request did not wait for the held error grants");

      grants_for(waiter, sem_late, seen);
      rejected = GNT_ERR_THREAD inside {seen}
          || count_events(ERR_SEM_THREAD, waiter, sem_late) > 0;
      expect_true(!rejected, $sformatf(
                  "end %0d cycles after the channel opened rejected the waiting request", delay));
      waiting += watch_stall_ends;
      if (watch_check_ends > 0) begin
        hits++;
        expect_true(seen.size() == 0, $sformatf(
                    "end in the last check cycle: %0d grants for the request", seen.size()));
      end
      end_thread(holder, END_COMPLETE);
      step(20);
    end
    $display("tb_sem: held_end_check: %0d ends, %0d while the request waited, %0d at its check",
             DELAYS, waiting, hits);
    expect_true(hits > 0, "no end met the last check of a waiting request");
    finish_test();
  endtask

  // A request that waits for the held error grants of its thread keeps the owner, skip and
  // passed checks of its first check cycle. No release or skip is taken before its final check,
  // and an end of its thread after the first check cycle cancels it, even if it was refused.
  localparam int JUDGE_RELEASE_WITH = 0;
  localparam int JUDGE_RELEASE_WAIT = 1;
  localparam int JUDGE_TURN_SKIP = 2;
  localparam int JUDGE_LATE_SKIP = 3;
  localparam int JUDGE_OWNED_END = 4;
  localparam int JUDGE_SKIP_END = 5;
  localparam int JUDGE_SKIPPED_END = 6;
  localparam int JUDGE_PASSED_END = 7;
  localparam int JUDGE_KINDS = 8;

  string judge_names[JUDGE_KINDS] = '{
      "release_with",
      "release_wait",
      "turn_skip",
      "late_skip",
      "owned_end",
      "skip_end",
      "skipped_end",
      "passed_end"
  };

  // Rounds of a kind that met the wait and the final check. A release or skip meets the wait if
  // it is offered while the request stalls, and the final check if it is taken in that cycle,
  // as soon as the channel opens. An end meets them if it is applied there. The release taken
  // with the request meets both once the request waited and its semaphore was free at the final
  // check, which is the cover point WaitingOwnerReleased.
  int judge_waited_hits;
  int judge_final_hits;

  function automatic bit judge_ends(int kind);
    return kind inside {JUDGE_OWNED_END, JUDGE_SKIP_END, JUDGE_SKIPPED_END, JUDGE_PASSED_END};
  endfunction

  // One round. The release, skip or end of the kind is offered at cycles after the request's
  // handshake while the grant channel is held, or, when swept, at cycles after the channel
  // opens four cycles after the handshake. The release of release_with goes with the request.
  task automatic judged_round(int kind, bit swept, int at);
    int holder;
    int waiter;
    int blocker;
    int sem_held;
    int sem_late;
    int sem;
    bit owned_kind;
    string label;
    gnt_status_e seen[$];
    gnt_status_e want[$];
    gnt_status_e answer[$];
    err_kind_e logged[2] = '{ERR_SEM_REQUEST, ERR_SEM_THREAD};
    gnt_status_e logged_for[2] = '{GNT_ERR_REQUEST, GNT_ERR_THREAD};
    holder = th(240);
    waiter = th(241);
    blocker = th(242);
    sem_held = sm(38);
    sem_late = sm(43);
    owned_kind = kind inside {JUDGE_RELEASE_WITH, JUDGE_RELEASE_WAIT, JUDGE_OWNED_END};
    sem = owned_kind ? sem_held : sem_late;
    label = $sformatf("%s, %0d cycles after the %s", judge_names[kind], at,
                      swept ? "channel opened" : "handshake");

    // an older thread of the domain that never passes keeps the turn from the waiter
    if (kind == JUDGE_LATE_SKIP) begin
      dispatch(blocker, 1);
    end
    held_setup(holder, waiter, sem_held);
    event_log.delete();
    watch_reset();

    // refusals made before the handshake
    if (kind == JUDGE_PASSED_END) begin
      send_rel(waiter, thread_seq[waiter], 0, SEM_SKIP);
      for (int n = 0; n < 20 && !thr_passed[waiter]; n++) begin
        step_watch(waiter);
      end
    end else if (kind == JUDGE_SKIPPED_END) begin
      send_rel(waiter, thread_seq[waiter], 0, SEM_SKIP);
      step_watch(waiter);
    end else if (kind == JUDGE_SKIP_END) begin
      send_rel(waiter, thread_seq[waiter], 0, SEM_SKIP);
    end else if (kind == JUDGE_RELEASE_WITH) begin
      send_rel(waiter, thread_seq[waiter], sem_held, SEM_RELEASE);
    end
    send_req(waiter, thread_seq[waiter], sem, owned_kind ? SEM_UNORDERED : SEM_ORDERED);

    // the release, skip or end, offered at the handshake plus the offset
    if (!swept && at < 2) begin
      step_watch(waiter, at);
    end else begin
      for (int n = 0; n < 20 && watch_req_at == NEVER; n++) begin
        step_watch(waiter);
      end
      if (swept) begin
        step_watch(waiter, 4);
        hold_grants = 1'b0;
        step_watch(waiter, at);
      end else begin
        step_watch(waiter, at - 2);
      end
    end
    case (kind)
      JUDGE_RELEASE_WITH: ;
      JUDGE_RELEASE_WAIT: send_rel(waiter, thread_seq[waiter], sem_held, SEM_RELEASE);
      JUDGE_TURN_SKIP, JUDGE_LATE_SKIP: send_rel(waiter, thread_seq[waiter], 0, SEM_SKIP);
      default: end_thread(waiter, (at % 2 == 0) ? END_COMPLETE : END_EXPIRE);
    endcase
    step_watch(waiter, 12);
    if (!swept) begin
      expect_true(watch_done_at == NEVER && held_left(waiter) > OUT_GRANTS, $sformatf(
                  "%s: request checked while the grant channel was held", label));
      hold_grants = 1'b0;
    end
    for (int n = 0; n < 300 && held_left(waiter) > 0; n++) begin
      step_watch(waiter);
    end
    step_watch(waiter, 30);

    // the stimulus
    expect_true(watch_waited && watch_final_at != NEVER, $sformatf(
                "%s: request did not wait for the held error grants", label));
    case (kind)
      JUDGE_RELEASE_WITH:
      expect_true(watch_rel_at == watch_req_at && watch_owned_first, $sformatf(
                  "%s: release not taken with the request of the owner", label));
      JUDGE_TURN_SKIP:
      expect_true(watch_turn && !watch_passed, $sformatf("%s: no turn at the handshake", label));
      JUDGE_LATE_SKIP:
      expect_true(!watch_turn && !watch_passed, $sformatf("%s: turn at the handshake", label));
      JUDGE_SKIP_END:
      expect_true(watch_first_rels == 1 && !watch_passed, $sformatf(
                  "%s: skip not checked with the request", label));
      JUDGE_SKIPPED_END:
      expect_true(watch_rel_at == watch_req_at - 1 && !watch_passed, $sformatf(
                  "%s: skip not taken in the cycle before the request", label));
      JUDGE_PASSED_END:
      expect_true(watch_passed, $sformatf("%s: thread not passed at the handshake", label));
      default: ;
    endcase
    if (judge_ends(kind)) begin
      expect_true(watch_end_phase != END_BEFORE, $sformatf(
                  "%s: end applied before the request was checked", label));
      if (!swept) begin
        expect_true(watch_end_at == watch_req_at + at
                    && watch_end_phase == ((at == 0) ? END_FIRST : END_WAIT), $sformatf(
                    "%s: end not applied at the offset while the request waited", label));
      end
      judge_waited_hits += watch_end_phase == END_WAIT;
      judge_final_hits += watch_end_phase == END_FINAL;
    end else if (kind == JUDGE_RELEASE_WITH) begin
      judge_waited_hits += watch_waited;
      judge_final_hits += watch_owned_first && !watch_owned_final;
    end else begin
      if (!swept) begin
        expect_true(watch_held_rels > 0, $sformatf(
                    "%s: message not offered while the request waited", label));
      end
      judge_waited_hits += watch_held_rels > 0;
      judge_final_hits += watch_rel_at == watch_final_at;
    end

    // no release is taken during the wait
    expect_true(watch_open_rels == 0, $sformatf(
                "%s: sem_rel_ready_o high in %0d cycles of the wait", label, watch_open_rels));
    if (kind inside {JUDGE_RELEASE_WAIT, JUDGE_TURN_SKIP, JUDGE_LATE_SKIP}) begin
      expect_true(watch_rel_at != NEVER && watch_rel_at >= watch_final_at, $sformatf(
                  "%s: message taken in cycle %0d, final check in cycle %0d",
                  label,
                  watch_rel_at,
                  watch_final_at
                  ));
    end

    // the answer to the request: an error grant for the owner's request and for an ordered one
    // that had no turn and was then cancelled by the skip, a grant for the ordered one with the
    // turn, and for a refused request by the phase of the end
    answer.delete();
    case (kind)
      JUDGE_TURN_SKIP: answer.push_back(GNT_OK);
      JUDGE_RELEASE_WITH, JUDGE_RELEASE_WAIT, JUDGE_LATE_SKIP: answer.push_back(GNT_ERR_REQUEST);
      default: begin
        if (watch_end_phase == END_FIRST) begin
          answer.push_back(GNT_ERR_THREAD);
        end else if (watch_end_phase == END_AFTER) begin
          answer.push_back(GNT_ERR_REQUEST);
        end
      end
    endcase

    // with the held error grants ahead of it when the semaphore is the held one
    want.delete();
    if (owned_kind) begin
      want.push_back(GNT_OK);
      for (int i = 0; i < HELD_SECONDS; i++) begin
        want.push_back(GNT_ERR_REQUEST);
      end
    end
    want = {want, answer};
    grants_for(waiter, sem, seen);
    expect_true(seen == want, $sformatf(
                "%s: grants for sem %0d are %s, expected %s",
                label,
                sem,
                status_text(seen),
                status_text(want)
                ));
    foreach (logged[i]) begin
      int n;
      n = count_events(logged[i], waiter, sem);
      expect_true(n == int'(answer.size() > 0 && answer[0] == logged_for[i]), $sformatf(
                  "%s: %0d %s events for the request", label, n, logged[i].name()));
    end
    if (kind inside {JUDGE_RELEASE_WITH, JUDGE_RELEASE_WAIT}) begin
      expect_true(owner[sem_held] == -1 && !dut.u_table.entry_q[sem_held].owned, $sformatf(
                  "%s: semaphore not free after the release", label));
    end

    end_thread(waiter, END_COMPLETE);
    end_thread(holder, END_COMPLETE);
    end_thread(blocker, END_COMPLETE);
    step(20);
  endtask

  function automatic string status_text(gnt_status_e list[$]);
    string text;
    text = "{";
    foreach (list[i]) begin
      text = {text, (i > 0) ? " " : "", list[i].name()};
    end
    return {text, "}"};
  endfunction

  // Every kind as a test of its own, with the grant channel held over a few offsets and then
  // swept over the cycles in which the held error grants leave. Some rounds of each kind must
  // meet the wait and some its final check. The release of release_with has no offset, so that
  // kind runs once.
  task automatic test_held_judged();
    localparam int FIRST_DELAY = 6;
    localparam int DELAYS = 16;
    int offsets[JUDGE_KINDS][$];
    int rounds;
    offsets[JUDGE_RELEASE_WITH] = '{0};
    offsets[JUDGE_RELEASE_WAIT] = '{1, 3, 6};
    offsets[JUDGE_TURN_SKIP] = '{1, 4};
    offsets[JUDGE_LATE_SKIP] = '{1, 5};
    offsets[JUDGE_OWNED_END] = '{0, 1, 2, 4, 7};
    offsets[JUDGE_SKIP_END] = '{0, 1, 2, 4, 7};
    offsets[JUDGE_SKIPPED_END] = '{0, 1, 2, 4, 7};
    offsets[JUDGE_PASSED_END] = '{0, 1, 2, 4, 7};
    for (int kind = 0; kind < JUDGE_KINDS; kind++) begin
      start_test({"held_judged_", judge_names[kind]});
      cfg_msg_gap = 0;
      judge_waited_hits = 0;
      judge_final_hits = 0;
      rounds = 0;
      for (int i = 0; i < offsets[kind].size(); i++) begin
        judged_round(kind, 1'b0, offsets[kind][i]);
        rounds++;
      end
      if (kind != JUDGE_RELEASE_WITH) begin
        for (int delay = FIRST_DELAY; delay < FIRST_DELAY + DELAYS; delay++) begin
          judged_round(kind, 1'b1, delay);
          rounds++;
        end
      end
      $display("tb_sem: %s: %0d of %0d rounds met the wait, %0d the final check", test_name,
               judge_waited_hits, rounds, judge_final_hits);
      expect_true(judge_waited_hits > 0 && judge_final_hits > 0,
                  "no round met the wait or no round met the final check");
      finish_test();
    end
  endtask

  // A free semaphore with a waiter is selected in every cycle that no other source takes, so
  // grants leave back to back while semaphores wait, also around a held error grant performed
  // between them. Once that grant has left, the owed source has nothing and must not take a
  // slot. The holder takes its semaphores in rising order, so the first one freed at its end,
  // which the thread with the held grant waits for, is picked first.
  task automatic test_grant_stream();
    localparam int OTHERS = 6;
    localparam int SECONDS = 1;
    gnt_status_e status;
    gnt_status_e want[$];
    int holder;
    int first;
    int waiter[OTHERS];
    int sem[OTHERS + 1];
    int logged;
    int granted;
    longint first_ok;
    longint last_ok;
    longint taken_at[$];
    start_test("grant_stream");
    cfg_msg_gap = 0;
    holder = th(180);
    first = th(181);
    for (int i = 0; i <= OTHERS; i++) begin
      sem[i] = sm(i);
    end
    dispatch(holder, 0);
    dispatch(first, 1);
    for (int i = 0; i < OTHERS; i++) begin
      waiter[i] = th(182 + i);
      dispatch(waiter[i], 1 + i % 3);
    end
    step(4);
    foreach (sem[i]) begin
      send_req(holder, thread_seq[holder], sem[i], SEM_UNORDERED);
      wait_grant(holder, status);
      expect_true(status == GNT_OK, "holder not granted");
    end
    send_req(first, thread_seq[first], sem[0], SEM_UNORDERED);
    for (int i = 0; i < SECONDS; i++) begin
      send_req(first, thread_seq[first], sem[0], SEM_UNORDERED);
    end
    foreach (waiter[i]) begin
      send_req(waiter[i], thread_seq[waiter[i]], sem[i+1], SEM_UNORDERED);
    end
    step(40);

    // every semaphore is freed in one cycle
    end_thread(holder, END_COMPLETE);
    logged = grant_log.size();
    granted = 0;
    first_ok = NEVER;
    last_ok = NEVER;
    for (int n = 0; n < 200 && granted <= OTHERS; n++) begin
      step();
      if (grant_log.size() > logged) begin
        logged = grant_log.size();
        taken_at.push_back(cycle);
        if (grant_log[logged-1].status == GNT_OK) begin
          granted++;
          first_ok = (first_ok == NEVER) ? cycle : first_ok;
          last_ok = cycle;
        end
      end
    end
    expect_true(granted == OTHERS + 1, $sformatf("%0d of %0d semaphores granted", granted,
                                                 OTHERS + 1));
    for (longint c = first_ok; c <= last_ok && last_ok != NEVER; c++) begin
      if (!(c inside {taken_at})) begin
        fail($sformatf("no grant in cycle %0d while a freed semaphore waited", c));
        break;
      end
    end
    checks++;

    foreach (waiter[i]) begin
      send_rel(waiter[i], thread_seq[waiter[i]], sem[i+1], SEM_RELEASE);
    end
    send_rel(first, thread_seq[first], sem[0], SEM_RELEASE);
    step(60);
    want = '{GNT_OK};
    for (int i = 0; i < SECONDS; i++) begin
      want.push_back(GNT_ERR_REQUEST);
    end
    expect_thread_order(first, want);
    finish_test();
  endtask

  // With the watchdog off, a thread can send enough second requests to fill its count. The
  // next ones take held entries in the error grant buffer, which the error grant of another
  // thread passes, and the owner's nested request is still taken.
  task automatic test_held_full();
    localparam longint SECONDS = (longint'(1) << WDOG_W) + 1;
    localparam longint NESTED_BOUND = 16;
    gnt_status_e status;
    gnt_status_e seen[$];
    int holder;
    int waiter;
    int other;
    bit room;
    longint sent;
    longint queued_at;
    longint taken_at;
    start_test("held_full");
    cfg_msg_gap = 0;
    holder = th(40);
    waiter = th(41);
    other = th(42);
    dispatch(holder, 0);
    dispatch(waiter, 1);
    dispatch(other, 2);
    step(4);
    send_req(holder, thread_seq[holder], sm(1), SEM_UNORDERED);
    wait_grant(holder, status);
    expect_true(status == GNT_OK, "holder not granted");
    send_req(waiter, thread_seq[waiter], sm(1), SEM_UNORDERED);
    step(8);

    sent = 0;
    while (sent < SECONDS) begin
      await_req_room(room);
      if (!room) begin
        break;
      end
      send_req(waiter, thread_seq[waiter], sm(1), SEM_UNORDERED);
      sent++;
    end
    expect_true(sent == SECONDS, $sformatf("%0d of %0d second requests sent", sent, SECONDS));
    send_req(other, thread_seq[other] ^ 32'h1, sm(2), SEM_UNORDERED);
    for (int n = 0; n < 100 && count_status(other, GNT_ERR_THREAD) == 0; n++) begin
      step();
    end
    expect_true(count_status(other, GNT_ERR_THREAD) == 1, "error grant held behind held entries");

    send_req_timed(holder, sm(2), queued_at, taken_at);
    expect_true(taken_at - queued_at <= NESTED_BOUND, $sformatf(
                "nested request of the owner taken after %0d cycles", taken_at - queued_at));
    for (int n = 0; n < 200 && count_status(holder, GNT_OK) < 2; n++) begin
      step();
    end
    expect_true(count_status(holder, GNT_OK) == 2, "nested request of the owner not granted");
    send_rel(holder, thread_seq[holder], sm(2), SEM_RELEASE);
    send_rel(holder, thread_seq[holder], sm(1), SEM_RELEASE);
    for (longint n = 0; n < 8 * SECONDS && exp_fifo.size() > 0; n += 1000) begin
      step(1000);
    end
    grants_for(waiter, sm(1), seen);
    expect_true(seen.size() == SECONDS + 1 && seen[0] == GNT_OK, $sformatf(
                "%0d grants for %0d requests", seen.size(), SECONDS + 1));
    for (int i = 1; i < seen.size(); i++) begin
      if (seen[i] != GNT_ERR_REQUEST) begin
        fail($sformatf("grant %0d of the waiter is %s", i, seen[i].name()));
        break;
      end
    end
    send_rel(waiter, thread_seq[waiter], sm(1), SEM_RELEASE);
    step(6);
    finish_test();
  endtask

  // Stale and misdirected messages
  task automatic test_stale();
    start_test("stale");
    dispatch(30, 0);
    step(3);
    send_req(31, 32'h0, 4, SEM_UNORDERED);
    send_req(30, thread_seq[30] + 32'h1, 4, SEM_UNORDERED);
    send_req(30, thread_seq[30] + 32'h0004_0000, 4, SEM_UNORDERED);
    step(10);
    expect_true(count_status(31, GNT_ERR_THREAD) == 1, "request of a free thread");
    expect_true(count_status(30, GNT_ERR_THREAD) == 1, "stamp mismatch must not queue");
    expect_true(count_status(30, GNT_OK) == 1, "high bits of seq are not checked");
    send_rel(30, thread_seq[30] ^ 32'h10, 4, SEM_SKIP);
    send_rel(31, 32'h0, 4, SEM_RELEASE);
    send_rel(30, thread_seq[30], 4, SEM_RELEASE);
    step(10);
    end_thread(30, END_COMPLETE);
    step(5);
    send_rel(30, thread_seq[30], 0, SEM_SKIP);
    send_req(30, thread_seq[30], 4, SEM_UNORDERED);
    step(10);
    expect_true(count_status(30, GNT_ERR_THREAD) >= 1, "request after completion");
    finish_test();
  endtask

  // Ends cancel waiters at head, middle and tail, release and revoke held semaphores
  task automatic test_end_cancel();
    int order[$];
    start_test("end_cancel");
    for (int i = 0; i < 7; i++) begin
      dispatch(th(100 + i), 4);
    end
    step(3);
    for (int i = 0; i < 7; i++) begin
      send_req(th(100 + i), thread_seq[th(100+i)], sm(12), SEM_UNORDERED);
    end
    step(20);
    expect_true(owner[sm(12)] == th(100), "head of the queue not granted");
    send_req(th(100), thread_seq[th(100)], sm(13), SEM_UNORDERED);
    step(10);
    expect_true(owner[sm(13)] == th(100), "second semaphore not granted");
    end_thread(th(101), END_EXPIRE);
    end_thread(th(103), END_REVOKE);
    end_thread(th(106), END_COMPLETE);
    step(4);
    end_thread(th(100), END_COMPLETE);
    step(12);

    // re-dispatch a cancelled waiter at once and queue it again
    dispatch(th(101), 4);
    step(1);
    send_req(th(101), thread_seq[th(101)], sm(12), SEM_UNORDERED);
    step(10);
    order = '{100, 102, 104, 105, 101};
    foreach (order[i]) begin
      order[i] = th(order[i]);
    end
    for (int i = 1; i < order.size(); i++) begin
      gnt_status_e status;
      wait_grant(order[i], status);
      step(2);
      if (i == 2) begin
        end_thread(order[i], END_EXPIRE);
      end else begin
        send_rel(order[i], thread_seq[order[i]], sm(12), SEM_RELEASE);
      end
      step(4);
    end
    step(10);
    expect_order(sm(12), order);
    finish_test();
  endtask

  // Parity error on a semaphore with an owner and waiters
  task automatic test_parity();
    gnt_status_e status;
    start_test("parity");
    for (int i = 0; i < 5; i++) begin
      dispatch(th(60 + i), i % 2);
    end
    step(3);
    for (int i = 0; i < 4; i++) begin
      send_req(th(60 + i), thread_seq[th(60+i)], sm(33), SEM_UNORDERED);
    end
    step(20);
    expect_true(owner[sm(33)] == th(60), "owner");
    flip_parity(sm(33), 4);
    step(20);
    for (int i = 1; i < 4; i++) begin
      expect_true(count_status(th(60 + i), GNT_ERR_PARITY) == 1, $sformatf(
                  "waiter %0d without parity grant", th(60 + i)));
    end
    send_rel(th(60), thread_seq[th(60)], sm(33), SEM_RELEASE);
    send_req(th(64), thread_seq[th(64)], sm(33), SEM_UNORDERED);
    wait_grant(th(64), status);
    expect_true(status == GNT_OK, "semaphore unusable after reset");
    send_rel(th(64), thread_seq[th(64)], sm(33), SEM_RELEASE);

    // an idle entry and one failing in the cycle a request joins
    flip_parity(sm(50), 26);
    step(6);
    send_req(th(61), thread_seq[th(61)], sm(40), SEM_UNORDERED);
    step(2);
    flip_parity(sm(40), 0);
    step(12);
    expect_true(count_status(th(61), GNT_ERR_PARITY) + count_status(th(61), GNT_OK) >= 2,
                "request meeting a parity failure");
    if (owner[sm(40)] == th(61)) begin
      send_rel(th(61), thread_seq[th(61)], sm(40), SEM_RELEASE);
    end
    step(6);

    // an append to a held semaphore, failing in the append cycle (handshake c, append c + 2)
    dispatch(th(67), 0);
    dispatch(th(68), 1);
    step(3);
    send_req(th(67), thread_seq[th(67)], sm(37), SEM_UNORDERED);
    wait_grant(th(67), status);
    expect_true(status == GNT_OK, "owner of the failing semaphore");
    step(4);
    send_req(th(68), thread_seq[th(68)], sm(37), SEM_UNORDERED);
    step(3);
    flip_parity(sm(37), 9);
    step(1);
    expect_true(dut.u_table.entry_q[sm(37)] == '0, "failing semaphore not reset to idle");
    wait_grant(th(68), status);
    expect_true(status == GNT_ERR_PARITY, "append to a semaphore failing in the append cycle");
    step(20);
    expect_true(count_status(th(68), GNT_ERR_PARITY) == 1 && count_status(th(68), GNT_OK) == 0,
                "second grant of the failed append");
    // former owner's release: ERR_SEM_REQUEST, checked by the model
    send_rel(th(67), thread_seq[th(67)], sm(37), SEM_RELEASE);
    step(4);
    send_req(th(68), thread_seq[th(68)], sm(37), SEM_UNORDERED);
    wait_grant(th(68), status);
    expect_true(status == GNT_OK, "semaphore unusable after a failed append");
    send_rel(th(68), thread_seq[th(68)], sm(37), SEM_RELEASE);
    step(6);

    // a free semaphore with a waiter, failing in the first cycle it can be selected
    dispatch(th(65), 0);
    dispatch(th(66), 1);
    step(3);
    send_req(th(65), thread_seq[th(65)], sm(44), SEM_UNORDERED);
    wait_grant(th(65), status);
    expect_true(status == GNT_OK, "owner of the freed semaphore");
    send_req(th(66), thread_seq[th(66)], sm(44), SEM_UNORDERED);
    step(10);
    send_rel(th(65), thread_seq[th(65)], sm(44), SEM_RELEASE);
    for (int n = 0; n < 20 && dut.u_table.entry_q[sm(44)].owned; n++) begin
      step();
    end
    expect_true(!dut.u_table.entry_q[sm(44)].owned, "release of the freed semaphore");
    flip_parity(sm(44), 0);
    step(20);
    expect_true(count_status(th(66), GNT_ERR_PARITY) == 1 && count_status(th(66), GNT_OK) == 0,
                "waiter of a semaphore failing as it is freed");
    finish_test();
  endtask

  // Cycle in which the unit sees the first of the ends queued by the test
  task automatic await_first_end(output longint at);
    at = NEVER;
    for (int n = 0; n < 20 && at == NEVER; n++) begin
      step(1);
      for (int i = 0; i < END_SLOTS; i++) begin
        if (thread_end[i].valid) begin
          at = cycle;
        end
      end
    end
    expect_true(at != NEVER, "ends not driven");
  endtask

  // Cancelled nodes leave at one per cycle. An end seen in cycle e is applied in e + 1, the node
  // is a registered candidate from e + 3, and a node picked in cycle p is unlinked in p + 2, so
  // the last of n nodes whose candidates are all there by their turn is gone in cycle e + 5 + n.
  task automatic expect_unlinks(int nodes[$], int sem, longint first_end);
    longint deadline;
    longint gone_at;
    deadline = first_end + 5 + nodes.size();
    gone_at  = NEVER;
    while (cycle <= deadline + 40 && gone_at == NEVER) begin
      bit any;
      any = 1'b0;
      foreach (nodes[i]) begin
        any |= dut.u_table.linked_q[nodes[i]] && dut.u_table.link_sem_q[nodes[i]] == sem_t'(sem);
      end
      if (!any) begin
        gone_at = cycle;
      end else begin
        step(1);
      end
    end
    $display("tb_sem: %0d cancelled nodes out %0d cycles after the first end", nodes.size(),
             gone_at - first_end);
    expect_true(gone_at <= deadline, $sformatf(
                "%0d cancelled nodes out %0d cycles after the first end, limit %0d",
                nodes.size(),
                gone_at - first_end,
                deadline - first_end
                ));
  endtask

  // Unlink picks in back-to-back cycles, where a node that joins the candidates late lies between
  // the first pick and the pointer. The node in the last unlink stage must not take a pick slot
  // from it. Threads 2, 9 and 13 end in one cycle and thread 5 two cycles later, so the picks
  // run 2, 9, 13, 5 with no gap.
  task automatic test_unlink_order();
    int owner_thread;
    int nodes[$];
    longint first_end;
    start_test("unlink_order");
    owner_thread = 1;
    nodes = '{2, 5, 9, 13};
    dispatch(owner_thread, 0);
    foreach (nodes[i]) begin
      dispatch(nodes[i], 1);
    end
    step(3);
    send_req(owner_thread, thread_seq[owner_thread], 6, SEM_UNORDERED);
    step(10);
    foreach (nodes[i]) begin
      send_req(nodes[i], thread_seq[nodes[i]], 6, SEM_UNORDERED);
    end
    step(20);
    expect_true(owner[6] == owner_thread && waiters[6].size() == 4, "queue not set up");
    end_thread(2, END_COMPLETE);
    end_thread(9, END_EXPIRE);
    end_thread(13, END_REVOKE);
    await_first_end(first_end);
    step(1);
    end_thread(5, END_EXPIRE);
    expect_unlinks(nodes, 6, first_end);
    send_rel(owner_thread, thread_seq[owner_thread], 6, SEM_RELEASE);
    step(10);
    finish_test();
  endtask

  // Sixteen waiters queue behind an owner, and twelve of them end four per cycle (the head, the
  // tail, a run of neighbours and single nodes in between). The four live waiters keep their
  // order, and four of the ended threads come back at once and wait for their old nodes to leave.
  task automatic test_unlink_burst();
    int owner_thread;
    int waiter[16];
    int live[$];
    int victim[$];
    int again[$];
    int order[$];
    int port_free[2];
    int ends;
    int sem;
    int spare_sem;
    longint first_end;
    bit released[int];
    start_test("unlink_burst");
    owner_thread = th(1);
    sem = sm(21);
    spare_sem = sm(44);
    for (int i = 0; i < 16; i++) begin
      waiter[i] = th(8 + 13 * i);
    end
    dispatch(owner_thread, 0);
    foreach (waiter[i]) begin
      dispatch(waiter[i], 1 + i % 3);
    end
    step(3);
    send_req(owner_thread, thread_seq[owner_thread], sem, SEM_UNORDERED);
    step(10);
    expect_true(owner[sem] == owner_thread, "owner not granted");
    foreach (waiter[i]) begin
      send_req(waiter[i], thread_seq[waiter[i]], sem, SEM_UNORDERED);
    end
    step(30);
    expect_true(waiters[sem].size() == 16, "waiters not queued");

    // four ends per cycle where the ports allow, a completion per port, an expiry and a revoke
    victim = '{0, 2, 3, 4, 7, 8, 9, 10, 12, 13, 14, 15};
    live   = '{1, 5, 6, 11};
    foreach (victim[i]) begin
      victim[i] = waiter[victim[i]];
    end
    foreach (live[i]) begin
      live[i] = waiter[live[i]];
    end
    port_free = '{3, 3};
    ends = 0;
    foreach (victim[i]) begin
      int port;
      port = port_slot(victim[i]);
      if (port_free[port] > 0) begin
        port_free[port]--;
        end_thread(victim[i], END_COMPLETE);
      end else begin
        end_thread(victim[i], (ends % 2 == 0) ? END_EXPIRE : END_REVOKE);
        ends++;
      end
    end
    await_first_end(first_end);

    // four of them dispatched again at once, asking for another semaphore while their old
    // nodes are still linked
    again = '{victim[0], victim[2], victim[5], victim[11]};
    step(2);
    foreach (again[i]) begin
      dispatch(again[i], 0);
    end
    step(1);
    foreach (again[i]) begin
      send_req(again[i], thread_seq[again[i]], spare_sem, SEM_UNORDERED);
    end
    expect_unlinks(victim, sem, first_end);

    // the live waiters keep their order, and the returned threads get the other semaphore
    step(20);
    order = '{owner_thread};
    foreach (live[i]) begin
      order.push_back(live[i]);
    end
    send_rel(owner_thread, thread_seq[owner_thread], sem, SEM_RELEASE);
    foreach (live[i]) begin
      gnt_status_e status;
      wait_grant(live[i], status);
      expect_true(status == GNT_OK, $sformatf("live waiter %0d status %s", live[i], status.name()));
      step(2);
      send_rel(live[i], thread_seq[live[i]], sem, SEM_RELEASE);
    end
    released.delete();
    while (released.size() < again.size() && cycle < first_end + 2000) begin
      int holder;
      holder = owner[spare_sem];
      if (holder >= 0 && !released.exists(holder)) begin
        released[holder] = 1'b1;
        send_rel(holder, thread_seq[holder], spare_sem, SEM_RELEASE);
      end
      step(1);
    end
    foreach (again[i]) begin
      expect_true(count_status(again[i], GNT_OK) == 1, $sformatf(
                  "returned thread %0d not granted", again[i]));
    end
    step(10);
    expect_order(sem, order);
    finish_test();
  endtask

  // Parity failure of a stored sequence number, on a grant from a queue and on an owed grant.
  // The queued waiter gets GNT_ERR_PARITY instead of the semaphore, which goes to the next one.
  task automatic test_seq_parity();
    gnt_status_e status;
    int holder;
    int first;
    int second;
    int younger;
    int older;
    start_test("seq_parity");
    holder  = th(70);
    first   = th(75);
    second  = th(140);
    older   = th(201);
    younger = th(231);
    dispatch(holder, 0);
    dispatch(first, 1);
    dispatch(second, 2);
    dispatch(older, 3);
    dispatch(younger, 3);
    step(3);
    send_req(holder, thread_seq[holder], sm(14), SEM_UNORDERED);
    wait_grant(holder, status);
    send_req(first, thread_seq[first], sm(14), SEM_UNORDERED);
    send_req(second, thread_seq[second], sm(14), SEM_UNORDERED);
    step(10);
    flip_seq_parity(first);
    send_rel(holder, thread_seq[holder], sm(14), SEM_RELEASE);
    wait_grant(first, status);
    expect_true(status == GNT_ERR_PARITY, $sformatf("waiter got %s", status.name()));
    wait_grant(second, status);
    expect_true(status == GNT_OK, $sformatf("next waiter got %s", status.name()));
    send_rel(second, thread_seq[second], sm(14), SEM_RELEASE);

    // an ordered request waits behind the older thread's turn, and a skip cancels it
    send_req(younger, thread_seq[younger], sm(15), SEM_ORDERED);
    step(6);
    flip_seq_parity(younger);
    send_rel(younger, thread_seq[younger], 0, SEM_SKIP);
    wait_grant(younger, status);
    expect_true(status == GNT_ERR_PARITY, $sformatf("owed grant got %s", status.name()));
    step(10);
    finish_test();
  endtask

  // The thread of a GNT_OK grant whose sequence number fails parity expires around the grant,
  // from before the perform stage to after the read. In the cycle of the read its end must hold
  // that semaphore back, so that it is neither revoked nor counted, and the next waiter gets it.
  task automatic test_seq_parity_end();
    int hits;
    start_test("seq_parity_end");
    hits = 0;
    for (int delay = 0; delay < 6; delay++) begin
      int holder;
      int waiter;
      int next;
      int sem;
      gnt_status_e status;
      holder = th(90 + 3 * delay);
      waiter = th(91 + 3 * delay);
      next = th(92 + 3 * delay);
      sem = sm(16 + delay);
      dispatch(holder, 0);
      dispatch(waiter, 1);
      dispatch(next, 2);
      step(3);
      send_req(holder, thread_seq[holder], sem, SEM_UNORDERED);
      wait_grant(holder, status);
      send_req(waiter, thread_seq[waiter], sem, SEM_UNORDERED);
      send_req(next, thread_seq[next], sem, SEM_UNORDERED);
      step(10);
      flip_seq_parity(waiter);
      send_rel(holder, thread_seq[holder], sem, SEM_RELEASE);
      step(delay);
      end_thread(waiter, END_EXPIRE);
      for (int n = 0; n < 12; n++) begin
        step(1);
        hits += dut.u_log.late_end && dut.seq_fail;
      end
      wait_grant(next, status);
      expect_true(status == GNT_OK, $sformatf("next waiter got %s", status.name()));
      step(2);
      send_rel(next, thread_seq[next], sem, SEM_RELEASE);
      step(6);
    end
    expect_true(hits > 0, "no end met the read of a broken sequence number");
    finish_test();
  endtask

  // A stalled grant channel holds nothing else
  task automatic test_backpressure();
    start_test("backpressure");
    for (int i = 0; i < 12; i++) begin
      dispatch(th(i * 9), i % 2);
    end
    step(3);
    hold_grants = 1'b1;
    for (int i = 0; i < 12; i++) begin
      send_req(th(i * 9), thread_seq[th(i*9)], sm(20 + (i % 3)), SEM_UNORDERED);
    end
    step(30);
    for (int i = 0; i < 12; i += 2) begin
      send_rel(th(i * 9), thread_seq[th(i*9)], 0, SEM_SKIP);
    end
    send_req(th(200), 32'h0, sm(20), SEM_UNORDERED);
    send_req(th(201), 32'h0, sm(20), SEM_UNORDERED);
    end_thread(9, END_COMPLETE);
    end_thread(27, END_EXPIRE);
    step(60);
    expect_true(rel_queue.size() == 0, "releases stalled behind the grant channel");
    hold_grants = 1'b0;
    step(40);
    finish_test();
  endtask

  // Random traffic
  task automatic run_random(longint cycles);
    cfg_agents  = 1'b1;
    cfg_msg_gap = (cfg_msg_gap == 0) ? 100 : cfg_msg_gap;
    traffic_on  = 1'b1;
    step(int'(cycles));
  endtask

  task automatic test_random_basic();
    start_test("random_basic");
    cfg_stale = 10;
    cfg_not_held = 10;
    cfg_after_pass = 10;
    cfg_backpressure = 100;
    run_random(20000);
    finish_test();
  endtask

  task automatic test_random_ends();
    start_test("random_ends");
    cfg_domains = 2;
    cfg_max_threads = 120;
    cfg_dispatch = 700;
    cfg_expire = 2;
    cfg_revoke = 2;
    cfg_keep = 500;
    cfg_hold = 30;
    cfg_lifo = 1'b1;
    cfg_free_delay = 0;
    cfg_early_end = 1'b1;
    cfg_backpressure = 300;
    cfg_stale = 20;
    cfg_parity = 3;
    cfg_sems.push_back(sm(62));
    cfg_sems.push_back(sm(0));
    run_random(25000);
    finish_test();
  endtask

  task automatic test_random_contention();
    start_test("random_contention");
    cfg_sems.delete();
    cfg_sems.push_back(sm(11));
    cfg_sems.push_back(sm(12));
    cfg_domains = 1;
    cfg_max_threads = 200;
    cfg_dispatch = 500;
    cfg_ordered = 800;
    cfg_hold = 3;
    cfg_cool = 2;
    cfg_msg_gap = 1;
    cfg_backpressure = 50;
    cfg_wdog = 6000;
    run_random(25000);
    finish_test();
  endtask

  // Reset in mid-traffic, then traffic again from the first cycle
  task automatic test_reset_traffic();
    start_test("reset_traffic");
    cfg_backpressure = 200;
    cfg_expire = 1;
    run_random(3000);
    reset_unit(0);
    config_default();
    cfg_backpressure = 200;
    dispatch(3, 0);
    send_req(3, thread_seq[3], 7, SEM_UNORDERED);
    run_random(4000);
    finish_test();
  endtask

  initial begin
    longint unsigned seed;
    string only;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 64'd20261220;
    end
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) begin
      rng_state = 1;
    end
    $display("tb_sem: seed %0d", seed);
    config_default();
    model_reset();
    agents_reset();
    accept = 1'b0;
    hold_grants = 1'b0;

    if (!$value$plusargs("TEST=%s", only)) begin
      only = "unit";
    end
    case (only)
      "unit", "all": begin
        test_accept();
        test_unordered_fifo();
        test_ordered_turn();
        test_request_errors();
        test_thread_order();
        test_reject_order();
        test_reject_progress();
        test_reject_nested();
        test_reject_held();
        test_second_many();
        test_grant_waits();
        test_held_end();
        test_held_end_offsets();
        test_held_end_check();
        test_held_judged();
        test_grant_stream();
        test_stale();
        test_end_cancel();
        test_parity();
        test_seq_parity();
        test_seq_parity_end();
        test_backpressure();
        test_unlink_order();
        test_unlink_burst();
        test_random_basic();
        test_random_ends();
        test_random_contention();
        test_reset_traffic();
      end
      "second_many": test_second_many();
      "grant_waits": test_grant_waits();
      "held_full": test_held_full();
      "held_end": test_held_end();
      "held_end_offsets": test_held_end_offsets();
      "held_end_check": test_held_end_check();
      "held_judged": test_held_judged();
      "grant_stream": test_grant_stream();
      default: $fatal(1, "tb_sem: no test %s", only);
    endcase

    $display("tb_sem: %0d checks", checks);
    $display("tb_sem: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0 || checks == 0) begin
      $fatal(1, "tb_sem: %0d errors", errors);
    end
    $finish;
  end

endmodule
