// Unit testbench of the error and recovery unit, checked against a cycle model in every cycle
module tb_err;
  import adc_pkg::*;

  localparam int unsigned TRK_SLOTS = 4;
  localparam int unsigned SEM_SLOTS = 2;
  localparam int unsigned SLOTS = TRK_SLOTS + SEM_SLOTS;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned LOG_WRITES = 2;

  // An expiry is never earlier than three cycles after the dispatch handshake, and the limit
  // applied to an expiry in cycle x is the one of cycle x - 3.
  localparam longint MIN_DELAY = 3;
  localparam longint LIMIT_DELAY = 3;
  localparam longint LIMIT_MAX = (longint'(1) << WDOG_W) - 1;
  localparam int unsigned MAX_REPORTS = 30;
  localparam longint NEAR_LIMIT = 40;
  localparam longint REDISPATCH_LIMIT = 50;

  // Clock and reset
  logic clk;
  logic rst_n;

  // Reset is asserted at time 1 so that its falling edge reaches the unit
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  logic        [WDOG_W-1:0] wdog_limit;
  logic                     dispatch_fire;
  thread_t                  dispatch_thread;
  stamp_t                   dispatch_stamp;
  thread_end_t              thread_end         [END_SLOTS];
  logic                     expire_valid;
  thread_t                  expire_thread;
  stamp_t                   expire_stamp;
  err_event_t               trk_err            [TRK_SLOTS];
  err_event_t               sem_err            [SEM_SLOTS];
  logic                     log_valid;
  err_log_t                 log_entry;
  logic                     log_pop;
  logic        [       5:0] log_count;
  logic                     log_overflow;
  logic                     log_overflow_clear;
  logic        [       2:0] err_count          [ERR_KINDS];

  adc_err dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .wdog_limit_i        (wdog_limit),
      .dispatch_fire_i     (dispatch_fire),
      .dispatch_thread_i   (dispatch_thread),
      .dispatch_stamp_i    (dispatch_stamp),
      .thread_end_i        (thread_end),
      .expire_valid_o      (expire_valid),
      .expire_thread_o     (expire_thread),
      .expire_stamp_o      (expire_stamp),
      .trk_err_i           (trk_err),
      .sem_err_i           (sem_err),
      .log_valid_o         (log_valid),
      .log_entry_o         (log_entry),
      .log_pop_i           (log_pop),
      .log_count_o         (log_count),
      .log_overflow_o      (log_overflow),
      .log_overflow_clear_i(log_overflow_clear),
      .err_count_o         (err_count)
  );

  // Random numbers, the same on every simulator
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // Watchdog model, in absolute cycles so that it shares no arithmetic with the unit
  longint      model_cycle;
  int unsigned limit_history       [          4];
  bit          model_armed         [NUM_THREADS];
  bit          model_due           [NUM_THREADS];
  longint      model_start         [NUM_THREADS];
  // Threads ended or dispatched again in the previous cycle, as they were before that. The unit
  // picks from its registered due flags and cancels the pick of such a thread, so that cycle
  // issues nothing.
  bit          gone_armed          [NUM_THREADS];
  bit          gone_due            [NUM_THREADS];
  longint      gone_start          [NUM_THREADS];
  stamp_t      model_stamp         [NUM_THREADS];

  // Expiries seen, for the directed checks
  longint      expired_at          [NUM_THREADS];
  longint      expiry_total;

  // Log model
  err_log_t    model_log           [          $];
  bit          model_overflow;

  // Stimulus state, with the ends that a tracker sends back after an expiry
  bit          live                [NUM_THREADS];
  longint      expire_end_at       [NUM_THREADS];
  bit          tracker_ends = 1'b0;

  // Results
  int          errors = 0;
  int          test_errors = 0;
  longint      test_expiries;
  longint      test_logged;
  longint      logged_total = 0;
  int          test_resets;
  int          resets_total = 0;
  int          tests_passed = 0;
  int          tests_failed = 0;
  string       test_name = "";

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("tb_err: ERROR [%s] cycle %0d: %s", test_name, model_cycle, message);
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic void model_reset();
    model_cycle   = 0;
    limit_history = '{default: 0};
    for (int t = 0; t < NUM_THREADS; t++) begin
      model_armed[t] = 1'b0;
      model_due[t]   = 1'b0;
      gone_armed[t]  = 1'b0;
      expired_at[t]  = -1;
    end
    model_log.delete();
    model_overflow = 1'b0;
  endfunction

  function automatic err_event_t slot_event(int s);
    return (s < TRK_SLOTS) ? trk_err[s] : sem_err[s-TRK_SLOTS];
  endfunction

  // Expected expiry of this cycle
  function automatic void check_watchdog();
    longint       limit_seen;
    int           expected;
    logic   [1:0] history_index;

    // The history holds four cycles, so x - 3 is the slot after x
    history_index = model_cycle[1:0] + 2'd1;
    limit_seen    = longint'(limit_history[history_index]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (model_armed[t] && limit_seen != 0 && model_cycle >= model_start[t] + MIN_DELAY &&
          model_cycle - model_start[t] >= limit_seen) begin
        model_due[t] = 1'b1;
      end
    end

    expected = -1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      bit gone_now_due;
      gone_now_due = gone_armed[t] && (gone_due[t] || (limit_seen != 0 &&
          model_cycle >= gone_start[t] + MIN_DELAY && model_cycle - gone_start[t] >= limit_seen));
      if (gone_now_due) begin
        expected = -2;
        break;
      end
      if (model_armed[t] && model_due[t]) begin
        expected = t;
        break;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      gone_armed[t] = 1'b0;
    end
    if (expected == -2) begin
      expect_true(expire_valid === 1'b0, $sformatf(
                  "expiry of thread %0d in a cycle whose pick was cancelled", expire_thread));
      expected = -3;
    end

    if (expected == -3) begin
      // cancelled pick, checked above
    end else if (expected < 0) begin
      expect_true(expire_valid === 1'b0, $sformatf("unexpected expiry of thread %0d", expire_thread
                  ));
    end else begin
      expect_true(expire_valid === 1'b1, $sformatf("missing expiry of thread %0d", expected));
      if (expire_valid === 1'b1) begin
        expect_true(expire_thread == thread_t'(expected), $sformatf(
                    "expiry of thread %0d, expected %0d", expire_thread, expected));
        expect_true(expire_stamp == model_stamp[expected], $sformatf(
                    "thread %0d expired with stamp %h, expected %h",
                    expected,
                    expire_stamp,
                    model_stamp[expected]
                    ));
      end
      model_armed[expected] = 1'b0;
      model_due[expected]   = 1'b0;
    end

    if (expire_valid === 1'b1) begin
      expired_at[expire_thread] = model_cycle;
      expiry_total++;
      if (tracker_ends) begin
        expire_end_at[expire_thread] = model_cycle + 1 + longint'(below(4));
      end
    end
  endfunction

  // Log head, count, overflow and event counts of this cycle. An entry popped in this cycle
  // is already gone from the head and the count.
  function automatic void check_log();
    int       counts[ERR_KINDS];
    int       shown;
    err_log_t head;

    shown = model_log.size();
    if (log_pop && shown != 0) shown--;
    expect_true(log_valid === (shown != 0), $sformatf(
                "log valid %b with %0d entries shown", log_valid, shown));
    expect_true(log_count === 6'(shown), $sformatf(
                "log count %0d, expected %0d", log_count, shown));
    head = (shown != 0) ? model_log[model_log.size()-shown] : '0;
    expect_true(log_entry === head, $sformatf("log head %h, expected %h", log_entry, head));
    expect_true(log_overflow === model_overflow, $sformatf(
                "log overflow %b, expected %b", log_overflow, model_overflow));

    counts = '{default: 0};
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_event(s).valid) begin
        counts[slot_event(s).kind]++;
      end
    end
    for (int k = 0; k < ERR_KINDS; k++) begin
      expect_true(err_count[k] === 3'(counts[k]), $sformatf(
                  "count of kind %0d is %0d, expected %0d", k, err_count[k], counts[k]));
    end
  endfunction

  // Inputs of this cycle into the model
  function automatic void model_update();
    err_event_t event_in;
    int         written;
    bit         lost;

    for (int s = 0; s < END_SLOTS; s++) begin
      if (thread_end[s].valid && model_armed[thread_end[s].thread]) begin
        gone_armed[thread_end[s].thread] = 1'b1;
        gone_due[thread_end[s].thread]   = model_due[thread_end[s].thread];
        gone_start[thread_end[s].thread] = model_start[thread_end[s].thread];
      end
    end
    if (dispatch_fire && model_armed[dispatch_thread]) begin
      gone_armed[dispatch_thread] = 1'b1;
      gone_due[dispatch_thread]   = model_due[dispatch_thread];
      gone_start[dispatch_thread] = model_start[dispatch_thread];
    end
    for (int s = 0; s < END_SLOTS; s++) begin
      if (thread_end[s].valid) begin
        model_armed[thread_end[s].thread] = 1'b0;
        model_due[thread_end[s].thread]   = 1'b0;
      end
    end
    if (dispatch_fire) begin
      model_armed[dispatch_thread] = 1'b1;
      model_due[dispatch_thread]   = 1'b0;
      model_start[dispatch_thread] = model_cycle;
      model_stamp[dispatch_thread] = dispatch_stamp;
      expired_at[dispatch_thread]  = -1;
    end
    limit_history[model_cycle[1:0]] = int'(wdog_limit);

    if (log_pop && model_log.size() != 0) begin
      void'(model_log.pop_front());
    end
    written = 0;
    lost    = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      event_in = slot_event(s);
      if (event_in.valid) begin
        if (written < LOG_WRITES && model_log.size() < LOG_DEPTH) begin
          model_log.push_back('{kind: event_in.kind, reserved: 4'b0, thread: event_in.thread,
                              aux: event_in.aux});
          written++;
          logged_total++;
        end else begin
          lost = 1'b1;
        end
      end
    end
    model_overflow = (model_overflow && !log_overflow_clear) || lost;

    model_cycle++;
  endfunction

  // Outputs in reset are checked from the second rising edge of a reset on, because a reset
  // asserted in the time step of an edge would otherwise race the check.
  bit reset_held;

  always @(posedge clk) begin
    if (!rst_n && reset_held) begin
      expect_true(expire_valid === 1'b0, "expiry valid in reset");
      expect_true(log_valid === 1'b0 && log_overflow === 1'b0, "log not empty in reset");
    end
    reset_held = !rst_n;
  end

  // Compare in every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      check_watchdog();
      check_log();
      model_update();
    end
  end


  function automatic void clear_pulses();
    dispatch_fire   = 1'b0;
    dispatch_thread = thread_t'(rand32());
    dispatch_stamp  = stamp_t'(rand32());
    for (int s = 0; s < END_SLOTS; s++) begin
      thread_end[s] = '{valid: 1'b0, kind: end_kind_e'(below(3)), thread: thread_t'(rand32())};
    end
    for (int s = 0; s < TRK_SLOTS; s++) begin
      trk_err[s] = '{
          valid: 1'b0,
          kind: err_kind_e'(rand32()),
          thread: thread_t'(rand32()),
          aux: 16'(rand32())
      };
    end
    for (int s = 0; s < SEM_SLOTS; s++) begin
      sem_err[s] = '{
          valid: 1'b0,
          kind: err_kind_e'(rand32()),
          thread: thread_t'(rand32()),
          aux: 16'(rand32())
      };
    end
    log_pop            = 1'b0;
    log_overflow_clear = 1'b0;
  endfunction

  // The log's head and count follow the pop input at once, so they settle before a test
  // reads them
  task automatic tick();
    @(negedge clk);
    clear_pulses();
    #1;
  endtask

  task automatic wait_cycles(longint cycles);
    for (longint i = 0; i < cycles; i++) begin
      tick();
    end
  endtask

  task automatic wait_until(longint cycle);
    while (model_cycle < cycle) begin
      tick();
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    resets_total++;
    for (int t = 0; t < NUM_THREADS; t++) begin
      live[t]          = 1'b0;
      expire_end_at[t] = -1;
    end
    wait_cycles(longint'(cycles));
    rst_n = 1'b1;
  endtask

  function automatic void dispatch(thread_t thread, stamp_t stamp);
    dispatch_fire   = 1'b1;
    dispatch_thread = thread;
    dispatch_stamp  = stamp;
    live[thread]    = 1'b1;
  endfunction

  function automatic void end_thread(int slot, thread_t thread, end_kind_e kind);
    thread_end[slot%END_SLOTS] = '{valid: 1'b1, kind: kind, thread: thread};
    live[thread]               = 1'b0;
  endfunction

  function automatic void raise_event(int slot, err_kind_e kind, thread_t thread, logic [15:0] aux);
    err_event_t event_out;
    event_out = '{valid: 1'b1, kind: kind, thread: thread, aux: aux};
    if (slot < TRK_SLOTS) begin
      trk_err[slot] = event_out;
    end else begin
      sem_err[slot-TRK_SLOTS] = event_out;
    end
  endfunction

  function automatic void random_event(int slot);
    raise_event(slot, err_kind_e'(rand32()), thread_t'(rand32()), 16'(rand32()));
  endfunction

  function automatic void tracker_end_slot();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (expire_end_at[t] >= 0 && expire_end_at[t] <= model_cycle) begin
        end_thread(2, thread_t'(t), END_EXPIRE);
        expire_end_at[t] = -1;
        break;
      end
    end
  endfunction

  function automatic int pick_idle_thread();
    for (int tries = 0; tries < 16; tries++) begin
      int t;
      t = int'(below(NUM_THREADS));
      if (!live[t] && expire_end_at[t] < 0) begin
        return t;
      end
    end
    return -1;
  endfunction

  function automatic int pick_live_thread();
    for (int tries = 0; tries < 16; tries++) begin
      int t;
      t = int'(below(NUM_THREADS));
      if (live[t]) begin
        return t;
      end
    end
    return -1;
  endfunction

  task automatic set_limit(longint limit);
    expect_true(limit >= 0 && limit <= LIMIT_MAX, $sformatf("limit %0d out of range", limit));
    wdog_limit = WDOG_W'(limit);
  endtask

  task automatic start_test(string name);
    test_name = name;
    test_errors = errors;
    test_expiries = expiry_total;
    test_logged = logged_total;
    test_resets = resets_total;
    tracker_ends = 1'b0;
    apply_reset(3);
  endtask

  task automatic finish_test();
    // Let every pending expiry and log check run out
    wait_cycles(4);
    if (errors == test_errors) begin
      tests_passed++;
      $display("tb_err: test %s passed, %0d expiries, %0d entries logged, %0d resets", test_name,
               expiry_total - test_expiries, logged_total - test_logged,
               resets_total - test_resets);
    end else begin
      tests_failed++;
      $display("tb_err: test %s FAILED with %0d errors", test_name, errors - test_errors);
    end
  endtask

  // Single threads, expiry cycle against the formula
  task automatic test_expiry_cycle();
    longint limits[9] = '{1, 2, 3, 4, 5, 10, 100, 1000, 4097};
    start_test("expiry_cycle");
    foreach (limits[i]) begin
      thread_t t;
      longint  start;
      longint  expected;
      set_limit(limits[i]);
      wait_cycles(LIMIT_DELAY + 1);
      t = thread_t'(rand32());
      start = model_cycle;
      dispatch(t, stamp_t'(rand32()));
      expected = start + ((limits[i] > MIN_DELAY) ? limits[i] : MIN_DELAY);
      wait_until(expected + 2);
      expect_true(expired_at[t] == expected, $sformatf(
                  "limit %0d: thread %0d expired in %0d, expected %0d",
                  limits[i],
                  t,
                  expired_at[t],
                  expected
                  ));
    end
    finish_test();
  endtask

  // Thread ends two cycles before up to one cycle after the expiry cycle
  task automatic test_end_near_expiry();
    start_test("end_near_expiry");
    set_limit(NEAR_LIMIT);
    wait_cycles(LIMIT_DELAY + 1);
    for (int offset = -3; offset <= 2; offset++) begin
      thread_t t;
      longint  start;
      t = thread_t'(rand32());
      start = model_cycle;
      dispatch(t, stamp_t'(rand32()));
      wait_until(start + NEAR_LIMIT + longint'(offset));
      end_thread(int'(below(END_SLOTS)), t, end_kind_e'(below(3)));
      wait_until(start + NEAR_LIMIT + 4);
      if (offset < 0) begin
        expect_true(expired_at[t] < 0, $sformatf(
                    "end %0d cycles before the expiry cycle, expired in %0d", -offset, expired_at[t]
                    ));
      end else begin
        expect_true(expired_at[t] == start + NEAR_LIMIT, $sformatf(
                    "end %0d cycles after the expiry cycle, expired in %0d", offset, expired_at[t]
                    ));
      end
    end

    // An end in the dispatch cycle loses to the dispatch
    begin
      thread_t t;
      longint  start;
      t = thread_t'(rand32());
      start = model_cycle;
      end_thread(0, t, END_COMPLETE);
      dispatch(t, stamp_t'(rand32()));
      wait_until(start + NEAR_LIMIT + 2);
      expect_true(expired_at[t] == start + NEAR_LIMIT,
                  "end in the dispatch cycle disarmed the thread");
    end

    // Ends of other threads in all four slots leave the due thread alone
    begin
      thread_t t;
      longint  start;
      t = thread_t'(rand32());
      start = model_cycle;
      dispatch(t, stamp_t'(rand32()));
      wait_until(start + NEAR_LIMIT - 1);
      for (int s = 0; s < END_SLOTS; s++) begin
        end_thread(s, t + thread_t'(s + 1), END_REVOKE);
      end
      wait_until(start + NEAR_LIMIT + 2);
      expect_true(expired_at[t] == start + NEAR_LIMIT, "ends of other threads cancelled an expiry");
    end
    finish_test();
  endtask

  // Every thread dispatched back to back expires back to back
  task automatic test_back_to_back();
    longint limits[2] = '{25, 3};
    start_test("back_to_back");
    foreach (limits[i]) begin
      thread_t order [NUM_THREADS];
      longint  start;
      set_limit(limits[i]);
      wait_cycles(LIMIT_DELAY + 1);
      for (int t = 0; t < NUM_THREADS; t++) begin
        order[t] = thread_t'(t);
      end
      for (int t = NUM_THREADS - 1; t > 0; t--) begin
        thread_t j;
        thread_t swap;
        j        = thread_t'(below(t + 1));
        swap     = order[t];
        order[t] = order[j];
        order[j] = swap;
      end
      start = model_cycle;
      for (int t = 0; t < NUM_THREADS; t++) begin
        dispatch(order[t], stamp_t'(rand32()));
        tick();
      end
      wait_until(start + longint'(NUM_THREADS) + limits[i] + 2);
      for (int t = 0; t < NUM_THREADS; t++) begin
        expect_true(expired_at[order[t]] == start + longint'(t) + limits[i], $sformatf(
                    "dispatch %0d (thread %0d) expired in %0d, expected %0d",
                    t,
                    order[t],
                    expired_at[order[t]],
                    start + longint'(t) + limits[i]
                    ));
      end
    end
    finish_test();
  endtask

  // Lowering the limit below many elapsed times drains them lowest thread first
  task automatic test_limit_lowered();
    longint change;
    thread_t expected_order[$];
    int skipped;
    int late;
    start_test("limit_lowered");
    set_limit(5000);
    wait_cycles(LIMIT_DELAY + 1);
    for (int i = 0; i < 128; i++) begin
      if (chance(50)) begin
        int t;
        t = pick_idle_thread();
        if (t >= 0) begin
          dispatch(thread_t'(t), stamp_t'(rand32()));
        end
      end
      tick();
    end
    wait_cycles(300);

    change = model_cycle;
    set_limit(100);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (live[t]) begin
        expected_order.push_back(thread_t'(t));
      end
    end
    tick();

    // A late dispatch and an end in the middle of the burst
    late = -1;
    while (late < 0) begin
      late = pick_idle_thread();
    end
    dispatch(thread_t'(late), stamp_t'(rand32()));
    wait_until(change + LIMIT_DELAY + 4);
    skipped = 8;
    end_thread(1, expected_order[skipped], END_COMPLETE);
    wait_until(change + LIMIT_DELAY + longint'(expected_order.size()) + 2);

    for (int i = 0; i < expected_order.size(); i++) begin
      longint expected;
      if (i == skipped) begin
        expect_true(expired_at[expected_order[i]] < 0, "ended thread expired in the burst");
        continue;
      end
      expected = change + LIMIT_DELAY + longint'(i) - ((i > skipped) ? 1 : 0);
      expect_true(expired_at[expected_order[i]] == expected, $sformatf(
                  "burst position %0d (thread %0d) expired in %0d, expected %0d",
                  i,
                  expected_order[i],
                  expired_at[expected_order[i]],
                  expected
                  ));
    end
    wait_cycles(120);
    expect_true(expired_at[late] == change + 1 + 100, "thread dispatched in the burst");
    finish_test();
  endtask

  // Raising the limit delays a thread that is not yet due and keeps one that is
  task automatic test_limit_raised();
    thread_t t;
    longint  start;
    longint  total;
    start_test("limit_raised");
    set_limit(100);
    wait_cycles(LIMIT_DELAY + 1);
    t = thread_t'(rand32());
    start = model_cycle;
    dispatch(t, stamp_t'(rand32()));
    wait_until(start + 50);
    set_limit(300);
    wait_until(start + 302);
    expect_true(expired_at[t] == start + 300, $sformatf(
                "raised limit: expired in %0d, expected %0d", expired_at[t], start + 300));

    // Raise in the cycle the burst becomes due, then in the middle of it
    for (int round = 0; round < 2; round++) begin
      longint change;
      set_limit(2000);
      wait_cycles(LIMIT_DELAY + 1);
      for (int i = 0; i < 40; i++) begin
        dispatch(thread_t'(i * 5 + round), stamp_t'(rand32()));
        tick();
      end
      wait_cycles(200);
      total  = expiry_total;
      change = model_cycle;
      set_limit(50);
      tick();
      if (round == 1) begin
        wait_until(change + LIMIT_DELAY + 10);
      end
      set_limit(LIMIT_MAX);
      wait_cycles(60);
      expect_true(
          expiry_total - total == 40, $sformatf(
          "round %0d: %0d of 40 due threads expired after the raise", round, expiry_total - total));
    end
    finish_test();
  endtask

  // NEAR_LIMIT 0 stops new expiries, due threads still drain
  task automatic test_limit_zero();
    longint change;
    longint total;
    start_test("limit_zero");
    total = expiry_total;
    set_limit(0);
    wait_cycles(LIMIT_DELAY + 1);
    for (int i = 0; i < 10; i++) begin
      dispatch(thread_t'(i * 17), stamp_t'(rand32()));
      tick();
    end
    wait_cycles(2000);
    expect_true(expiry_total == total, "expiry with the watchdog disabled");

    change = model_cycle;
    set_limit(500);
    wait_until(change + LIMIT_DELAY + 12);
    for (int i = 0; i < 10; i++) begin
      expect_true(expired_at[i*17] == change + LIMIT_DELAY + longint'(i), $sformatf(
                  "thread %0d expired in %0d after enable in %0d", i * 17, expired_at[i*17], change
                  ));
    end

    // Disable in the middle of a burst
    for (int i = 0; i < 30; i++) begin
      dispatch(thread_t'(i * 7 + 1), stamp_t'(rand32()));
      tick();
    end
    wait_cycles(100);
    total  = expiry_total;
    change = model_cycle;
    set_limit(20);
    wait_until(change + LIMIT_DELAY + 5);
    set_limit(0);
    dispatch(thread_t'(255), stamp_t'(rand32()));
    wait_cycles(3000);
    expect_true(expiry_total - total == 30, "due threads dropped by a disable");
    expect_true(expired_at[255] < 0, "thread dispatched while disabled expired");
    finish_test();
  endtask

  // A second dispatch of an armed thread restarts its watchdog
  task automatic test_redispatch();
    thread_t t;
    longint  start;
    start_test("redispatch");
    set_limit(REDISPATCH_LIMIT);
    wait_cycles(LIMIT_DELAY + 1);
    t = thread_t'(rand32());
    dispatch(t, stamp_t'(rand32()));
    wait_cycles(20);
    start = model_cycle;
    dispatch(t, stamp_t'(rand32()));
    wait_until(start + REDISPATCH_LIMIT + 2);
    expect_true(expired_at[t] == start + REDISPATCH_LIMIT,
                "redispatch did not restart the watchdog");

    // Redispatch in the cycle the old expiry is picked, and in its expiry cycle
    for (int offset = -1; offset <= 0; offset++) begin
      longint first;
      first = model_cycle;
      dispatch(t, stamp_t'(rand32()));
      wait_until(first + REDISPATCH_LIMIT + longint'(offset));
      start = model_cycle;
      dispatch(t, stamp_t'(rand32()));
      wait_until(start + REDISPATCH_LIMIT + 2);
      expect_true(expired_at[t] == start + REDISPATCH_LIMIT, $sformatf(
                  "redispatch at offset %0d: expired in %0d, expected %0d",
                  offset,
                  expired_at[t],
                  start + REDISPATCH_LIMIT
                  ));
    end
    finish_test();
  endtask

  // Threads left armed across the time base while the watchdog is disabled, then a wrap
  task automatic test_aged_and_wrap();
    localparam longint ShortLimit = 2000;
    thread_t old_thread;
    thread_t mid_thread;
    thread_t edge_thread;
    thread_t new_thread;
    longint  old_start;
    longint  new_start;
    longint  change;
    longint  wrap_cycle;
    start_test("aged_and_wrap");
    old_thread  = 8'd200;
    mid_thread  = 8'd100;
    edge_thread = 8'd150;
    new_thread  = 8'd7;
    set_limit(0);
    wait_cycles(LIMIT_DELAY + 1);
    old_start = model_cycle;
    dispatch(old_thread, stamp_t'(rand32()));
    wait_cycles(700000);
    dispatch(mid_thread, stamp_t'(rand32()));

    // This one is just past 2^20 cycles when the limit returns, likely before it is aged
    wait_until(old_start + (longint'(1) << (WDOG_W + 1)) + 201000 - (longint'(1) << WDOG_W) - 5000);
    dispatch(edge_thread, stamp_t'(rand32()));
    wait_until(old_start + (longint'(1) << (WDOG_W + 1)) + 200000);

    // The oldest thread is past 2^21 cycles, where a plain wrapped compare misses it
    new_start = model_cycle;
    dispatch(new_thread, stamp_t'(rand32()));
    wait_cycles(1000);
    change = model_cycle;
    set_limit(ShortLimit);
    wait_until(change + LIMIT_DELAY + 4);
    expect_true(expired_at[mid_thread] == change + LIMIT_DELAY, "aged thread missed");
    expect_true(expired_at[edge_thread] == change + LIMIT_DELAY + 1, "thread past 2^20 missed");
    expect_true(expired_at[old_thread] == change + LIMIT_DELAY + 2, "older aged thread missed");
    expect_true(expired_at[new_thread] < 0, "young thread expired early");
    wait_until(new_start + ShortLimit + 2);
    expect_true(expired_at[new_thread] == new_start + ShortLimit, "young thread expiry");

    // Longest limit
    set_limit(LIMIT_MAX);
    wait_cycles(LIMIT_DELAY + 1);
    new_start = model_cycle;
    dispatch(new_thread, stamp_t'(rand32()));
    wait_until(new_start + LIMIT_MAX + 2);
    expect_true(
        expired_at[new_thread] == new_start + LIMIT_MAX, $sformatf(
        "longest limit: expired in %0d, expected %0d", expired_at[new_thread], new_start + LIMIT_MAX
        ));

    // Random traffic across the wrap of a time base of up to 22 bits
    wrap_cycle = longint'(1) << (WDOG_W + 2);
    set_limit(300);
    wait_until(wrap_cycle - 3000);
    tracker_ends = 1'b1;
    random_traffic(6000, 0, 0, 0);
    finish_test();
  endtask

  // Up to two events logged per cycle, lowest slot first
  task automatic test_log_order();
    err_log_t first;
    err_log_t second;
    start_test("log_order");
    set_limit(0);
    for (int s = 0; s < SLOTS; s++) begin
      raise_event(s, err_kind_e'(s + 3), thread_t'(s * 11), 16'(s * 257));
    end
    tick();
    expect_true(log_count == 2 && log_overflow, "six events: two logged and overflow set");
    first   = log_entry;
    log_pop = 1'b1;
    tick();
    second = log_entry;
    expect_true(first == err_log_t
'{kind: err_kind_e'(3), reserved: 4'b0, thread: 8'd0, aux: 16'd0}, "first entry is not slot 0");
    expect_true(second == err_log_t
'{kind: err_kind_e'(4), reserved: 4'b0, thread: 8'd11, aux: 16'd257},
                "second entry is not slot 1");
    log_pop = 1'b1;
    log_overflow_clear = 1'b1;
    tick();
    expect_true(!log_valid && !log_overflow, "log not drained and cleared");

    // Two of the higher slots
    raise_event(5, ERR_SEM_REVOKE, 8'd5, 16'd5);
    raise_event(3, ERR_FLUSH, 8'd3, 16'd3);
    tick();
    expect_true(log_entry.kind == ERR_FLUSH && log_count == 2 && !log_overflow,
                "slot 3 before slot 5");

    // Random patterns with steady popping
    for (int i = 0; i < 3000; i++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (chance(12)) begin
          random_event(s);
        end
      end
      log_pop = chance(70);
      log_overflow_clear = chance(5);
      tick();
    end
    finish_test();
  endtask

  // Full log, overflow, clear and pop at full
  task automatic test_log_full();
    start_test("log_full");
    set_limit(0);
    for (int i = 0; i < LOG_DEPTH; i++) begin
      raise_event(int'(below(SLOTS)), err_kind_e'(i), thread_t'(i), 16'(i));
      tick();
    end
    expect_true(log_count == 6'(LOG_DEPTH) && !log_overflow, "log not full");

    // Pop and write at full
    log_pop = 1'b1;
    raise_event(2, ERR_TAIL, 8'd77, 16'd77);
    tick();
    expect_true(log_count == 6'(LOG_DEPTH) && !log_overflow, "pop and write at full");

    // Pop and two writes at full
    log_pop = 1'b1;
    raise_event(0, ERR_LATE, 8'd78, 16'd78);
    raise_event(4, ERR_LATE, 8'd79, 16'd79);
    tick();
    expect_true(log_count == 6'(LOG_DEPTH) && log_overflow, "second write at full not lost");

    // Clear and overflow in one cycle, then clear alone
    log_overflow_clear = 1'b1;
    raise_event(1, ERR_UNKNOWN, 8'd80, 16'd80);
    tick();
    expect_true(log_overflow, "clear won over a new overflow");
    log_overflow_clear = 1'b1;
    tick();
    expect_true(!log_overflow, "overflow not cleared");

    // Drain, then pop on empty
    for (int i = 0; i < LOG_DEPTH + 4; i++) begin
      log_pop = 1'b1;
      tick();
    end
    expect_true(log_count == 0 && !log_valid && log_entry == '0, "log not empty after drain");

    // Three events a cycle against a slow reader
    for (int i = 0; i < 400; i++) begin
      for (int s = 0; s < 3; s++) begin
        random_event(int'(below(SLOTS)));
      end
      log_pop = chance(30);
      log_overflow_clear = chance(10);
      tick();
    end
    finish_test();
  endtask

  // Event counts per kind
  task automatic test_counts();
    start_test("counts");
    set_limit(0);
    for (int s = 0; s < SLOTS; s++) begin
      raise_event(s, ERR_TIMEOUT, thread_t'(s), 16'(s));
    end
    #1;
    expect_true(err_count[ERR_TIMEOUT] == 6, "six events of one kind");
    tick();
    for (int k = 0; k < ERR_KINDS; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        raise_event(s, err_kind_e'((k + s / 2) % ERR_KINDS), thread_t'(k), 16'(s));
      end
      log_pop = 1'b1;
      tick();
    end
    for (int i = 0; i < 2000; i++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (chance(40)) begin
          raise_event(s, err_kind_e'(below(4)), thread_t'(rand32()), 16'(rand32()));
        end
      end
      log_pop = chance(50);
      tick();
    end
    finish_test();
  endtask

  // Random dispatch, end, limit and event traffic
  task automatic random_traffic(int cycles, int reset_per_million, int max_limit, int zero_share);
    for (int i = 0; i < cycles; i++) begin
      int t;

      if (reset_per_million > 0 && below(1000000) < reset_per_million) begin
        apply_reset(1 + int'(below(3)));
      end

      if (max_limit > 0 && chance(1)) begin
        if (below(100) < zero_share) begin
          set_limit(0);
        end else begin
          case (below(
              4
          ))
            0: set_limit(longint'(below(8)) + 1);
            1: set_limit(longint'(below(64)) + 1);
            2: set_limit(longint'(below(max_limit)) + 1);
            default: set_limit((wdog_limit > 1) ? longint'(wdog_limit) / 2 : 1);
          endcase
        end
      end

      if (chance(60)) begin
        t = chance(5) ? int'(below(NUM_THREADS)) : pick_idle_thread();
        if (t >= 0) begin
          dispatch(thread_t'(t), stamp_t'(rand32()));
        end
      end

      tracker_end_slot();
      for (int s = 0; s < END_SLOTS; s++) begin
        if (s != 2 && chance(10)) begin
          t = chance(20) ? int'(below(NUM_THREADS)) : pick_live_thread();
          if (t >= 0 && !(dispatch_fire && dispatch_thread == thread_t'(t) && chance(50))) begin
            end_thread(s, thread_t'(t), end_kind_e'(below(3)));
          end
        end
      end

      if (chance(3)) begin
        for (int s = 0; s < SLOTS; s++) begin
          random_event(s);
        end
      end else begin
        for (int s = 0; s < SLOTS; s++) begin
          if (chance(10)) begin
            random_event(s);
          end
        end
      end
      log_pop = chance(35);
      log_overflow_clear = chance(1);
      tick();
    end
  endtask

  task automatic test_random();
    start_test("random");
    tracker_ends = 1'b1;
    set_limit(40);
    random_traffic(60000, 80, 200, 5);
    set_limit(8);
    random_traffic(30000, 80, 16, 10);
    set_limit(1000);
    random_traffic(30000, 80, 3000, 20);
    finish_test();
  endtask

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) begin
      seed = 64'd20261220;
    end
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) begin
      rng_state = 1;
    end
    $display("tb_err: seed %0d", seed);

    expiry_total = 0;
    wdog_limit   = '0;
    clear_pulses();
    model_reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      live[t]          = 1'b0;
      expire_end_at[t] = -1;
    end

    test_expiry_cycle();
    test_end_near_expiry();
    test_back_to_back();
    test_limit_lowered();
    test_limit_raised();
    test_limit_zero();
    test_redispatch();
    test_log_order();
    test_log_full();
    test_counts();
    test_random();
    if (!$test$plusargs("skip_long")) begin
      test_aged_and_wrap();
    end

    $display("tb_err: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0) begin
      $fatal(1, "tb_err: %0d errors", errors);
    end
    $finish;
  end

endmodule
