// Unit testbench of the enqueue arbiter

// The monitor and driver keep their bookkeeping in blocking assignments on purpose.
// Testbench variables start from their declared values and are then driven by processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_enq;
  import adc_pkg::*;

`ifdef ADC_EGRESS
  parameter bit EGRESS = 1'b1;
`else
  parameter bit EGRESS = 1'b0;
`endif
  parameter int unsigned SEED = 32'h1d2c_3b4a;

  localparam build_e BUILD = EGRESS ? BUILD_EGRESS : BUILD_INGRESS;
  localparam int unsigned DEPTH = 8;
  // Delays are whole time units so that the bench runs under any time scale
  localparam int unsigned HALF_PERIOD = 4;
  localparam int unsigned THROUGHPUT_WARMUP = 200;
  localparam int unsigned THROUGHPUT_WINDOW = 20000;
  localparam real THROUGHPUT_TARGET = 0.95;

  // Tests
  typedef enum logic [3:0] {
    T_RESET_QUIET,
    T_RECORDS,
    T_PACKING,
    T_TKEEP,
    T_COUNTERS,
    T_HOLD,
    T_LATENCY,
    T_FULL_STORE,
    T_THROUGHPUT,
    T_READY_PATH,
    T_MID_RESET,
    T_FIRST_CYCLE,
    T_COUNT
  } test_e;

  string test_name[T_COUNT] = '{
      "reset_quiet",
      "records",
      "packing",
      "tkeep",
      "counters",
      "hold",
      "latency",
      "full_store",
      "throughput",
      "ready_path",
      "mid_reset",
      "first_cycle"
  };
  int unsigned test_checks[T_COUNT];
  int unsigned test_errors[T_COUNT];

  function automatic void check(test_e test, bit ok, string what);
    test_checks[test]++;
    if (!ok) begin
      test_errors[test]++;
      if (test_errors[test] <= 10) begin
        $display("tb_enq: ERROR %s at %0t: %s", test_name[test], $time, what);
      end
    end
  endfunction

  // Random numbers, xorshift so that both simulators draw the same stream
  logic [31:0] rng_state = SEED;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // DUT
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b1;
  logic     [            1:0] rel_valid = '0;
  logic                       rel_ready;
  release_t                   rel                 [               2];
  logic                       m_enq_tvalid;
  logic                       m_enq_tready = 1'b0;
  logic     [     AXIS_W-1:0] m_enq_tdata;
  logic     [AXIS_KEEP_W-1:0] m_enq_tkeep;
  logic     [            1:0] rec_count           [REC_STATUS_KINDS];

  always #(HALF_PERIOD) clk = ~clk;

  // The releases on the port are shown as one of the tracker's offers, at a random place
  // among releases that the pick must pass over. These draws use a stream of their own, so
  // that the traffic of every test stays as it was.
  localparam int unsigned OFFERS = 5;

  logic        [       1:0] offer_valid                            [OFFERS];
  release_t                 offer                                  [OFFERS];
  logic        [OFFERS-1:0] offer_pick;
  logic        [       1:0] decoy_valid                            [OFFERS];
  release_t                 decoy                                  [OFFERS];
  int unsigned              offer_place = 0;
  logic        [      31:0] offer_rng_state = SEED ^ 32'h6b7a_5c3d;

  function automatic logic [31:0] offer_rand32();
    offer_rng_state = offer_rng_state ^ (offer_rng_state << 13);
    offer_rng_state = offer_rng_state ^ (offer_rng_state >> 17);
    offer_rng_state = offer_rng_state ^ (offer_rng_state << 5);
    return offer_rng_state;
  endfunction

  initial begin
    for (int a = 0; a < OFFERS; a++) begin
      decoy_valid[a] = '0;
      decoy[a] = '0;
    end
  end

  always @(posedge clk) begin
    offer_place <= offer_rand32() % OFFERS;
    for (int a = 0; a < OFFERS; a++) begin
      logic [31:0] bits;
      bits = offer_rand32();
      decoy_valid[a]  <= bits[1:0];
      decoy[a].status <= rec_status_e'(bits[4:2] % 5);
      decoy[a].copies <= NCOPIES_W'(bits[11:8]);
      decoy[a].handle <= offer_rand32();
    end
  end

  always_comb begin
    for (int a = 0; a < OFFERS; a++) begin
      offer_valid[a] = (a == offer_place) ? rel_valid : decoy_valid[a];
      offer[a] = (a == offer_place) ? rel[0] : decoy[a];
      offer_pick[a] = (a == offer_place);
    end
  end

  adc_enq #(
      .BUILD (BUILD),
      .DEPTH (DEPTH),
      .OFFERS(OFFERS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rel_valid_i   (rel_valid),
      .rel_ready_o   (rel_ready),
      .rel_i         (rel),
      .offer_valid_i (offer_valid),
      .offer_i       (offer),
      .offer_pick_i  (offer_pick),
      .m_enq_tvalid_o(m_enq_tvalid),
      .m_enq_tready_i(m_enq_tready),
      .m_enq_tdata_o (m_enq_tdata),
      .m_enq_tkeep_o (m_enq_tkeep),
      .rec_count_o   (rec_count)
  );

  // Traffic settings, changed by the test sequence
  int unsigned offer_percent = 0;
  int unsigned pair_percent = 0;
  int unsigned ready_percent = 100;
  int unsigned drop_percent = 0;
  int unsigned multi_percent = 0;
  bit          hold_ready_low = 1'b0;

  // Random release
  function automatic release_t random_release();
    release_t release_entry;
    release_entry.handle = rand32();
    release_entry.length = LENGTH_W'(rand32());
    release_entry.cls = class_e'(rand32() % 3);
    for (int c = 0; c < MAX_COPIES; c++) begin
      release_entry.queues[c] = QUEUE_W'(rand32() % build_queues(BUILD));
    end
    if (chance(drop_percent)) begin
      release_entry.status = rec_status_e'(1 + (rand32() % 4));
    end else begin
      release_entry.status = REC_ENQUEUE;
    end
    // The ingress build and every drop must ignore the copy count
    if (EGRESS && (release_entry.status == REC_ENQUEUE)) begin
      release_entry.copies = chance(multi_percent) ? NCOPIES_W'(2 + (rand32() % 7)) : NCOPIES_W'(1);
    end else begin
      release_entry.copies = NCOPIES_W'(rand32());
    end
    return release_entry;
  endfunction

  // Release driver, AXI rules: an offer is held until it is taken
  bit offer_taken = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      rel_valid <= '0;
    end else if ((rel_valid == 2'b00) || offer_taken) begin
      rel[0] <= random_release();
      rel[1] <= random_release();
      if (chance(offer_percent)) begin
        rel_valid <= chance(pair_percent) ? 2'b11 : 2'b01;
      end else begin
        rel_valid <= 2'b00;
      end
    end
    m_enq_tready <= hold_ready_low ? 1'b0 : chance(ready_percent);
  end

  // Reference queue of records
  record_t                           expect_queue          [$];
  longint unsigned                   expect_cycle          [$];
  longint unsigned                   cycle = 0;
  longint unsigned                   records_in = 0;
  longint unsigned                   records_loaded = 0;
  longint unsigned                   records_out = 0;
  int unsigned                       beat_expect = 0;
  bit                                beat_check = 1'b0;
  logic            [     AXIS_W-1:0] beat_data_prev;
  logic            [AXIS_KEEP_W-1:0] beat_keep_prev;
  bit                                beat_stalled = 1'b0;
  bit                                latency_phase = 1'b0;
  int unsigned                       latency_max = 0;
  int unsigned                       latency_samples = 0;
  int unsigned                       ready_low_cycles = 0;
  bit                                ready_seen_low = 1'b0;

  function automatic void expand(release_t release_entry);
    int unsigned total;
    bit enqueue;
    enqueue = (release_entry.status == REC_ENQUEUE);
    total   = (EGRESS && enqueue) ? int'(release_entry.copies) : 1;
    for (int c = 0; c < total; c++) begin
      record_t record;
      record.reserved = 1'b0;
      record.status = release_entry.status;
      record.last = (c == total - 1);
      record.copy = enqueue ? COPY_W'(c) : '0;
      record.cls = release_entry.cls;
      record.queue = enqueue ? release_entry.queues[c] : '0;
      record.length = release_entry.length;
      record.handle = release_entry.handle;
      expect_queue.push_back(record);
      expect_cycle.push_back(cycle);
      records_in++;
    end
  endfunction

  function automatic void compare_record(record_t seen, string half);
    record_t want;
    longint unsigned taken;
    if (expect_queue.size() == 0) begin
      check(T_RECORDS, 1'b0, $sformatf("%s record %h with nothing expected", half, seen));
      return;
    end
    want  = expect_queue.pop_front();
    taken = expect_cycle.pop_front();
    check(T_RECORDS, seen == want, $sformatf("%s record %h, expected %h", half, seen, want));
    if (latency_phase) begin
      latency_samples++;
      if (int'(cycle - taken) > latency_max) latency_max = int'(cycle - taken);
      check(T_LATENCY, cycle - taken == 1, $sformatf(
            "record of cycle %0d left in cycle %0d", taken, cycle));
    end
  endfunction

  // Monitor, sampled before each rising edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      offer_taken = 1'b0;
      check(T_RESET_QUIET, !m_enq_tvalid && !rel_ready, "valid or ready high in reset");
      expect_queue.delete();
      expect_cycle.delete();
      records_in = 0;
      records_loaded = 0;
      beat_check = 1'b0;
      beat_stalled = 1'b0;
    end else begin
      int unsigned pending;
      int unsigned status_seen[REC_STATUS_KINDS];

      // Beat loaded at the previous edge
      if (beat_check) begin
        check(T_PACKING, m_enq_tvalid == (beat_expect != 0), $sformatf(
              "valid %0b with %0d records due", m_enq_tvalid, beat_expect));
        if (m_enq_tvalid) begin
          check(T_PACKING, m_enq_tkeep == ((beat_expect == 2) ? 16'hffff : 16'h00ff), $sformatf(
                "tkeep %h with %0d records due", m_enq_tkeep, beat_expect));
        end
      end
      if (beat_stalled) begin
        check(T_HOLD,
              m_enq_tvalid && (m_enq_tdata == beat_data_prev) && (m_enq_tkeep == beat_keep_prev),
              "beat changed under backpressure");
      end

      // Releases taken
      offer_taken = rel_valid[0] && rel_ready;
      if (rel_ready) begin
        if (rel_valid[0]) expand(rel[0]);
        if (rel_valid[1]) expand(rel[1]);
      end
      if (!rel_ready) ready_seen_low = 1'b1;
      if (!m_enq_tready) ready_low_cycles++;

      // Beat taken
      for (int s = 0; s < REC_STATUS_KINDS; s++) status_seen[s] = 0;
      if (m_enq_tvalid && m_enq_tready) begin
        record_t lo;
        record_t hi;
        lo = m_enq_tdata[RECORD_W-1:0];
        hi = m_enq_tdata[AXIS_W-1:RECORD_W];
        check(T_TKEEP, (m_enq_tkeep == 16'h00ff) || (m_enq_tkeep == 16'hffff), $sformatf(
              "tkeep %h", m_enq_tkeep));
        compare_record(lo, "lower");
        status_seen[lo.status]++;
        records_out++;
        if (m_enq_tkeep == 16'hffff) begin
          compare_record(hi, "upper");
          status_seen[hi.status]++;
          records_out++;
        end
      end
      for (int s = 0; s < REC_STATUS_KINDS; s++) begin
        check(T_COUNTERS, int'(rec_count[s]) == status_seen[s], $sformatf(
              "status %0d counted %0d, seen %0d", s, rec_count[s], status_seen[s]));
      end

      // Records the beat loaded at this edge must carry
      pending = int'(records_in - records_loaded);
      beat_check = !m_enq_tvalid || m_enq_tready;
      if (beat_check) begin
        beat_expect = (pending > 2) ? 2 : pending;
        records_loaded += longint'(beat_expect);
      end
      beat_stalled   = m_enq_tvalid && !m_enq_tready;
      beat_data_prev = m_enq_tdata;
      beat_keep_prev = m_enq_tkeep;
    end
  end

  // Ready must not follow TREADY within a cycle
  logic ready_after_rise;
  always @(posedge clk) begin
    #(HALF_PERIOD / 4);
    ready_after_rise = rel_ready;
  end
  always @(negedge clk) begin
    #(HALF_PERIOD / 4);
    if (rst_n) begin
      check(T_READY_PATH, rel_ready === ready_after_rise, "rel_ready moved after TREADY changed");
    end
  end

  // Settings change a quarter period after the rising edge, away from both drivers
  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #(HALF_PERIOD / 2);
  endtask

  task automatic drain();
    offer_percent  = 0;
    ready_percent  = 100;
    hold_ready_low = 1'b0;
    run_cycles(40);
    check(T_RECORDS, expect_queue.size() == 0, $sformatf(
          "%0d records never left", expect_queue.size()));
  endtask

  task automatic reset_for(int unsigned count);
    rst_n = 1'b0;
    run_cycles(count);
    rst_n = 1'b1;
  endtask

  // Test sequence
  initial begin
    int unsigned seed;
    int unsigned passed;
    int unsigned failed;
    longint unsigned out_start;
    longint unsigned in_start;
    real rate;

    // A seed given as +SEED=n replaces the default one
    if ($value$plusargs("SEED=%d", seed) && (seed != 0)) rng_state = seed;
    $display("tb_enq: build %s, seed %0d", EGRESS ? "egress" : "ingress", rng_state);
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    run_cycles(5);
    rst_n = 1'b1;

    // A release offered in the first cycle out of reset
    offer_percent = 100;
    run_cycles(1);
    offer_percent = 0;
    run_cycles(4);
    check(T_FIRST_CYCLE, records_out != 0, "first release after reset not delivered");
    drain();

    // Random traffic with pairs, drops, copies and backpressure
    offer_percent = 60;
    pair_percent  = 40;
    ready_percent = 70;
    drop_percent  = 25;
    multi_percent = 40;
    run_cycles(30000);
    drain();

    // Heavy offer against heavy backpressure
    offer_percent = 100;
    pair_percent  = 70;
    ready_percent = 30;
    run_cycles(10000);
    drain();

    // Cut-through latency into an idle arbiter
    offer_percent = 15;
    pair_percent  = 0;
    multi_percent = 0;
    drop_percent  = 10;
    ready_percent = 100;
    latency_phase = 1'b1;
    run_cycles(5000);
    latency_phase = 1'b0;
    $display("MEASURE enq_cut_through_latency %0d cycle(s), maximum over %0d releases",
             latency_max, latency_samples);
    check(T_LATENCY, (latency_samples != 0) && (latency_max == 1), $sformatf(
          "cut-through latency %0d over %0d samples", latency_max, latency_samples));
    drain();

    // Store fills while TREADY stays low
    ready_seen_low = 1'b0;
    offer_percent = 100;
    pair_percent = 50;
    multi_percent = 50;
    hold_ready_low = 1'b1;
    in_start = records_in;
    run_cycles(60);
    check(T_FULL_STORE, ready_seen_low, "rel_ready never dropped with the store full");
    hold_ready_low = 1'b0;
    ready_percent  = 100;
    offer_percent  = 0;
    run_cycles(80);
    check(T_FULL_STORE, expect_queue.size() == 0 && records_in > in_start, $sformatf(
          "%0d records left after the store drained", expect_queue.size()));
    drain();

    // Throughput, one unicast release per cycle and 10% backpressure
    offer_percent = 100;
    pair_percent  = 0;
    multi_percent = 0;
    drop_percent  = 0;
    ready_percent = 90;
    run_cycles(THROUGHPUT_WARMUP);
    out_start = records_out;
    in_start = records_in;
    ready_low_cycles = 0;
    run_cycles(THROUGHPUT_WINDOW);
    rate = real'(records_out - out_start) / real'(THROUGHPUT_WINDOW);
    $display("MEASURE enq_records_per_cycle %0.3f target %0.2f, offered %0.3f, TREADY low %0.1f%%",
             rate, THROUGHPUT_TARGET, real'(records_in - in_start) / real'(THROUGHPUT_WINDOW),
             100.0 * real'(ready_low_cycles) / real'(THROUGHPUT_WINDOW));
    check(T_THROUGHPUT, rate >= THROUGHPUT_TARGET, $sformatf("throughput %0.3f", rate));
    drain();

    // Reset in the middle of traffic, then an offer in the first cycle after it
    offer_percent = 80;
    pair_percent  = 40;
    multi_percent = 40;
    drop_percent  = 20;
    ready_percent = 60;
    run_cycles(500);
    hold_ready_low = 1'b1;
    run_cycles(4);
    check(T_MID_RESET, expect_queue.size() != 0, "nothing in flight when reset came");
    reset_for(6);
    hold_ready_low = 1'b0;
    out_start = records_out;
    offer_percent = 100;
    pair_percent = 0;
    ready_percent = 100;
    run_cycles(1);
    offer_percent = 0;
    run_cycles(6);
    check(T_MID_RESET, records_out > out_start, "no record after the reset");
    check(T_FIRST_CYCLE, records_out > out_start, "first release after reset not delivered");
    drain();
    offer_percent = 60;
    ready_percent = 80;
    run_cycles(2000);
    drain();

    // Results
    passed = 0;
    failed = 0;
    for (int t = 0; t < T_COUNT; t++) begin
      if (test_errors[t] != 0 || test_checks[t] == 0) begin
        failed++;
        $display("tb_enq: FAIL %s (%0d of %0d checks)", test_name[t], test_errors[t],
                 test_checks[t]);
      end else begin
        passed++;
      end
    end
    $display("tb_enq: %0d records checked", records_out);
    $display("tb_enq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_enq: failed");
    $finish;
  end

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
