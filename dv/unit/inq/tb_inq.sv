// Unit testbench of the input queues against a reference model of the class arbiter
module tb_inq;
  import adc_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned CLASSES = 3;

  logic                              clk;
  logic                              rst_n;
  logic                              accept;
  logic   [STARVE_W-1:0]             starve_limit;

  logic   [ CLASSES-1:0]             s_valid;
  logic   [ CLASSES-1:0]             s_ready;
  logic   [ CLASSES-1:0][AXIS_W-1:0] s_data;

  logic                              desc_valid;
  logic                              desc_ready;
  desc_t                             desc;
  class_e                            desc_class;

  adc_inq u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .accept_i       (accept),
      .starve_limit_i (starve_limit),
      .s_data_tvalid_i(s_valid[CLASS_DATA]),
      .s_data_tready_o(s_ready[CLASS_DATA]),
      .s_data_tdata_i (s_data[CLASS_DATA]),
      .s_ctrl_tvalid_i(s_valid[CLASS_CTRL]),
      .s_ctrl_tready_o(s_ready[CLASS_CTRL]),
      .s_ctrl_tdata_i (s_data[CLASS_CTRL]),
      .s_tmr_tvalid_i (s_valid[CLASS_TIMER]),
      .s_tmr_tready_o (s_ready[CLASS_TIMER]),
      .s_tmr_tdata_i  (s_data[CLASS_TIMER]),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .desc_class_o   (desc_class)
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

  // Reference model
  logic        [AXIS_W-1:0] model_queue            [CLASSES] [$];
  int unsigned              model_wait;
  bit                       model_hold;
  class_e                   model_hold_class;

  // Stimulus settings, changed by each test
  int unsigned              valid_percent          [CLASSES];
  int unsigned              ready_percent;
  int unsigned              serial;

  // Statistics of the current test
  int unsigned              errors;
  int unsigned              sent                   [CLASSES];
  int unsigned              received               [CLASSES];
  int unsigned              urgent_taken;
  int unsigned              max_data_wait;
  int unsigned              idle_cycles_with_ready;
  int unsigned              cycles;
  class_e                   order_log              [      $];

  task automatic fail(string msg);
    errors++;
    if (errors < 20) begin
      $display("tb_inq: model queues %0d/%0d/%0d, data wait %0d, hold %0d, limit %0d",
               model_queue[CLASS_DATA].size(), model_queue[CLASS_CTRL].size(),
               model_queue[CLASS_TIMER].size(), model_wait, model_hold, starve_limit);
      $error("tb_inq: %s (time %0t)", msg, $time);
    end
  endtask

  function automatic logic [AXIS_W-1:0] new_beat(logic [1:0] cls);
    logic [AXIS_W-1:0] beat;
    serial++;
    beat = {next_rand(), next_rand(), next_rand(), 30'(serial), cls};
    return beat;
  endfunction

  function automatic class_e expected_class();
    if (model_hold) return model_hold_class;
    if (model_queue[CLASS_DATA].size() != 0 && model_wait >= starve_limit) return CLASS_DATA;
    if (model_queue[CLASS_CTRL].size() != 0) return CLASS_CTRL;
    if (model_queue[CLASS_TIMER].size() != 0) return CLASS_TIMER;
    return CLASS_DATA;
  endfunction

  task automatic model_reset();
    for (int cls = 0; cls < int'(CLASSES); cls++) model_queue[cls].delete();
    model_wait = 0;
    model_hold = 1'b0;
  endtask

  // Stimulus changes after the falling edge; the sample point is half a phase later
  bit                  in_reset;
  bit   [ CLASSES-1:0] taken;
  // The intake stays closed in the first cycle after reset
  bit                  first_cycle;

  // Settings change only with the other inputs, after a falling edge
  logic [STARVE_W-1:0] limit_next;
  logic                accept_next;

  task automatic drive();
    starve_limit = limit_next;
    accept       = accept_next;
    for (int cls = 0; cls < int'(CLASSES); cls++) begin
      if (taken[cls]) begin
        s_valid[cls] = 1'b0;
        taken[cls]   = 1'b0;
      end
      // A beat stays until it is taken
      if (!s_valid[cls]) begin
        if (chance(valid_percent[cls])) begin
          s_valid[cls] = 1'b1;
          s_data[cls]  = new_beat(2'(cls));
        end
      end
    end
    desc_ready = chance(ready_percent);
  endtask

  task automatic sample_and_check();
    bit                   any_queued;
    class_e               exp_class;
    bit                   handshake;
    bit     [CLASSES-1:0] in_fire;

    cycles++;
    if (in_reset || !rst_n) begin
      if (|s_ready) fail("tready in reset");
      if (desc_valid) fail("desc_valid in reset");
      first_cycle = 1'b1;
      return;
    end

    // Input side
    for (int cls = 0; cls < int'(CLASSES); cls++) begin
      bit exp_ready;
      exp_ready = accept && !first_cycle && (model_queue[cls].size() < QUEUE_DEPTH);
      if (s_ready[cls] !== exp_ready)
        fail($sformatf("class %0d tready %b, expected %b", cls, s_ready[cls], exp_ready));
      in_fire[cls] = s_valid[cls] && s_ready[cls];
    end

    // Output side
    any_queued = 1'b0;
    for (int cls = 0; cls < int'(CLASSES); cls++) any_queued |= (model_queue[cls].size() != 0);
    if (desc_valid !== any_queued)
      fail($sformatf("desc_valid %b, expected %b", desc_valid, any_queued));
    handshake = desc_valid && desc_ready;
    if (desc_valid) begin
      exp_class = expected_class();
      if (desc_class !== exp_class) begin
        fail($sformatf("class %0d offered, expected %0d", desc_class, exp_class));
      end else if (desc !== desc_t'(model_queue[exp_class][0])) begin
        fail("descriptor differs from the head of its queue");
      end
      if (model_queue[CLASS_DATA].size() != 0 && model_wait > max_data_wait) begin
        max_data_wait = model_wait;
      end
      if (!desc_ready && !model_hold) begin
        model_hold       = 1'b1;
        model_hold_class = exp_class;
      end else if (desc_ready) begin
        model_hold = 1'b0;
      end
    end
    if (!desc_valid && desc_ready && (s_valid != '0)) idle_cycles_with_ready++;

    if (handshake) begin
      if (exp_class == CLASS_DATA && model_queue[CLASS_DATA].size() != 0 &&
          model_wait >= starve_limit && model_queue[CLASS_CTRL].size() != 0) begin
        urgent_taken++;
      end
      void'(model_queue[exp_class].pop_front());
      received[exp_class]++;
      order_log.push_back(exp_class);
      if (exp_class == CLASS_DATA) model_wait = 0;
      else if (model_queue[CLASS_DATA].size() != 0 && model_wait < 255) model_wait++;
    end
    if (model_queue[CLASS_DATA].size() == 0) model_wait = 0;

    // Beats accepted now are visible next cycle
    for (int cls = 0; cls < int'(CLASSES); cls++) begin
      if (in_fire[cls]) begin
        model_queue[cls].push_back(s_data[cls]);
        sent[cls]++;
        taken[cls] = 1'b1;
      end
    end
    if (model_queue[CLASS_DATA].size() == 0) model_wait = 0;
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

  // Stop new beats and let the queues empty
  task automatic drain();
    for (int cls = 0; cls < int'(CLASSES); cls++) valid_percent[cls] = 0;
    ready_percent = 100;
    run(40);
  endtask

  int unsigned passed;
  int unsigned failed;

  task automatic begin_test();
    errors = 0;
    cycles = 0;
    urgent_taken = 0;
    max_data_wait = 0;
    idle_cycles_with_ready = 0;
    order_log.delete();
    for (int cls = 0; cls < int'(CLASSES); cls++) begin
      sent[cls] = 0;
      received[cls] = 0;
    end
  endtask

  task automatic end_test(string name, bit extra_ok);
    int unsigned total_sent;
    int unsigned total_received;
    total_sent = sent[0] + sent[1] + sent[2];
    total_received = received[0] + received[1] + received[2];
    if (errors == 0 && extra_ok && total_received > 0) begin
      passed++;
      $display("tb_inq: PASS %s (%0d in, %0d out, %0d cycles)", name, total_sent, total_received,
               cycles);
    end else begin
      failed++;
      $display("tb_inq: FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // Asserted between edges and released just after a falling edge, then the first cycle after
  // it is run here, with a beat on every stream when offer_all is set
  task automatic do_reset(int unsigned cycles_low, bit offer_all);
    #0.3;
    rst_n    = 1'b0;
    in_reset = 1'b1;
    taken    = '0;
    model_reset();
    repeat (cycles_low) begin
      @(negedge clk);
      #0.5;
      sample_and_check();
    end
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    drive();
    if (offer_all) begin
      for (int cls = 0; cls < int'(CLASSES); cls++) begin
        if (!s_valid[cls]) begin
          s_valid[cls] = 1'b1;
          s_data[cls]  = new_beat(2'(cls));
        end
      end
    end
    #0.5;
    sample_and_check();
    if (taken != '0) fail("beat taken in the first cycle after reset");
    if (offer_all) begin
      run(1);
      if (taken != '1) fail("beat offered in the first cycle after reset not taken in the second");
    end
  endtask

  int unsigned seed;
  bit          full_seen;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng          = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    passed       = 0;
    failed       = 0;
    serial       = 0;
    s_valid      = '0;
    s_data       = '0;
    taken        = '0;
    desc_ready   = 1'b0;
    accept       = 1'b1;
    starve_limit = 8'd8;
    accept_next  = 1'b1;
    limit_next   = 8'd8;
    rst_n        = 1'b0;
    in_reset     = 1'b1;
    first_cycle  = 1'b1;
    model_reset();
    for (int cls = 0; cls < int'(CLASSES); cls++) valid_percent[cls] = 0;
    ready_percent = 0;
    repeat (3) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    // Beats offered in the first cycle after reset are taken, one per class, in priority order
    begin_test();
    for (int cls = 0; cls < int'(CLASSES); cls++) begin
      s_valid[cls] = 1'b1;
      s_data[cls]  = new_beat(2'(cls));
    end
    #0.5;
    sample_and_check();
    if (taken != '0) fail("beats taken in the first cycle after reset");
    run(1);
    if (taken != '1) fail("beats offered in the first cycle after reset not taken in the second");
    ready_percent = 100;
    run(6);
    end_test("first cycle after reset and class priority",
             order_log.size() == 3 && order_log[0] == CLASS_CTRL &&
             order_log[1] == CLASS_TIMER && order_log[2] == CLASS_DATA);

    // Starvation limit of zero: a waiting data head always goes next
    begin_test();
    limit_next = 0;
    valid_percent[CLASS_DATA] = 60;
    valid_percent[CLASS_CTRL] = 100;
    valid_percent[CLASS_TIMER] = 100;
    ready_percent = 70;
    run(600);
    drain();
    end_test("starvation limit 0", max_data_wait <= 1 && received[CLASS_DATA] > 50);

    // Limit of two under a control flood
    begin_test();
    limit_next = 2;
    valid_percent[CLASS_DATA] = 100;
    valid_percent[CLASS_CTRL] = 100;
    valid_percent[CLASS_TIMER] = 50;
    ready_percent = 100;
    run(600);
    drain();
    end_test("starvation limit 2 under control flood",
             max_data_wait <= 2 && urgent_taken > 50 && received[CLASS_DATA] > 150);

    // Default limit with random traffic and backpressure
    begin_test();
    limit_next = 8;
    valid_percent[CLASS_DATA] = 70;
    valid_percent[CLASS_CTRL] = 40;
    valid_percent[CLASS_TIMER] = 30;
    ready_percent = 60;
    run(4000);
    drain();
    end_test("random traffic, limit 8, 40% backpressure", max_data_wait <= 8);

    // Largest limit, data mostly waits for the other classes
    begin_test();
    limit_next = 8'hFF;
    valid_percent[CLASS_DATA] = 80;
    valid_percent[CLASS_CTRL] = 50;
    valid_percent[CLASS_TIMER] = 50;
    ready_percent = 90;
    run(4000);
    drain();
    end_test("random traffic, limit 255", received[CLASS_DATA] > 0);

    // Limit changed while data waits
    begin_test();
    valid_percent[CLASS_DATA] = 60;
    valid_percent[CLASS_CTRL] = 90;
    valid_percent[CLASS_TIMER] = 40;
    ready_percent = 75;
    for (int step = 0; step < 40; step++) begin
      limit_next = STARVE_W'(next_rand() % 6);
      run(50);
    end
    drain();
    end_test("limit changed in traffic", 1'b1);

    // Full queues with the dispatcher stalled, then drained
    begin_test();
    for (int cls = 0; cls < int'(CLASSES); cls++) valid_percent[cls] = 100;
    ready_percent = 0;
    run(20);
    full_seen = (s_ready == '0) && (sent[0] == QUEUE_DEPTH) && (sent[1] == QUEUE_DEPTH) &&
                (sent[2] == QUEUE_DEPTH);
    drain();
    end_test("full queues", full_seen);

    // One descriptor per cycle with no backpressure
    begin_test();
    limit_next = 4;
    for (int cls = 0; cls < int'(CLASSES); cls++) valid_percent[cls] = 100;
    ready_percent = 100;
    run(20);
    idle_cycles_with_ready = 0;
    cycles = 0;
    for (int cls = 0; cls < int'(CLASSES); cls++) received[cls] = 0;
    run(500);
    end_test("one descriptor per cycle", received[0] + received[1] + received[2] == 500);
    drain();

    // Intake closed while the table initializes
    begin_test();
    for (int cls = 0; cls < int'(CLASSES); cls++) valid_percent[cls] = 50;
    ready_percent = 50;
    for (int step = 0; step < 30; step++) begin
      accept_next = chance(60);
      run(1 + next_rand() % 20);
    end
    accept_next = 1'b1;
    drain();
    end_test("intake closed by accept", 1'b1);

    // Reset under traffic, with an access in the first cycle after it
    begin_test();
    for (int step = 0; step < 8; step++) begin
      for (int cls = 0; cls < int'(CLASSES); cls++) valid_percent[cls] = 80;
      ready_percent = 50;
      run(20 + next_rand() % 40);
      do_reset(1 + next_rand() % 4, 1'b1);
    end
    drain();
    end_test("reset under traffic", 1'b1);

    // Long random run with every setting drawn at random
    begin_test();
    for (int step = 0; step < 50; step++) begin
      limit_next = STARVE_W'(chance(50) ? next_rand() % 12 : next_rand() % 256);
      for (int cls = 0; cls < int'(CLASSES); cls++) valid_percent[cls] = next_rand() % 101;
      ready_percent = 10 + next_rand() % 91;
      run(200);
      if (chance(10)) do_reset(1 + next_rand() % 3, 1'b0);
    end
    drain();
    end_test("long random run", 1'b1);

    $display("tb_inq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_inq: failures");
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "tb_inq: timeout");
  end

endmodule
