// Unit testbench of the dispatcher, with models of the tracker, the thread pool and the cores
module tb_dsp;
  import adc_pkg::*;

  // The specification asks for room for at least this many dispatches between issue and bus
  localparam int unsigned MIN_CREDIT = 4;
  localparam int unsigned EPOCH_LSB = STAMP_W - EPOCH_W;
  localparam int unsigned EPOCH_SIZE = 1 << EPOCH_LSB;

  logic                      clk;
  logic                      rst_n;
  logic                      enable;
  thread_mask_t              thread_enable;
  logic                      desc_valid;
  logic                      desc_ready;
  desc_t                     desc;
  class_e                    desc_class;
  thread_mask_t              free_set;
  logic         [EPOCHS-1:0] epoch_live;
  logic                      link_valid;
  logic                      link_ready;
  link_req_t                 link;
  logic                      linked_valid;
  thread_t                   linked_thread;
  logic                      dsp_valid;
  logic                      dsp_ready;
  dispatch_t                 dsp_data;
  logic                      dispatch_fire;
  thread_t                   dispatch_thread;
  stamp_t                    dispatch_stamp;
  logic         [THREAD_W:0] free_count;
  logic                      count_valid;
  class_e                    count_class;

  adc_dsp u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .enable_i              (enable),
      .thread_enable_i       (thread_enable),
      .desc_valid_i          (desc_valid),
      .desc_ready_o          (desc_ready),
      .desc_i                (desc),
      .desc_class_i          (desc_class),
      .free_set_i            (free_set),
      .epoch_live_i          (epoch_live),
      .link_valid_o          (link_valid),
      .link_ready_i          (link_ready),
      .link_o                (link),
      .linked_valid_i        (linked_valid),
      .linked_thread_i       (linked_thread),
      .dsp_valid_o           (dsp_valid),
      .dsp_ready_i           (dsp_ready),
      .dsp_data_o            (dsp_data),
      .dispatch_fire_o       (dispatch_fire),
      .dispatch_thread_o     (dispatch_thread),
      .dispatch_stamp_o      (dispatch_stamp),
      .free_count_o          (free_count),
      .dispatch_count_valid_o(count_valid),
      .dispatch_count_class_o(count_class)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Random numbers, the same stream in every simulator
  int unsigned rng;

  function automatic int unsigned next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (next_rand() % 100) < percent;
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return low + next_rand() % (high - low + 1);
  endfunction

  function automatic thread_mask_t random_mask();
    thread_mask_t mask;
    for (int bit_index = 0; bit_index < int'(NUM_THREADS); bit_index += 32) begin
      mask = (mask << 32) | thread_mask_t'(next_rand());
    end
    return mask;
  endfunction

  function automatic desc_t random_desc();
    logic [$bits(desc_t)-1:0] word;
    for (int bit_index = 0; bit_index < $bits(desc_t); bit_index += 32) begin
      word = (word << 32) | $bits(desc_t)'(next_rand());
    end
    return desc_t'(word);
  endfunction

  // Stimulus settings, changed by each test
  int unsigned               valid_percent;
  int unsigned               link_ready_percent;
  int unsigned               dsp_ready_percent;
  int unsigned               link_latency_min;
  int unsigned               link_latency_max;
  int unsigned               residence_min;
  int unsigned               residence_max;
  logic                      enable_next;
  thread_mask_t              thread_enable_next;
  // Thread enable as the dispatcher registered it, one cycle behind the port
  thread_mask_t              thread_enable_seen;
  logic         [EPOCHS-1:0] epoch_force;

  // Reference model of the pool, the round-robin pointer and the sequence counter
  bit                        model_free          [NUM_THREADS];
  int                        model_last_core;
  // Expected offer of this cycle, chosen from the previous cycle's eligible threads less the
  // thread dispatched in that cycle. After reset the first view holds every thread.
  int                        offer_thread;
  bit                        offer_tie;
  bit                        view_reset;
  int unsigned               model_seq;
  link_req_t                 expect_link         [          $];
  dispatch_t                 expect_sent         [          $];
  dispatch_t                 expect_linked       [          $];
  dispatch_t                 expect_bus          [          $];
  int unsigned               outstanding;

  // Tracker model: links in acceptance order, each after its own latency
  thread_t                   link_due_thread     [          $];
  longint                    link_due_cycle      [          $];
  longint                    last_due;

  // Core model: a thread returns to the pool after its residence
  longint                    thread_done_at      [NUM_THREADS];
  bit                        thread_running      [NUM_THREADS];
  bit                        thread_linked       [NUM_THREADS];
  stamp_t                    thread_stamp        [NUM_THREADS];

  // Statistics of the current test
  longint                    cycle_count;
  int unsigned               errors;
  int unsigned               issued;
  int unsigned               dispatched;
  int unsigned               epoch_stall_cycles;
  int unsigned               credit_stall_cycles;
  int unsigned               max_outstanding;
  int unsigned               tie_picks;
  int unsigned               late_view_picks;
  int unsigned               prev_free_count;
  int unsigned               pool_free_count;
  bit                        in_reset;
  bit                        first_cycle;
  int unsigned               serial;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $error("tb_dsp: %s (time %0t)", msg, $time);
  endtask

  function automatic int unsigned model_free_count();
    int unsigned count;
    count = 0;
    for (int t = 0; t < int'(NUM_THREADS); t++) count += model_free[t];
    return count;
  endfunction

  function automatic logic [EPOCHS-1:0] live_epochs();
    logic [EPOCHS-1:0] live;
    live = epoch_force;
    for (int t = 0; t < int'(NUM_THREADS); t++) begin
      if (thread_linked[t]) live[thread_stamp[t][STAMP_W-1:EPOCH_LSB]] = 1'b1;
    end
    return live;
  endfunction

  function automatic bit guard_blocks();
    logic [EPOCH_W-1:0] epoch;
    epoch = model_seq[STAMP_W-1:EPOCH_LSB];
    return (model_seq[EPOCH_LSB-1:0] == '0) && epoch_live[EPOCH_W'(epoch+EPOCHS/2)];
  endfunction

  // Eligible threads of a core in a view
  function automatic int count_in(input bit view[NUM_THREADS], int core);
    int count;
    count = 0;
    for (int slot = 0; slot < int'(THREADS_PER_CORE); slot++) begin
      count += view[core*THREADS_PER_CORE+slot];
    end
    return count;
  endfunction

  function automatic int most_in(input bit view[NUM_THREADS]);
    int best;
    best = 0;
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      int count;
      count = count_in(view, core);
      if (count > best) best = count;
    end
    return best;
  endfunction

  // Choice from a view of eligible threads: the core with the most of them, round-robin among
  // equals starting after the last chosen core, and its lowest eligible thread
  function automatic int pick_from(input bit view[NUM_THREADS]);
    int best;
    best = most_in(view);
    if (best == 0) return -1;
    for (int step = 1; step <= int'(NUM_CORES); step++) begin
      int core;
      core = (model_last_core + step) % NUM_CORES;
      if (count_in(view, core) == best) begin
        for (int slot = 0; slot < int'(THREADS_PER_CORE); slot++) begin
          if (view[core*THREADS_PER_CORE+slot]) return core * THREADS_PER_CORE + slot;
        end
      end
    end
    return -1;
  endfunction

  function automatic bit tie_in(input bit view[NUM_THREADS]);
    int ties;
    int best;
    ties = 0;
    best = most_in(view);
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      if (count_in(view, core) == best) ties++;
    end
    return ties > 1;
  endfunction

  task automatic model_reset();
    for (int t = 0; t < int'(NUM_THREADS); t++) begin
      model_free[t]     = 1'b1;
      thread_running[t] = 1'b0;
      thread_linked[t]  = 1'b0;
    end
    model_last_core = NUM_CORES - 1;
    model_seq = 0;
    offer_thread = -1;
    offer_tie = 1'b0;
    view_reset = 1'b1;
    expect_link.delete();
    expect_sent.delete();
    expect_linked.delete();
    expect_bus.delete();
    link_due_thread.delete();
    link_due_cycle.delete();
    outstanding = 0;
    last_due = 0;
    prev_free_count = NUM_THREADS;
    pool_free_count = NUM_THREADS;
  endtask

  // Inputs change after the falling edge
  bit desc_taken;

  task automatic drive();
    if (desc_taken || !desc_valid) begin
      desc_taken = 1'b0;
      desc_valid = chance(valid_percent);
      serial++;
      desc = random_desc();
      desc.opaque[31:0] = serial;
      case (next_rand() % 3)
        0: desc_class = CLASS_DATA;
        1: desc_class = CLASS_CTRL;
        default: desc_class = CLASS_TIMER;
      endcase
    end
    enable             = enable_next;
    thread_enable_seen = thread_enable;
    thread_enable      = thread_enable_next;
    link_ready    = chance(link_ready_percent);
    dsp_ready     = chance(dsp_ready_percent);

    linked_valid  = 1'b0;
    linked_thread = '0;
    if (!in_reset && link_due_cycle.size() != 0 && link_due_cycle[0] <= cycle_count) begin
      linked_valid  = 1'b1;
      linked_thread = link_due_thread[0];
    end

    free_set = '0;
    if (!in_reset) begin
      for (int t = 0; t < int'(NUM_THREADS); t++) begin
        if (thread_running[t] && thread_done_at[t] <= cycle_count) free_set[t] = 1'b1;
      end
    end
    epoch_live = live_epochs();
  endtask

  task automatic sample_and_check();
    bit desc_fire;
    bit link_fire;
    bit bus_fire;
    cycle_count++;

    if (in_reset || !rst_n) begin
      if (desc_ready) fail("desc_ready in reset");
      if (link_valid) fail("link_valid in reset");
      if (dsp_valid) fail("dsp_valid in reset");
      first_cycle  = 1'b1;
      offer_thread = -1;
      view_reset   = 1'b1;
      return;
    end

    desc_fire = desc_valid && desc_ready;
    link_fire = link_valid && link_ready;
    bus_fire  = dsp_valid && dsp_ready;

    // Intake decision against the offer chosen in the previous cycle
    begin
      bit view[NUM_THREADS];
      bit offered;
      bit blocked;
      for (int t = 0; t < int'(NUM_THREADS); t++) begin
        view[t] = view_reset || (model_free[t] && thread_enable_seen[t]);
      end
      view_reset = 1'b0;
      offered = (offer_thread >= 0) && view[offer_thread];
      blocked = guard_blocks();
      if (desc_ready && (first_cycle || !enable || !offered || blocked)) begin
        fail($sformatf(
             "ready without cause: first %b enable %b offer %0d offered %b guard %b",
             first_cycle,
             enable,
             offer_thread,
             offered,
             blocked
             ));
      end
      if (!desc_ready && !first_cycle && enable && offered && !blocked &&
          outstanding < MIN_CREDIT) begin
        fail($sformatf("stalled with %0d dispatches outstanding", outstanding));
      end
      if (desc_valid && blocked && enable && offered) epoch_stall_cycles++;
      if (desc_valid && !desc_ready && !blocked && enable && offered && !first_cycle) begin
        credit_stall_cycles++;
      end
      if (desc_fire && offered) begin
        link_req_t exp_link;
        dispatch_t exp_dispatch;
        // A choice made on this cycle's own view would differ here
        if (pick_from(view) != offer_thread) late_view_picks++;
        exp_link.thread     = thread_t'(offer_thread);
        exp_link.domain     = desc.domain;
        exp_link.stamp      = model_seq[STAMP_W-1:0];
        exp_link.cls        = desc_class;
        exp_link.handle     = desc.handle;
        exp_link.length     = desc.length;
        exp_dispatch.thread = thread_t'(offer_thread);
        exp_dispatch.cls    = desc_class;
        exp_dispatch.seq    = model_seq;
        exp_dispatch.desc   = desc;
        expect_link.push_back(exp_link);
        expect_sent.push_back(exp_dispatch);
        model_free[offer_thread] = 1'b0;
        view[offer_thread] = 1'b0;
        model_last_core = offer_thread / THREADS_PER_CORE;
        model_seq++;
        outstanding++;
        issued++;
        if (offer_tie) tie_picks++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        desc_taken = 1'b1;
      end
      offer_thread = pick_from(view);
      offer_tie    = tie_in(view);
    end

    // Link channel
    if (link_valid) begin
      if (expect_link.size() == 0) fail("link request with nothing issued");
      else if (link !== expect_link[0]) begin
        fail($sformatf("link %p, expected %p", link, expect_link[0]));
      end
    end
    if (link_fire && expect_link.size() != 0) begin
      longint due;
      void'(expect_link.pop_front());
      expect_linked.push_back(expect_sent.pop_front());
      due = cycle_count + longint'(between(link_latency_min, link_latency_max));
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      link_due_thread.push_back(link.thread);
      link_due_cycle.push_back(due);
    end
    if (linked_valid) begin
      thread_linked[linked_thread] = 1'b1;
      thread_stamp[linked_thread]  = expect_linked[0].seq[STAMP_W-1:0];
      expect_bus.push_back(expect_linked.pop_front());
      void'(link_due_thread.pop_front());
      void'(link_due_cycle.pop_front());
    end

    // Dispatch bus
    if (dsp_valid) begin
      if (expect_bus.size() == 0) fail("dispatch presented before it was linked");
      else if (dsp_data !== expect_bus[0]) fail("dispatch payload differs");
    end
    if (dispatch_fire !== bus_fire || count_valid !== bus_fire) fail("dispatch pulses wrong");
    if (bus_fire && expect_bus.size() != 0) begin
      if (dispatch_thread !== expect_bus[0].thread ||
          dispatch_stamp !== expect_bus[0].seq[STAMP_W-1:0] ||
          count_class !== expect_bus[0].cls) begin
        fail("dispatch handshake side outputs differ");
      end
      thread_running[expect_bus[0].thread] = 1'b1;
      thread_done_at[expect_bus[0].thread] = cycle_count +
          longint'(between(residence_min, residence_max));
      void'(expect_bus.pop_front());
      outstanding--;
      dispatched++;
    end

    // Threads returned to the pool
    for (int t = 0; t < int'(NUM_THREADS); t++) begin
      if (free_set[t]) begin
        model_free[t]     = 1'b1;
        thread_running[t] = 1'b0;
        thread_linked[t]  = 1'b0;
      end
    end

    // Free count is registered from the pool register, so it trails the pool by one cycle
    if (free_count !== (THREAD_W + 1)'(prev_free_count)) begin
      fail($sformatf("free count %0d, expected %0d", free_count, prev_free_count));
    end
    prev_free_count = pool_free_count;
    pool_free_count = model_free_count();
    first_cycle = 1'b0;
  endtask

  task automatic run(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      drive();
      #0.5;
      sample_and_check();
    end
  endtask

  task automatic settle();
    valid_percent = 0;
    link_ready_percent = 100;
    dsp_ready_percent = 100;
    run(60);
  endtask

  // Asserted between edges and released after a falling edge, then the first cycle is run here
  task automatic do_reset(int unsigned cycles_low);
    #0.3;
    rst_n    = 1'b0;
    in_reset = 1'b1;
    model_reset();
    repeat (cycles_low) begin
      @(negedge clk);
      drive();
      #0.5;
      sample_and_check();
    end
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    drive();
    desc_valid = 1'b1;
    #0.5;
    sample_and_check();
    if (desc_taken) fail("descriptor taken in the first cycle after reset");
    run(1);
    if (!desc_taken && enable && thread_enable_seen[0]) begin
      fail("descriptor offered in the first cycle after reset not taken in the second");
    end
  endtask

  int unsigned passed;
  int unsigned failed;

  task automatic begin_test();
    errors = 0;
    issued = 0;
    dispatched = 0;
    epoch_stall_cycles = 0;
    credit_stall_cycles = 0;
    max_outstanding = 0;
    tie_picks = 0;
    late_view_picks = 0;
  endtask

  task automatic end_test(string name, bit extra_ok);
    if (errors == 0 && extra_ok && dispatched > 0) begin
      passed++;
      $display("tb_dsp: PASS %s (%0d issued, %0d dispatched)", name, issued, dispatched);
    end else begin
      failed++;
      $display("tb_dsp: FAIL %s (%0d errors)", name, errors);
    end
  endtask

  task automatic defaults();
    valid_percent      = 100;
    link_ready_percent = 100;
    dsp_ready_percent  = 100;
    link_latency_min   = 2;
    link_latency_max   = 2;
    residence_min      = 100;
    residence_max      = 300;
    enable_next        = 1'b1;
    thread_enable_next = '1;
    epoch_force        = '0;
  endtask

  int unsigned seed;
  int unsigned window_start;
  bit          guard_ok;
  bit          credit_ok;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng           = 32'h6C07_8965 ^ (seed * 32'h9E37_79B9);
    passed        = 0;
    failed        = 0;
    serial        = 0;
    cycle_count   = 0;
    desc_taken    = 1'b0;
    desc_valid    = 1'b0;
    desc          = '0;
    desc_class    = CLASS_DATA;
    free_set      = '0;
    epoch_live    = '0;
    link_ready    = 1'b0;
    dsp_ready     = 1'b0;
    linked_valid  = 1'b0;
    linked_thread = '0;
    defaults();
    enable        = 1'b1;
    thread_enable = '1;
    rst_n         = 1'b0;
    in_reset      = 1'b1;
    model_reset();
    repeat (3) @(negedge clk);

    // First dispatch after reset, then one per core in core order
    begin_test();
    valid_percent = 100;
    residence_min = 2000;
    residence_max = 2000;
    rst_n    = 1'b1;
    in_reset = 1'b0;
    first_cycle = 1'b1;
    drive();
    #0.5;
    sample_and_check();
    run(NUM_CORES + 20);
    end_test("one thread per core in turn", issued == NUM_CORES + 20 && tie_picks >= NUM_CORES);
    valid_percent = 0;
    residence_min = 1;
    residence_max = 1;
    run(2100);

    // Back-to-back dispatches at one per cycle. Residence times below are fractions of the pool,
    // so that the reduced sizes see the same load.
    begin_test();
    defaults();
    residence_min = NUM_THREADS / 12;
    residence_max = NUM_THREADS / 4;
    run(100);
    window_start = dispatched;
    run(2000);
    end_test("one dispatch per cycle", dispatched - window_start >= 1990);
    settle();
    for (int latency = 3; latency <= 8; latency++) begin
      defaults();
      residence_min = NUM_THREADS / 12;
      residence_max = NUM_THREADS / 4;
      link_latency_min = latency;
      link_latency_max = latency;
      run(100);
      window_start = dispatched;
      run(1000);
      $display("tb_dsp: link latency %0d cycles, %0d dispatches in 1000 cycles", latency,
               dispatched - window_start);
      settle();
    end

    // Pool runs dry and refills
    begin_test();
    defaults();
    residence_min = NUM_THREADS + NUM_THREADS / 6;
    residence_max = NUM_THREADS * 7 / 2;
    run(3000);
    settle();
    end_test("pool exhaustion", issued > 4 * NUM_THREADS);

    // Backpressure on the link and the bus, with slow and uneven link latency
    begin_test();
    defaults();
    valid_percent      = 80;
    link_ready_percent = 60;
    dsp_ready_percent  = 70;
    link_latency_min   = 1;
    link_latency_max   = 7;
    residence_min      = NUM_THREADS / 25 + 1;
    residence_max      = NUM_THREADS * 3 / 2;
    run(6000);
    settle();
    end_test("random backpressure", credit_stall_cycles > 0);

    // Bus stalled for a long time: issue stops on credit, then drains in order
    begin_test();
    defaults();
    dsp_ready_percent = 0;
    run(100);
    credit_ok = (max_outstanding >= MIN_CREDIT) && (dispatched == 0) && (issued == max_outstanding);
    dsp_ready_percent = 100;
    run(50);
    settle();
    end_test("credit limit", credit_ok && dispatched >= MIN_CREDIT);

    // Thread enable mask and dispatch enable changed in traffic
    begin_test();
    defaults();
    residence_min = 5;
    residence_max = NUM_THREADS * 3 / 4;
    for (int step = 0; step < 40; step++) begin
      case (next_rand() % 4)
        0: thread_enable_next = '1;
        1: thread_enable_next = random_mask();
        2: thread_enable_next = '0;
        default: begin
          thread_enable_next = '1;
          for (int core = 0; core < int'(NUM_CORES); core++) begin
            if (chance(50)) thread_enable_next[core*THREADS_PER_CORE+:THREADS_PER_CORE] = '0;
          end
        end
      endcase
      enable_next = chance(80);
      run(between(10, 120));
    end
    defaults();
    settle();
    end_test("thread and dispatch enable", issued > 2 * NUM_THREADS);

    // Reset under traffic, with a descriptor offered in the first cycle after it
    begin_test();
    defaults();
    valid_percent = 90;
    link_ready_percent = 70;
    dsp_ready_percent = 70;
    link_latency_max = 5;
    residence_min = 5;
    residence_max = 100;
    for (int step = 0; step < 10; step++) begin
      run(between(20, 300));
      do_reset(between(1, 4));
    end
    settle();
    end_test("reset under traffic", 1'b1);

    // Stamp-span guard: the first stamp of an epoch waits while the epoch four back is live
    begin_test();
    defaults();
    residence_min = 1;
    residence_max = 40;
    guard_ok = 1'b1;
    for (int boundary = 1; boundary <= 3; boundary++) begin
      while (model_seq < boundary * EPOCH_SIZE - 20) run(1);
      if (boundary != 2) begin
        epoch_force[(boundary+EPOCHS/2)%EPOCHS] = 1'b1;
        run(200);
        if (model_seq != boundary * EPOCH_SIZE) guard_ok = 1'b0;
        epoch_force = '0;
      end
      run(100);
      if (model_seq < boundary * EPOCH_SIZE + 50) guard_ok = 1'b0;
    end
    settle();
    end_test("stamp-span guard", guard_ok && epoch_stall_cycles > 300);

    // Long random run with everything changing
    begin_test();
    for (int step = 0; step < 60; step++) begin
      defaults();
      valid_percent      = between(20, 100);
      link_ready_percent = between(30, 100);
      dsp_ready_percent  = between(30, 100);
      link_latency_min   = between(1, 3);
      link_latency_max   = link_latency_min + between(0, 6);
      residence_min      = between(1, 50);
      residence_max      = residence_min + between(0, 600);
      if (chance(20)) thread_enable_next = random_mask();
      enable_next = chance(90);
      run(between(100, 600));
      if (chance(10)) do_reset(between(1, 3));
    end
    defaults();
    settle();
    $display("tb_dsp: %0d dispatches whose choice a same-cycle view would have changed",
             late_view_picks);
    end_test("long random run", late_view_picks > 0);

    $display("tb_dsp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dsp: failures");
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb_dsp: timeout");
  end

endmodule
