// Unit testbench of the order tracker

// The drivers and the model keep their bookkeeping in blocking assignments on purpose.
/* verilator lint_off BLKSEQ */
module tb_trk;
  import adc_pkg::*;

`ifdef ADC_EGRESS
  localparam build_e BUILD = BUILD_EGRESS;
`else
  localparam build_e BUILD = BUILD_INGRESS;
`endif
  localparam bit EGRESS = (BUILD == BUILD_EGRESS);
  localparam realtime HALF_PERIOD = 1.04ns;

  // Figures taken from the specification
  localparam int unsigned INIT_CYCLES = DOMAIN_BANK_DEPTH;
  localparam int unsigned DIRECT_CYCLES = 2;
  localparam int unsigned EXPIRY_CYCLES = 15;
  localparam int unsigned DRAIN_LIMIT = 40000;

  // Lists that fill most of the thread pool are shortened at the reduced size
  localparam int unsigned EXPIRY_CHAIN = (NUM_THREADS - 8 < 80) ? NUM_THREADS - 8 : 80;
  localparam int unsigned LIMIT_CHAIN = (NUM_THREADS - 4 < 60) ? NUM_THREADS - 4 : 60;

  // Tests
  typedef enum int {
    T_INIT,
    T_ONE_DOMAIN,
    T_RANDOM,
    T_LATENCY,
    T_LINK_RACE,
    T_EXPIRE_VS_COMPLETION,
    T_EXPIRY_LATENCY,
    T_QUARANTINE,
    T_BAD_COMPLETIONS,
    T_RETAG,
    T_CHAIN_LIMIT,
    T_PARITY_HEAD,
    T_PARITY_DOMAIN,
    T_PARITY_CONTEXT,
    T_TURN,
    T_RESET,
    T_LINK_HEAD_GONE,
    T_LINK_BACK_TO_BACK,
    T_LINK_RETAG,
    T_LINK_FLUSH,
    T_LINK_EXPIRY,
    T_LINK_TURN,
    T_LINK_STALE,
    T_RETRY_FLUSH,
    T_RETRY_SKID,
    T_RETRY_INSERT_BUSY,
    T_EXPIRE_VS_COMPLETION_BUSY,
    T_RETRY_EXPIRY,
    T_CHAIN_COLLIDE,
    T_RETRY_INSERT,
    T_RETAG_PENDING_TARGET,
    T_EXPIRY_INSERT_HOLD,
    T_EXPIRY_RETAG_LOAD,
    T_EXPIRY_KEEP_BETWEEN,
    T_EXPIRY_INSERT_STREAM,
    T_EXPIRY_KEEP_RUN,
    T_CHAIN_RETAG,
    T_EXPIRY_YOUNGER_RETAG,
    T_EXPIRY_KEEP_OVERFLOW,
    T_COUNT
  } test_e;

  string test_name[T_COUNT] = '{
      "init",
      "one_domain_256",
      "random",
      "latency",
      "link_release_race",
      "expire_vs_completion",
      "expiry_latency",
      "quarantine",
      "bad_completions",
      "retag",
      "chain_limit",
      "parity_head",
      "parity_domain",
      "parity_context",
      "turn",
      "reset_traffic",
      "link_head_gone",
      "link_back_to_back",
      "link_retag",
      "link_flush",
      "link_expiry",
      "link_turn",
      "link_stale",
      "retry_flush",
      "retry_skid",
      "retry_insert_busy",
      "expire_vs_completion_busy",
      "retry_expiry",
      "chain_collide",
      "retry_insert",
      "retag_pending_target",
      "expiry_insert_hold",
      "expiry_retag_load",
      "expiry_keep_between",
      "expiry_insert_stream",
      "expiry_keep_run",
      "chain_retag",
      "expiry_younger_retag",
      "expiry_keep_overflow"
  };
  int unsigned test_checks[T_COUNT];
  int unsigned test_errors[T_COUNT];
  bit test_run[T_COUNT];
  test_e current = T_INIT;

  function automatic void check(bit ok, string what);
    test_checks[current]++;
    if (!ok) begin
      test_errors[current]++;
      if (test_errors[current] <= 10) begin
        $display("tb_trk: ERROR %s at %0t: %s", test_name[current], $time, what);
      end
    end
  endfunction

  // Random numbers, xorshift so that both simulators draw the same stream
  logic [31:0] rng_state;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return low + (rand32() % (high - low + 1));
  endfunction

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      init_done;
  logic                      link_valid = 1'b0;
  logic                      link_ready;
  link_req_t                 link_req = '0;
  logic                      linked_valid;
  thread_t                   linked_thread;
  logic         [EPOCHS-1:0] epoch_live;
  logic                      cmp_valid           [          2];
  logic                      cmp_ready           [          2];
  completion_t               cmp_data            [          2];
  logic                      expire_valid = 1'b0;
  thread_t                   expire_thread = '0;
  stamp_t                    expire_stamp = '0;
  logic         [       1:0] rel_valid;
  logic                      rel_ready = 1'b0;
  release_t                  rel                 [          2];
  thread_mask_t              free_set;
  thread_mask_t              thr_running;
  thread_mask_t              thr_turn;
  thread_mask_t              thr_passed;
  stamp_t                    thr_stamp           [NUM_THREADS];
  logic                      pass_valid = 1'b0;
  thread_t                   pass_thread = '0;
  thread_end_t               thread_end          [  END_SLOTS];
  logic                      qrel_valid = 1'b0;
  thread_t                   qrel_thread = '0;
  err_event_t                trk_err             [          4];
  logic         [THREAD_W:0] inflight_count;
  logic         [THREAD_W:0] quar_count;
  thread_mask_t              quar_mask;
  logic                      retag_count;

  always #(HALF_PERIOD) clk = ~clk;

  adc_trk #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_o     (init_done),
      .link_valid_i    (link_valid),
      .link_ready_o    (link_ready),
      .link_i          (link_req),
      .linked_valid_o  (linked_valid),
      .linked_thread_o (linked_thread),
      .epoch_live_o    (epoch_live),
      .cmp0_valid_i    (cmp_valid[0]),
      .cmp0_ready_o    (cmp_ready[0]),
      .cmp0_data_i     (cmp_data[0]),
      .cmp1_valid_i    (cmp_valid[1]),
      .cmp1_ready_o    (cmp_ready[1]),
      .cmp1_data_i     (cmp_data[1]),
      .expire_valid_i  (expire_valid),
      .expire_thread_i (expire_thread),
      .expire_stamp_i  (expire_stamp),
      .rel_valid_o     (rel_valid),
      .rel_ready_i     (rel_ready),
      .rel_o           (rel),
      .free_set_o      (free_set),
      .thr_running_o   (thr_running),
      .thr_turn_o      (thr_turn),
      .thr_passed_o    (thr_passed),
      .thr_stamp_o     (thr_stamp),
      .pass_valid_i    (pass_valid),
      .pass_thread_i   (pass_thread),
      .thread_end_o    (thread_end),
      .qrel_valid_i    (qrel_valid),
      .qrel_thread_i   (qrel_thread),
      .err_o           (trk_err),
      .inflight_count_o(inflight_count),
      .quar_count_o    (quar_count),
      .quar_mask_o     (quar_mask),
      .retag_count_o   (retag_count)
  );

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  typedef enum int {
    M_FREE,
    M_LINKING,
    M_RUN,
    M_DONE,
    M_QUAR
  } model_state_e;

  typedef struct {
    thread_t     thread;
    domain_t     domain;
    class_e      cls;
    length_t     length;
    int          link_cycle;
    bit          completed;
    int          cmp_cycle;
    completion_t cmp;
    bit          malformed;
    bit          retag;
    bit          retag_any;
    domain_t     target;
    bit          expired;
    int          exp_cycle;
    bit          passed;
    bit          released;
    int          rel_cycle;
    bit          flush_ok;
    bit          context_bad;
    bit          auto_core;
  } packet_t;

  function automatic packet_t packet_blank();
    packet_t p;
    p.thread = '0;
    p.domain = '0;
    p.cls = CLASS_DATA;
    p.length = '0;
    p.link_cycle = 0;
    p.completed = 1'b0;
    p.cmp_cycle = 0;
    p.cmp = '0;
    p.malformed = 1'b0;
    p.retag = 1'b0;
    p.retag_any = 1'b0;
    p.target = '0;
    p.expired = 1'b0;
    p.exp_cycle = 0;
    p.passed = 1'b0;
    p.released = 1'b0;
    p.rel_cycle = 0;
    p.flush_ok = 1'b0;
    p.context_bad = 1'b0;
    p.auto_core = 1'b0;
    return p;
  endfunction

  packet_t      packets         [int unsigned];
  int unsigned  next_seq;
  int           thread_seq      [NUM_THREADS];
  model_state_e thread_state    [NUM_THREADS];
  bit           thread_dropped  [NUM_THREADS];
  bit           thread_freed    [NUM_THREADS];
  bit           pool            [NUM_THREADS];
  int unsigned  domain_list     [NUM_DOMAINS]  [$];
  int unsigned  retag_list      [NUM_DOMAINS]  [$];
  thread_t      linking         [          $];
  int           cycle = 0;
  bit           verbose = 1'b0;

  // Expected and seen event counts of the current test
  int unsigned  err_expected    [  ERR_KINDS];
  int unsigned  err_seen        [  ERR_KINDS];
  int unsigned  end_expected    [          3];
  int unsigned  end_seen        [          3];
  int unsigned  retags_expected;
  int unsigned  retags_seen;
  int unsigned  released_total;

  // Effective stamp of a sequence number
  function automatic stamp_t stamp_of(int unsigned seq);
    return stamp_t'(seq);
  endfunction

  function automatic handle_t dispatch_handle(int unsigned seq);
    return {1'b0, seq[30:0]};
  endfunction

  function automatic handle_t completion_handle(int unsigned seq);
    return {1'b1, seq[30:0]};
  endfunction

  function automatic bit outcome_malformed(completion_t c);
    if (c.op == OP_RESERVED) return 1'b1;
    if (c.op == OP_COPIES) begin
      if (!EGRESS) return 1'b1;
      if ((c.copies == 0) || (int'(c.copies) > int'(MAX_COPIES))) return 1'b1;
    end
    if (!EGRESS && (c.op == OP_ENQUEUE) && (c.queues[0] >= 64)) return 1'b1;
    return 1'b0;
  endfunction

  // Records expected of a packet, compared field by field
  function automatic void compare_release(int unsigned seq, release_t seen);
    packet_t     p;
    rec_status_e want_status;
    handle_t     want_handle;
    length_t     want_length;
    int unsigned copies;
    p = packets[seq];
    if (p.flush_ok && (seen.status == REC_DROP_FLUSH)) begin
      check(seen.handle == dispatch_handle(seq
            ) || (p.completed && (seen.handle == completion_handle(seq))), $sformatf(
            "flush drop of %0d with handle %h", seq, seen.handle));
      check(seen.cls == p.cls, $sformatf("flush drop of %0d with class %0d", seq, seen.cls));
      return;
    end
    if (p.completed) begin
      want_handle = p.cmp.handle;
      want_length = p.cmp.length;
      if (p.malformed) want_status = REC_DROP_MALFORMED;
      else if (p.cmp.op == OP_DROP) want_status = REC_DROP;
      else want_status = REC_ENQUEUE;
    end else if (p.expired) begin
      want_handle = dispatch_handle(seq);
      want_length = p.length;
      want_status = p.context_bad ? REC_DROP_FLUSH : REC_DROP_TIMEOUT;
    end else begin
      check(1'b0, $sformatf("packet %0d released while running", seq));
      return;
    end
    check(seen.status == want_status, $sformatf(
          "packet %0d status %0d, expected %0d", seq, seen.status, want_status));
    if (!p.context_bad || p.completed) begin
      check(seen.handle == want_handle, $sformatf(
            "packet %0d handle %h, expected %h", seq, seen.handle, want_handle));
      check(seen.length == want_length, $sformatf("packet %0d length", seq));
    end
    check(seen.cls == p.cls, $sformatf("packet %0d class", seq));
    if (want_status == REC_ENQUEUE) begin
      copies = (p.cmp.op == OP_COPIES) ? int'(p.cmp.copies) : 1;
      check(int'(seen.copies) == copies, $sformatf(
            "packet %0d copies %0d, expected %0d", seq, seen.copies, copies));
      for (int c = 0; c < copies; c++) begin
        check(seen.queues[c] == p.cmp.queues[c], $sformatf("packet %0d queue of copy %0d", seq, c));
      end
    end
  endfunction

  function automatic void remove_seq(ref int unsigned list[$], input int unsigned seq);
    for (int i = 0; i < list.size(); i++) begin
      if (list[i] == seq) begin
        list.delete(i);
        return;
      end
    end
  endfunction

  // Ordering rules of the specification, checked when packet seq leaves
  function automatic void check_order(int unsigned seq);
    packet_t p;
    domain_t effective;
    int since;
    p = packets[seq];
    effective = p.retag ? p.target : p.domain;

    // Older packets of the old domain have left it, and one that moves
    // to the same new domain moved first
    for (int i = 0; i < domain_list[p.domain].size(); i++) begin
      int unsigned other;
      other = domain_list[p.domain][i];
      if (other == seq) continue;
      if (!stamp_older(stamp_of(other), stamp_of(seq))) continue;
      check(
          packets[other].retag && (packets[other].target != effective) && !packets[other].released,
          $sformatf("packet %0d of domain %0d left before older packet %0d", seq, p.domain, other));
    end

    // A re-tagged packet comes after the older packets of its new domain
    if (p.retag) begin
      for (int i = 0; i < domain_list[effective].size(); i++) begin
        int unsigned other;
        other = domain_list[effective][i];
        if (!stamp_older(stamp_of(other), stamp_of(seq))) continue;
        check(packets[other].retag && (packets[other].target != effective), $sformatf(
              "re-tagged packet %0d overtook packet %0d of domain %0d", seq, other, effective));
      end
    end

    // Re-tag hold: older re-tags to this domain that completed earlier
    since = p.completed ? p.cmp_cycle : p.exp_cycle;
    for (int i = 0; i < retag_list[effective].size(); i++) begin
      int unsigned other;
      other = retag_list[effective][i];
      if (other == seq) continue;
      if (!stamp_older(stamp_of(other), stamp_of(seq))) continue;
      check(packets[other].cmp_cycle >= since, $sformatf(
            "packet %0d overtook pending re-tag %0d to domain %0d", seq, other, effective));
    end
  endfunction

  // One release taken by the arbiter
  function automatic void take_release(release_t seen, int slot);
    int unsigned seq;
    packet_t     p;
    thread_t     t;
    seq = {1'b0, seen.handle[30:0]};
    if (verbose) begin
      $display("tb_trk: cycle %0d release %0d of %0d, status %0d", cycle, slot, seq, seen.status);
    end
    if (!packets.exists(seq)) begin
      check(1'b0, $sformatf("release %0d with unknown handle %h", slot, seen.handle));
      return;
    end
    p = packets[seq];
    check(!p.released, $sformatf("packet %0d released twice", seq));
    if (p.released) return;
    compare_release(seq, seen);
    if (!(p.flush_ok && (seen.status == REC_DROP_FLUSH))) begin
      check_order(seq);
    end
    if (p.retag_any && (seen.status != REC_DROP_FLUSH)) retags_expected++;
    packets[seq].released  = 1'b1;
    packets[seq].rel_cycle = cycle;
    released_total++;
    remove_seq(domain_list[p.domain], seq);
    if (p.retag) remove_seq(retag_list[p.target], seq);
    t = p.thread;
    if (verbose) begin
      $display("tb_trk: cycle %0d release of thread %0d seq %0d, state %0d of %0d", cycle, t, seq,
               thread_state[t], thread_seq[t]);
    end
    if (thread_seq[t] == int'(seq)) begin
      check(thread_state[t] != M_RUN, $sformatf("running thread %0d released", t));
      if (thread_state[t] == M_QUAR) begin
        thread_dropped[t] = 1'b1;
        if (thread_freed[t]) thread_state[t] = M_FREE;
      end else begin
        thread_state[t] = M_FREE;
      end
    end
  endfunction

  // A flush revokes a running thread in the cycle its drop is first presented, after the
  // completions of that cycle, which win over the revoke
  function automatic void revoke_presented(release_t seen);
    int unsigned seq;
    thread_t     t;
    seq = {1'b0, seen.handle[30:0]};
    if ((seen.status != REC_DROP_FLUSH) || !packets.exists(seq)) return;
    if (!packets[seq].flush_ok || packets[seq].released) return;
    t = packets[seq].thread;
    if ((thread_seq[t] != int'(seq)) || (thread_state[t] != M_RUN)) return;
    if (verbose) $display("tb_trk: cycle %0d revoke of thread %0d seq %0d", cycle, t, seq);
    thread_state[t] = M_QUAR;
    thread_dropped[t] = 1'b0;
    thread_freed[t] = 1'b0;
    packets[seq].expired = 1'b1;
    end_expected[END_REVOKE]++;
  endfunction

  // Completion classification, in the cycle after the handshake
  function automatic void classify(completion_t c, int port, int handshake);
    thread_t t;
    int      seq;
    t   = c.thread;
    seq = thread_seq[t];
    if (verbose) begin
      $display("tb_trk: cycle %0d completion of thread %0d seq %0d on port %0d, state %0d of %0d",
               handshake, t, c.seq, port, thread_state[t], seq);
    end
    if (int'(t[THREAD_W-1]) != port) begin
      err_expected[ERR_WRONG_PORT]++;
    end else if ((seq < 0) || (thread_state[t] == M_FREE) || (thread_state[t] == M_LINKING) ||
                 (stamp_t'(c.seq) != stamp_of(
            seq
        ))) begin
      err_expected[ERR_UNKNOWN]++;
    end else if (thread_state[t] == M_DONE) begin
      err_expected[ERR_DUPLICATE]++;
    end else if (thread_state[t] == M_QUAR) begin
      err_expected[ERR_LATE]++;
      thread_freed[t] = 1'b1;
      if (thread_dropped[t]) thread_state[t] = M_FREE;
    end else begin
      packet_t p;
      p = packets[seq];
      p.completed = 1'b1;
      p.cmp_cycle = handshake;
      p.cmp = c;
      p.malformed = outcome_malformed(c);
      p.retag = c.retag && !p.malformed && (c.retag_domain != p.domain);
      p.retag_any = c.retag && !p.malformed;
      p.target = c.retag_domain;
      p.passed = 1'b1;
      packets[seq] = p;
      if (p.malformed) err_expected[ERR_MALFORMED]++;
      if (p.retag) retag_list[p.target].push_back(seq);
      thread_state[t] = M_DONE;
      end_expected[END_COMPLETE]++;
    end
  endfunction

  // Expiry, applied after the completions of the same cycle
  function automatic void apply_expiry(thread_t t, stamp_t stamp, int expiry_cycle);
    int seq;
    seq = thread_seq[t];
    if ((seq < 0) || (thread_state[t] != M_RUN) || (stamp_of(seq) != stamp)) return;
    thread_state[t]   = M_QUAR;
    thread_dropped[t] = 1'b0;
    thread_freed[t]   = 1'b0;
    packets[seq].expired   = 1'b1;
    packets[seq].exp_cycle = expiry_cycle;
    packets[seq].passed    = 1'b1;
    err_expected[ERR_TIMEOUT]++;
    end_expected[END_EXPIRE]++;
  endfunction

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  typedef struct {
    domain_t domain;
    class_e  cls;
    bit      auto_core;
  } link_item_t;

  typedef struct {
    completion_t data;
    int          due;
  } cmp_item_t;

  typedef struct {
    thread_t thread;
    stamp_t stamp;
    int due;
  } expire_item_t;

  typedef struct {
    thread_t thread;
    int due;
  } thread_item_t;

  link_item_t   link_queue                   [$];
  cmp_item_t    cmp_queue                    [2]                 [$];
  expire_item_t expire_queue                 [$];
  thread_item_t pass_queue                   [$];
  thread_item_t qrel_queue                   [$];

  // Traffic settings
  bit           auto_links = 1'b0;
  int unsigned  link_percent = 100;
  int unsigned  domain_count = 16;
  domain_t      domain_base = '0;
  int unsigned  ready_percent = 100;
  bit           ready_low = 1'b0;
  int unsigned  hang_percent = 0;
  int unsigned  late_percent = 50;
  int unsigned  qrel_percent = 50;
  int unsigned  drop_percent = 10;
  int unsigned  copies_percent = 0;
  int unsigned  malformed_percent = 0;
  int unsigned  retag_percent = 0;
  int unsigned  duplicate_percent = 0;
  int unsigned  skip_percent = 0;
  int unsigned  run_min = 4;
  int unsigned  run_max = 200;
  int unsigned  wdog_limit = 400;
  int unsigned  inflight_limit = NUM_THREADS;

  bit           link_taken = 1'b0;
  bit           cmp_taken                    [2] = '{1'b0, 1'b0};
  int unsigned  link_seq_offered;

  function automatic int unsigned count_pool();
    int unsigned n = 0;
    for (int t = 0; t < NUM_THREADS; t++) if (pool[t]) n++;
    return n;
  endfunction

  function automatic int unsigned count_inflight();
    int unsigned n = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if ((thread_state[t] == M_RUN) || (thread_state[t] == M_DONE) ||
          (thread_state[t] == M_LINKING))
        n++;
    end
    return n;
  endfunction

  function automatic int pick_free_thread();
    int unsigned n;
    int unsigned k;
    n = count_pool();
    if (n == 0) return -1;
    k = rand32() % n;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pool[t]) begin
        if (k == 0) return t;
        k--;
      end
    end
    return -1;
  endfunction

  // The dispatcher holds the first stamp of an epoch while the epoch four behind is live
  function automatic bit epoch_allows(int unsigned seq);
    logic [EPOCH_W-1:0] epoch;
    if (seq[14:0] != 0) return 1'b1;
    epoch = seq[17:15];
    return !epoch_live[EPOCH_W'(epoch+4)];
  endfunction

  function automatic completion_t random_outcome(thread_t t, int unsigned seq);
    completion_t c;
    c = '0;
    c.thread = t;
    c.seq = seq;
    c.handle = completion_handle(seq);
    c.length = LENGTH_W'(rand32());
    for (int q = 0; q < MAX_COPIES; q++) c.queues[q] = QUEUE_W'(rand32() % build_queues(BUILD));
    c.copies = NCOPIES_W'(1);
    if (chance(drop_percent)) begin
      c.op = OP_DROP;
    end else if (EGRESS && chance(copies_percent)) begin
      c.op = OP_COPIES;
      c.copies = NCOPIES_W'(between(1, MAX_COPIES));
    end else begin
      c.op = OP_ENQUEUE;
    end
    if (chance(malformed_percent)) begin
      case (rand32() % 3)
        0: c.op = OP_RESERVED;
        1: begin
          c.op = OP_COPIES;
          c.copies = EGRESS ? (((rand32() % 2) != 0) ? NCOPIES_W'(0) : NCOPIES_W'(9)) : NCOPIES_W'(2);
        end
        default: begin
          c.op = OP_ENQUEUE;
          c.queues[0] = EGRESS ? QUEUE_W'(rand32()) : QUEUE_W'(64 + (rand32() % 192));
        end
      endcase
    end
    if (chance(retag_percent)) begin
      c.retag = 1'b1;
      c.retag_domain = domain_base + DOMAIN_W'(rand32() % domain_count);
    end
    return c;
  endfunction

  function automatic void push_completion(completion_t c, int due);
    cmp_item_t item;
    item.data = c;
    item.due  = due;
    cmp_queue[c.thread[THREAD_W-1]].push_back(item);
  endfunction

  function automatic void push_expiry(thread_t t, int unsigned seq, int due);
    expire_item_t item;
    item.thread = t;
    item.stamp  = stamp_of(seq);
    item.due    = due;
    expire_queue.push_back(item);
  endfunction

  // Random core: runs the packet, and sometimes hangs, skips or repeats itself
  function automatic void start_core(thread_t t, int unsigned seq);
    int done_at;
    if (chance(skip_percent)) begin
      thread_item_t item;
      item.thread = t;
      item.due = cycle + between(1, run_min + 2);
      pass_queue.push_back(item);
    end
    if (chance(hang_percent)) begin
      int expire_at;
      expire_at = cycle + wdog_limit;
      push_expiry(t, seq, expire_at);
      if (chance(late_percent)) begin
        push_completion(random_outcome(t, seq), expire_at + between(1, 60));
      end else if (chance(qrel_percent)) begin
        thread_item_t item;
        item.thread = t;
        item.due = expire_at + between(1, 60);
        qrel_queue.push_back(item);
      end
      return;
    end
    done_at = cycle + between(run_min, run_max);
    push_completion(random_outcome(t, seq), done_at);
    if (chance(duplicate_percent)) begin
      push_completion(random_outcome(t, seq), done_at + between(1, 6));
    end
  endfunction

  // Least number of packets a traffic run must release, as a share in percent of the rate
  // that the link offer or the thread pool allows, whichever is lower. The pool allows one
  // release per thread and mean run time.
  function automatic int unsigned release_floor(int unsigned cycles, int unsigned share);
    int unsigned offer_rate;
    int unsigned pool_rate;
    offer_rate = link_percent * 10;
    pool_rate  = NUM_THREADS * 1000 / ((run_min + run_max) / 2);
    return cycles * ((pool_rate < offer_rate) ? pool_rate : offer_rate) / 1000 * share / 100;
  endfunction

  function automatic domain_t random_domain();
    return domain_base + DOMAIN_W'(rand32() % domain_count);
  endfunction

  // Inputs change at the falling edge, so that every handshake is seen at the next rising edge
  always @(negedge clk) begin
    if (!rst_n) begin
      link_valid   <= 1'b0;
      cmp_valid[0] <= 1'b0;
      cmp_valid[1] <= 1'b0;
      expire_valid <= 1'b0;
      pass_valid   <= 1'b0;
      qrel_valid   <= 1'b0;
      rel_ready    <= 1'b0;
    end else begin
      // Link requests
      if (link_taken) link_valid = 1'b0;
      if (!link_valid && auto_links && (link_queue.size() == 0) && chance(
              link_percent
          ) && (count_inflight() < inflight_limit)) begin
        link_item_t item;
        item.domain = random_domain();
        item.cls = class_e'(rand32() % 3);
        item.auto_core = 1'b1;
        link_queue.push_back(item);
      end
      if (!link_valid && (link_queue.size() != 0) && epoch_allows(next_seq)) begin
        int t;
        t = pick_free_thread();
        if (t >= 0) begin
          link_item_t item;
          item = link_queue.pop_front();
          pool[t] = 1'b0;
          link_req.thread = thread_t'(t);
          link_req.domain = item.domain;
          link_req.stamp = stamp_of(next_seq);
          link_req.cls = item.cls;
          link_req.handle = dispatch_handle(next_seq);
          link_req.length = LENGTH_W'(rand32());
          link_valid = 1'b1;
          link_seq_offered = next_seq;
          begin
            packet_t p;
            p = packet_blank();
            p.thread = thread_t'(t);
            p.domain = item.domain;
            p.cls = item.cls;
            p.length = link_req.length;
            p.auto_core = item.auto_core;
            packets[next_seq] = p;
          end
          next_seq++;
        end
      end

      // Completions, the first one due on each port
      for (int port = 0; port < 2; port++) begin
        if (cmp_taken[port]) cmp_valid[port] = 1'b0;
        if (!cmp_valid[port]) begin
          for (int i = 0; i < cmp_queue[port].size(); i++) begin
            if (cmp_queue[port][i].due <= cycle + 1) begin
              cmp_data[port]  = cmp_queue[port][i].data;
              cmp_valid[port] = 1'b1;
              cmp_queue[port].delete(i);
              break;
            end
          end
        end
      end

      // Expiries, one per cycle
      expire_valid = 1'b0;
      for (int i = 0; i < expire_queue.size(); i++) begin
        if (expire_queue[i].due <= cycle + 1) begin
          expire_valid  = 1'b1;
          expire_thread = expire_queue[i].thread;
          expire_stamp  = expire_queue[i].stamp;
          expire_queue.delete(i);
          break;
        end
      end

      // Skips and register releases
      pass_valid = 1'b0;
      for (int i = 0; i < pass_queue.size(); i++) begin
        if (pass_queue[i].due <= cycle + 1) begin
          pass_valid  = 1'b1;
          pass_thread = pass_queue[i].thread;
          pass_queue.delete(i);
          break;
        end
      end
      qrel_valid = 1'b0;
      for (int i = 0; i < qrel_queue.size(); i++) begin
        if (qrel_queue[i].due <= cycle + 1) begin
          qrel_valid  = 1'b1;
          qrel_thread = qrel_queue[i].thread;
          qrel_queue.delete(i);
          break;
        end
      end

      rel_ready = !ready_low && chance(ready_percent);
    end
  end

  // ---------------------------------------------------------------------
  // Status outputs against the model
  // ---------------------------------------------------------------------

  // The model marks a thread running when linked_valid_o pulses, which is the cycle the table
  // shows it, but marks it free or quarantined a cycle before the table does, because it acts
  // on the handshakes and expiries the table registers first. The table of cycle i therefore
  // holds the union of the model's busy masks of steps i and i - 1, and the counts lag it by
  // two more cycles. Entry 0 of each history is the previous step.
  localparam int unsigned HISTORY = 3;

  thread_mask_t              busy_history     [HISTORY];
  thread_mask_t              quar_history     [HISTORY];
  thread_mask_t              linked_history   [HISTORY];
  logic         [EPOCHS-1:0] need_history     [HISTORY];
  logic         [EPOCHS-1:0] held_history     [HISTORY];
  int unsigned               reset_edges = 0;

  function automatic logic [EPOCH_W-1:0] epoch_of(int unsigned seq);
    return EPOCH_W'(stamp_of(seq) >> (STAMP_W - EPOCH_W));
  endfunction

  function automatic void clear_status_history();
    for (int i = 0; i < HISTORY; i++) begin
      busy_history[i]   = '0;
      quar_history[i]   = '0;
      linked_history[i] = '0;
      need_history[i]   = '0;
      held_history[i]   = '0;
    end
  endfunction

  function automatic void check_status();
    thread_mask_t            busy;
    thread_mask_t            quar;
    thread_mask_t            linked;
    thread_mask_t            presented;
    logic       [EPOCHS-1:0] need;
    logic       [EPOCHS-1:0] held;
    int unsigned             inflight_want;
    int unsigned             quar_want;

    // Reset clears every status output. The first edge of a reset is skipped, because a reset
    // asserted in the time step of an edge races this check.
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges >= 2) begin
        check(quar_count == '0, $sformatf("quarantine count %0d in reset", quar_count));
        check(quar_mask == '0, "quarantine mask not clear in reset");
        check(inflight_count == '0, $sformatf("in-flight count %0d in reset", inflight_count));
        check(epoch_live == '0, $sformatf("epochs %b in reset", epoch_live));
      end
      clear_status_history();
      return;
    end
    reset_edges = 0;

    // Outputs of this cycle
    inflight_want = $countones(busy_history[1] | busy_history[2]);
    quar_want = $countones(quar_history[2]);
    check(quar_mask == quar_history[0], $sformatf(
          "quarantine mask %h, expected %h", quar_mask, quar_history[0]));
    check(int'(quar_count) == quar_want, $sformatf(
          "quarantine count %0d, expected %0d", quar_count, quar_want));
    check(int'(inflight_count) == inflight_want, $sformatf(
          "in-flight count %0d, expected %0d", inflight_count, inflight_want));
    check((need_history[0] & ~epoch_live) == '0, $sformatf(
          "epochs %b, linked threads need %b", epoch_live, need_history[0]));
    check((epoch_live & ~(held_history[0] | held_history[1])) == '0, $sformatf(
          "epochs %b, packets held only in %b", epoch_live, held_history[0] | held_history[1]));

    // Model after this step. A release presented on rel_o is already unlinked in the table
    // even while it waits for rel_ready_i.
    presented = '0;
    for (int slot = 0; slot < 2; slot++) begin
      int unsigned seq;
      seq = {1'b0, rel[slot].handle[30:0]};
      if (rel_valid[slot] && packets.exists(seq)) presented[packets[seq].thread] = 1'b1;
    end
    busy = '0;
    quar = '0;
    linked = '0;
    need = '0;
    held = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      bit open;
      busy[t] = (thread_state[t] == M_RUN) || (thread_state[t] == M_DONE);
      quar[t] = thread_state[t] == M_QUAR;
      open = (thread_seq[t] >= 0) && packets.exists(thread_seq[t]) &&
             !packets[thread_seq[t]].released;
      if (open) held[epoch_of(thread_seq[t])] = 1'b1;
      linked[t] = open && (busy[t] || quar[t]) && !presented[t];
      if (linked[t] && linked_history[0][t]) need[epoch_of(thread_seq[t])] = 1'b1;
    end
    for (int i = HISTORY - 1; i > 0; i--) begin
      busy_history[i]   = busy_history[i-1];
      quar_history[i]   = quar_history[i-1];
      linked_history[i] = linked_history[i-1];
      need_history[i]   = need_history[i-1];
      held_history[i]   = held_history[i-1];
    end
    busy_history[0]   = busy;
    quar_history[0]   = quar;
    linked_history[0] = linked;
    need_history[0]   = need;
    held_history[0]   = held;
  endfunction

  // ---------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------

  // The longest quiet stretch of a passing run is initialization (about 2,050 cycles) or a
  // drain waiting 1,000 cycles before it times out a stuck thread.
  localparam int unsigned STALL_LIMIT = 5000;
  localparam int unsigned TEST_LIMIT = 60000;

  int unsigned stall_cycles = 0;
  int          test_start = 0;
  bit          watchdog_fired = 1'b0;

  function automatic void watch_progress();
    bit progress;
    progress = (link_valid && link_ready) || (cmp_valid[0] && cmp_ready[0]) ||
               (cmp_valid[1] && cmp_ready[1]) || ((rel_valid != 2'b00) && rel_ready);
    stall_cycles = progress ? 0 : stall_cycles + 1;
    if (stall_cycles > STALL_LIMIT) begin
      check(1'b0, $sformatf("no handshake for %0d cycles", stall_cycles));
      watchdog_fired = 1'b1;
    end
    if (cycle - test_start > int'(TEST_LIMIT)) begin
      check(1'b0, $sformatf("test still running after %0d cycles", TEST_LIMIT));
      watchdog_fired = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Monitor, sampled at each rising edge
  // ---------------------------------------------------------------------

  completion_t        cmp_last              [2];
  bit                 cmp_last_valid        [2];
  bit                 expire_last_valid;
  thread_t            expire_last_thread;
  stamp_t             expire_last_stamp;
  thread_mask_t       turn_prev;
  bit                 rel_held;
  bit                 pass_hit;
  bit                 qrel_hit;
  logic         [1:0] rel_valid_prev;
  release_t           rel_prev              [2];
  bit                 quiet_outputs_checked;
  int                 latency_seen          [int unsigned];

  always @(posedge clk) begin
    cycle++;
    link_taken   = 1'b0;
    cmp_taken[0] = 1'b0;
    cmp_taken[1] = 1'b0;
    if (!rst_n || !init_done) begin
      if (rst_n && !init_done && quiet_outputs_checked) begin
        check(!link_ready && !cmp_ready[0] && !cmp_ready[1], "ready high during initialization");
        check(rel_valid == 2'b00, "release valid during initialization");
        check(!linked_valid, "linked valid during initialization");
      end
      cmp_last_valid[0] = 1'b0;
      cmp_last_valid[1] = 1'b0;
      expire_last_valid = 1'b0;
      turn_prev = '0;
      rel_held = 1'b0;
    end else begin
      // Links become running threads
      if (linked_valid) begin
        check(linking.size() != 0, $sformatf("linked %0d with no link pending", linked_thread));
        if (linking.size() != 0) begin
          thread_t want;
          want = linking.pop_front();
          check(linked_thread == want, $sformatf("linked %0d, expected %0d", linked_thread, want));
          thread_state[want] = M_RUN;
          if (packets[thread_seq[want]].auto_core) start_core(want, thread_seq[want]);
        end
      end

      // Ordered turn never given ahead of an older thread that has not passed
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thr_turn[t] && !turn_prev[t]) begin
          int seq;
          seq = thread_seq[t];
          check((seq >= 0) && (thread_state[t] == M_RUN), $sformatf(
                "turn of thread %0d that is not running", t));
          if (seq >= 0) begin
            for (int i = 0; i < domain_list[packets[seq].domain].size(); i++) begin
              int unsigned other;
              other = domain_list[packets[seq].domain][i];
              if (!stamp_older(stamp_of(other), stamp_of(seq))) continue;
              check(packets[other].passed || packets[other].flush_ok, $sformatf(
                    "turn of thread %0d ahead of packet %0d", t, other));
            end
          end
        end
      end
      turn_prev = thr_turn;

      // Skips and register releases of this cycle, judged on the state before it like the
      // completions of the previous cycle, which meet the expiry of the previous cycle
      pass_hit  = pass_valid && (thread_state[pass_thread] == M_RUN);
      qrel_hit  = qrel_valid && (thread_state[qrel_thread] == M_QUAR);
      for (int port = 0; port < 2; port++) begin
        if (cmp_last_valid[port]) classify(cmp_last[port], port, cycle - 1);
      end
      if (expire_last_valid) apply_expiry(expire_last_thread, expire_last_stamp, cycle - 1);
      if (pass_hit) begin
        packets[thread_seq[pass_thread]].passed = 1'b1;
      end
      if (qrel_hit && (thread_state[qrel_thread] == M_QUAR)) begin
        thread_freed[qrel_thread] = 1'b1;
        if (thread_dropped[qrel_thread]) thread_state[qrel_thread] = M_FREE;
      end

      // Revokes of the flush drops presented in this cycle
      for (int slot = 0; slot < 2; slot++) begin
        if (rel_valid[slot]) revoke_presented(rel[slot]);
      end

      // Releases, held unchanged while not taken
      check(!(rel_valid[1] && !rel_valid[0]), "second release without the first");
      if (rel_held) begin
        check(
            (rel_valid == rel_valid_prev) && (rel[0] == rel_prev[0]) &&
              (!rel_valid[1] || (rel[1] == rel_prev[1])),
            "release changed while not taken");
      end
      rel_held = (rel_valid != 2'b00) && !rel_ready;
      rel_valid_prev = rel_valid;
      rel_prev[0] = rel[0];
      rel_prev[1] = rel[1];
      if (rel_ready) begin
        if (rel_valid[0]) take_release(rel[0], 0);
        if (rel_valid[1]) take_release(rel[1], 1);
      end

      // Threads back to the pool
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (free_set[t]) begin
          bit ok;
          ok = (thread_seq[t] >= 0) && packets[thread_seq[t]].released &&
               (thread_state[t] == M_FREE);
          check(ok, $sformatf("thread %0d returned too early", t));
          check(!pool[t], $sformatf("thread %0d returned twice", t));
          pool[t] = 1'b1;
          thread_state[t] = M_FREE;
          thread_seq[t] = -1;
        end
      end

      // Thread ends and errors
      for (int s = 0; s < END_SLOTS; s++) begin
        if (thread_end[s].valid) begin
          end_seen[thread_end[s].kind]++;
          check(
              (s < 2) ? (thread_end[s].kind == END_COMPLETE) :
                (s == 2) ? (thread_end[s].kind == END_EXPIRE) :
                (thread_end[s].kind == END_REVOKE),
              $sformatf("thread end in slot %0d", s));
        end
      end
      for (int s = 0; s < 4; s++) begin
        if (trk_err[s].valid) err_seen[trk_err[s].kind]++;
      end
      if (retag_count) retags_seen++;


      // Handshakes of this cycle
      if (link_valid && link_ready) begin
        thread_t t;
        int unsigned seq;
        link_taken = 1'b1;
        t = link_req.thread;
        seq = link_seq_offered;
        packets[seq].link_cycle = cycle;
        thread_seq[t] = int'(seq);
        thread_state[t] = M_LINKING;
        thread_dropped[t] = 1'b0;
        thread_freed[t] = 1'b0;
        domain_list[link_req.domain].push_back(seq);
        linking.push_back(t);
      end
      for (int port = 0; port < 2; port++) begin
        cmp_last_valid[port] = cmp_valid[port] && cmp_ready[port];
        cmp_last[port] = cmp_data[port];
        cmp_taken[port] = cmp_last_valid[port];
      end
      expire_last_valid  = expire_valid;
      expire_last_thread = expire_thread;
      expire_last_stamp  = expire_stamp;
    end
    check_status();
    watch_progress();
    if (watchdog_fired) begin
      $display("tb_trk: FAIL %s (watchdog, %0d of %0d checks)", test_name[current],
               test_errors[current], test_checks[current]);
      $fatal(1, "tb_trk: watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #(HALF_PERIOD / 2);
  endtask

  function automatic void clear_model();
    packets.delete();
    next_seq = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_seq[t] = -1;
      thread_state[t] = M_FREE;
      thread_dropped[t] = 1'b0;
      thread_freed[t] = 1'b0;
      pool[t] = 1'b1;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      domain_list[d].delete();
      retag_list[d].delete();
    end
    linking.delete();
    link_queue.delete();
    cmp_queue[0].delete();
    cmp_queue[1].delete();
    expire_queue.delete();
    pass_queue.delete();
    qrel_queue.delete();
    for (int k = 0; k < ERR_KINDS; k++) begin
      err_expected[k] = 0;
      err_seen[k] = 0;
    end
    for (int k = 0; k < 3; k++) begin
      end_expected[k] = 0;
      end_seen[k] = 0;
    end
    retags_expected = 0;
    retags_seen = 0;
    released_total = 0;
    latency_seen.delete();
  endfunction

  function automatic void quiet_traffic();
    auto_links = 1'b0;
    hang_percent = 0;
    skip_percent = 0;
    retag_percent = 0;
    duplicate_percent = 0;
    malformed_percent = 0;
    copies_percent = 0;
    drop_percent = 0;
    ready_percent = 100;
    ready_low = 1'b0;
    domain_base = '0;
    domain_count = 16;
    inflight_limit = NUM_THREADS;
    run_min = 4;
    run_max = 200;
    wdog_limit = 400;
    late_percent = 50;
    qrel_percent = 50;
  endfunction

  // Initialization, bounded in cycles
  task automatic wait_init();
    int unsigned waited = 0;
    while (!init_done && (waited < 3 * INIT_CYCLES)) begin
      run_cycles(1);
      waited++;
    end
    check(init_done, $sformatf("initialization not done after %0d cycles", waited));
  endtask

  // Reset, then wait for the domain table to be initialized
  task automatic reset_dut(bit check_init);
    rst_n = 1'b0;
    quiet_traffic();
    run_cycles(4);
    clear_model();
    quiet_outputs_checked = check_init;
    rst_n = 1'b1;
    if (check_init) begin
      int unsigned waited = 0;
      while (!init_done && (waited < 3 * INIT_CYCLES)) begin
        run_cycles(1);
        waited++;
      end
      check(init_done, "initialization never finished");
      check(waited >= INIT_CYCLES - 2, $sformatf("initialization took only %0d cycles", waited));
      check(waited <= INIT_CYCLES + 8, $sformatf("initialization took %0d cycles", waited));
    end else begin
      wait_init();
      run_cycles(1);
    end
    quiet_outputs_checked = 1'b0;
  endtask

  // Link one packet into a domain and wait until it runs
  task automatic dispatch(input domain_t domain, output int unsigned seq);
    link_item_t item;
    item.domain = domain;
    item.cls = class_e'(rand32() % 3);
    item.auto_core = 1'b0;
    seq = next_seq + link_queue.size();
    link_queue.push_back(item);
    while (!((packets.exists(
        seq
    )) && (thread_state[packets[seq].thread] == M_RUN) &&
        (thread_seq[packets[seq].thread] == int'(seq))))
      run_cycles(1);
  endtask

  function automatic completion_t simple_completion(int unsigned seq);
    completion_t c;
    c = '0;
    c.thread = packets[seq].thread;
    c.seq = seq;
    c.op = OP_ENQUEUE;
    c.copies = NCOPIES_W'(1);
    c.queues[0] = QUEUE_W'(seq % 64);
    c.handle = completion_handle(seq);
    c.length = LENGTH_W'(seq);
    return c;
  endfunction

  // Complete packet seq with its handshake in cycle due
  function automatic void complete_at(int unsigned seq, int due);
    push_completion(simple_completion(seq), due);
  endfunction

  function automatic void retag_at(int unsigned seq, domain_t target, int due);
    completion_t c;
    c = simple_completion(seq);
    c.retag = 1'b1;
    c.retag_domain = target;
    push_completion(c, due);
  endfunction

  // Wait until every packet has left and every non-quarantined thread is back
  task automatic drain(bit release_quarantine);
    int unsigned waited = 0;
    auto_links = 1'b0;
    ready_low = 1'b0;
    ready_percent = 100;
    while (waited < DRAIN_LIMIT) begin
      bit busy;
      busy = (link_queue.size() != 0) || link_valid || (linking.size() != 0) ||
             (cmp_queue[0].size() != 0) || (cmp_queue[1].size() != 0) ||
             (expire_queue.size() != 0) || (qrel_queue.size() != 0);
      foreach (packets[seq]) if (!packets[seq].released) busy = 1'b1;
      if (!busy) break;
      // Threads that never finish are timed out
      if ((waited % 1000) == 999) begin
        foreach (packets[seq]) begin
          thread_t t;
          t = packets[seq].thread;
          if (!packets[seq].released && (thread_seq[t] == int'(seq)) &&
              (thread_state[t] == M_RUN)) begin
            push_expiry(t, seq, cycle + 2 + (expire_queue.size()));
          end
        end
      end
      run_cycles(1);
      waited++;
    end
    foreach (packets[seq]) begin
      check(packets[seq].released, $sformatf("packet %0d never released", seq));
    end
    if (release_quarantine) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thread_state[t] == M_QUAR) begin
          thread_item_t item;
          item.thread = thread_t'(t);
          item.due = cycle + 1 + qrel_queue.size();
          qrel_queue.push_back(item);
        end
      end
      while (qrel_queue.size() != 0) run_cycles(1);
    end
    run_cycles(12);
  endtask

  // Counts and status outputs once the tracker is quiet
  task automatic check_quiet(bit all_home);
    int unsigned quarantined = 0;
    logic [EPOCHS-1:0] epochs = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_state[t] == M_QUAR) quarantined++;
      check(quar_mask[t] == (thread_state[t] == M_QUAR), $sformatf("quarantine flag of %0d", t));
      check(!thr_running[t] || (thread_state[t] == M_RUN), $sformatf("running flag of %0d", t));
    end
    foreach (packets[seq]) begin
      if (!packets[seq].released) epochs[stamp_of(seq) [STAMP_W-1-:EPOCH_W]] = 1'b1;
    end
    check(epoch_live == epochs, $sformatf("epochs %b, expected %b", epoch_live, epochs));
    check(int'(inflight_count) == count_inflight(), $sformatf(
          "in-flight count %0d, expected %0d", inflight_count, count_inflight()));
    check(int'(quar_count) == quarantined, $sformatf(
          "quarantine count %0d, expected %0d", quar_count, quarantined));
    if (all_home) begin
      check(count_pool() == NUM_THREADS - quarantined, $sformatf(
            "%0d threads in the pool, %0d quarantined", count_pool(), quarantined));
    end
    for (int k = 0; k < ERR_KINDS; k++) begin
      check(err_seen[k] == err_expected[k], $sformatf(
            "error kind %0d seen %0d times, expected %0d", k, err_seen[k], err_expected[k]));
    end
    for (int k = 0; k < 3; k++) begin
      check(end_seen[k] == end_expected[k], $sformatf(
            "thread end %0d seen %0d times, expected %0d", k, end_seen[k], end_expected[k]));
    end
    check(retags_seen == retags_expected, $sformatf(
          "%0d re-tags counted, expected %0d", retags_seen, retags_expected));
  endtask

  // Cycle in which packet seq was released, waiting for it
  task automatic wait_release(int unsigned seq, int unsigned limit, output int when);
    int unsigned waited = 0;
    while (!packets[seq].released && (waited < limit)) begin
      run_cycles(1);
      waited++;
    end
    when = packets[seq].released ? packets[seq].rel_cycle : -1;
  endtask

  // Flip one stored bit of a RAM entry
  task automatic corrupt_record(thread_t t);
    if (t[THREAD_W-1]) u_dut.u_rec1_ram.mem[t[PORT_THREAD_W-1:0]][0] ^= 1'b1;
    else u_dut.u_rec0_ram.mem[t[PORT_THREAD_W-1:0]][0] ^= 1'b1;
  endtask

  task automatic corrupt_context(thread_t t);
    u_dut.u_ctx_ram.mem[t][HANDLE_W] ^= 1'b1;
  endtask

  task automatic corrupt_domain(domain_t d);
    if (d[0]) u_dut.u_dom.u_odd_ram.mem[d[DOMAIN_W-1:1]][0] ^= 1'b1;
    else u_dut.u_dom.u_even_ram.mem[d[DOMAIN_W-1:1]][0] ^= 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_init();
    reset_dut(1'b1);
    run_cycles(20);
    check_quiet(1'b1);
  endtask

  // Every thread in one domain, back-to-back links, random completion order
  task automatic test_one_domain();
    int unsigned floor;
    reset_dut(1'b0);
    domain_base = DOMAIN_W'(12'h5a3);
    domain_count = 1;
    run_min = 1;
    run_max = 400;
    auto_links = 1'b1;
    link_percent = 100;
    run_cycles(3000);
    floor = release_floor(3000, 34);
    drain(1'b0);
    check_quiet(1'b1);
    check(released_total > floor, $sformatf(
          "only %0d packets released, at least %0d expected", released_total, floor));
  endtask

  // Many domains, every outcome, backpressure
  task automatic test_random();
    int unsigned floor;
    reset_dut(1'b0);
    domain_count = 24;
    auto_links = 1'b1;
    link_percent = 90;
    ready_percent = 90;
    drop_percent = 10;
    copies_percent = 30;
    malformed_percent = 3;
    retag_percent = 10;
    duplicate_percent = 3;
    skip_percent = 20;
    hang_percent = 2;
    wdog_limit = 300;
    run_cycles(12000);
    floor = release_floor(12000, 47);
    drain(1'b1);
    check_quiet(1'b1);
    check(released_total > floor, $sformatf(
          "only %0d packets released, at least %0d expected", released_total, floor));
  endtask

  // Completion to release in two cycles, and one more per finished packet of a chain
  task automatic test_latency();
    int unsigned seq[6];
    int when;
    int start;
    reset_dut(1'b0);
    for (int i = 0; i < 6; i++) dispatch(DOMAIN_W'(40), seq[i]);
    run_cycles(4);
    complete_at(seq[1], cycle + 2);
    complete_at(seq[2], cycle + 3);
    complete_at(seq[3], cycle + 4);
    run_cycles(10);
    check(!packets[seq[1]].released, "packet released behind a running head");
    start = cycle + 2;
    complete_at(seq[0], start);
    for (int i = 0; i < 4; i++) begin
      wait_release(seq[i], 20, when);
      check(when == start + DIRECT_CYCLES + i, $sformatf(
            "packet %0d of the chain released in cycle %0d, completion in %0d", i, when, start));
    end

    // Head completing in the cycle its predecessor is released
    start = cycle + 2;
    complete_at(seq[4], start);
    complete_at(seq[5], start + 1);
    wait_release(seq[4], 20, when);
    check(when == start + DIRECT_CYCLES, $sformatf("head released in %0d", when - start));
    wait_release(seq[5], 20, when);
    check(when == start + 1 + DIRECT_CYCLES, $sformatf(
          "successor completing behind the release took %0d", when - start - 1));

    // A re-tag to an empty domain leaves at once
    dispatch(DOMAIN_W'(41), seq[0]);
    run_cycles(4);
    start = cycle + 2;
    retag_at(seq[0], DOMAIN_W'(42), start);
    wait_release(seq[0], 20, when);
    check(when == start + DIRECT_CYCLES, $sformatf("re-tag released in %0d", when - start));
    // Successors behind a re-tag that is released at once: a head re-tagging to its own
    // domain, a head and its successor re-tagging into one empty domain, and two successors
    // re-tagging into one empty domain behind a plain head
    for (int variant = 0; variant < 3; variant++) begin
      domain_t domain;
      domain_t target;
      domain = DOMAIN_W'(44 + 2 * variant);
      target = (variant == 0) ? domain : DOMAIN_W'(45 + 2 * variant);
      for (int i = 0; i < 3; i++) dispatch(domain, seq[i]);
      run_cycles(4);
      case (variant)
        0: complete_at(seq[1], cycle + 2);
        1: retag_at(seq[1], target, cycle + 2);
        default: begin
          retag_at(seq[1], target, cycle + 2);
          retag_at(seq[2], target, cycle + 3);
        end
      endcase
      run_cycles(10);
      start = cycle + 2;
      if (variant == 2) complete_at(seq[0], start);
      else retag_at(seq[0], target, start);
      for (int i = 0; i < ((variant == 2) ? 3 : 2); i++) begin
        wait_release(seq[i], 20, when);
        check(when == start + DIRECT_CYCLES + i, $sformatf(
              "re-tag variant %0d: packet %0d released in cycle %0d, completion in %0d",
              variant, i, when, start));
      end
      drain(1'b0);
    end

    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // New entry linked while the only entry of its domain is released
  task automatic test_link_race();
    reset_dut(1'b0);
    for (int offset = 0; offset < 8; offset++) begin
      int unsigned first;
      int unsigned second;
      int start;
      dispatch(DOMAIN_W'(77), first);
      run_cycles(3);
      start = cycle + 2;
      complete_at(first, start);
      run_cycles(offset);
      dispatch(DOMAIN_W'(77), second);
      run_cycles(3);
      complete_at(second, cycle + 2);
      begin
        int when;
        wait_release(second, 100, when);
        check(when > 0, $sformatf("entry linked at offset %0d never released", offset));
      end
    end
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // Completion one cycle before, in and after the expiry cycle
  task automatic test_expire_vs_completion();
    reset_dut(1'b0);
    for (int offset = -1; offset <= 1; offset++) begin
      int unsigned seq;
      int expiry;
      int when;
      dispatch(DOMAIN_W'(100 + offset), seq);
      run_cycles(4);
      expiry = cycle + 4;
      push_expiry(packets[seq].thread, seq, expiry);
      complete_at(seq, expiry + offset);
      wait_release(seq, 50, when);
      check(when > 0, $sformatf("offset %0d never released", offset));
      if (offset <= 0) begin
        check(packets[seq].completed && !packets[seq].expired, $sformatf(
              "completion at offset %0d lost to the expiry", offset));
      end else begin
        check(packets[seq].expired, "late completion won over the expiry");
      end
      run_cycles(10);
    end
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // Successors within the expiry budget: alone, during a chain, back to back
  task automatic test_expiry_latency();
    int unsigned head;
    int unsigned next;
    int unsigned chain[EXPIRY_CHAIN];
    int unsigned heads[4];
    int unsigned nexts[4];
    int expiry;
    int when;
    reset_dut(1'b0);

    dispatch(DOMAIN_W'(200), head);
    dispatch(DOMAIN_W'(200), next);
    run_cycles(3);
    complete_at(next, cycle + 2);
    run_cycles(8);
    expiry = cycle + 2;
    push_expiry(packets[head].thread, head, expiry);
    wait_release(next, 40, when);
    check((when > 0) && (when <= expiry + EXPIRY_CYCLES), $sformatf(
          "successor of a lone expiry after %0d cycles", when - expiry));

    // Long chain in another domain
    dispatch(DOMAIN_W'(201), head);
    dispatch(DOMAIN_W'(201), next);
    for (int i = 0; i < EXPIRY_CHAIN; i++) dispatch(DOMAIN_W'(202), chain[i]);
    run_cycles(2);
    for (int i = 1; i < EXPIRY_CHAIN; i++) complete_at(chain[i], cycle + 2 + i / 2);
    complete_at(next, cycle + 2);
    run_cycles(50);
    complete_at(chain[0], cycle + 2);
    expiry = cycle + 12;
    push_expiry(packets[head].thread, head, expiry);
    wait_release(next, 200, when);
    check((when > 0) && (when <= expiry + EXPIRY_CYCLES), $sformatf(
          "successor of an expiry during a chain after %0d cycles", when - expiry));

    // Back-to-back expiries
    for (int i = 0; i < 4; i++) begin
      dispatch(DOMAIN_W'(210 + i), heads[i]);
      dispatch(DOMAIN_W'(210 + i), nexts[i]);
    end
    run_cycles(2);
    for (int i = 0; i < 4; i++) complete_at(nexts[i], cycle + 2 + i);
    run_cycles(10);
    expiry = cycle + 2;
    for (int i = 0; i < 4; i++) push_expiry(packets[heads[i]].thread, heads[i], expiry + i);
    for (int i = 0; i < 4; i++) begin
      wait_release(nexts[i], 60, when);
      check((when > 0) && (when <= expiry + i + EXPIRY_CYCLES), $sformatf(
            "successor %0d of back-to-back expiries after %0d cycles", i, when - expiry - i));
    end
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // A quarantined thread waits for its drop and for its late completion or register release
  task automatic test_quarantine();
    int unsigned seq;
    thread_t t;
    int expiry;
    reset_dut(1'b0);

    // Late completion while the drop is held by backpressure
    dispatch(DOMAIN_W'(300), seq);
    t = packets[seq].thread;
    ready_low = 1'b1;
    expiry = cycle + 3;
    push_expiry(t, seq, expiry);
    complete_at(seq, expiry + 4);
    run_cycles(30);
    check(!pool[t], "thread returned while its drop was held");
    check(thread_state[t] == M_QUAR && thread_freed[t], "late completion not seen");
    ready_low = 1'b0;
    run_cycles(10);
    check(packets[seq].released && pool[t], "thread not returned after its drop");

    // Register release before the drop, then after it
    for (int order = 0; order < 2; order++) begin
      thread_item_t item;
      dispatch(DOMAIN_W'(301 + order), seq);
      t = packets[seq].thread;
      if (order == 0) ready_low = 1'b1;
      expiry = cycle + 3;
      push_expiry(t, seq, expiry);
      item.thread = t;
      item.due = expiry + ((order == 0) ? 4 : 30);
      qrel_queue.push_back(item);
      run_cycles(20);
      if (order == 0) begin
        check(!pool[t], "register release returned a thread with its drop held");
        ready_low = 1'b0;
      end else begin
        check(packets[seq].released && !pool[t], "thread returned before its register release");
      end
      run_cycles(20);
      check(pool[t], $sformatf("thread not returned, order %0d", order));
    end

    // Register release of a thread that is not quarantined
    begin
      thread_item_t item;
      dispatch(DOMAIN_W'(303), seq);
      item.thread = packets[seq].thread;
      item.due = cycle + 2;
      qrel_queue.push_back(item);
      run_cycles(10);
      check(thread_state[packets[seq].thread] == M_RUN, "register release of a running thread");
      complete_at(seq, cycle + 2);
    end
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // Duplicate, unknown, wrong port, late and malformed completions
  task automatic test_bad_completions();
    int unsigned seq;
    completion_t c;
    reset_dut(1'b0);
    for (int round = 0; round < 40; round++) begin
      dispatch(DOMAIN_W'(400 + round % 5), seq);
      c = simple_completion(seq);
      case (round % 8)
        0: begin
          push_completion(c, cycle + 2);
          push_completion(c, cycle + 3);
        end
        1: begin
          c.seq = c.seq ^ 32'h100;
          push_completion(c, cycle + 2);
          complete_at(seq, cycle + 4);
        end
        2: begin
          c.thread = c.thread ^ thread_t'(1 << (THREAD_W - 1));
          cmp_queue[packets[seq].thread[THREAD_W-1]].push_back('{c, cycle + 2});
          complete_at(seq, cycle + 4);
        end
        3: begin
          c.op = OP_RESERVED;
          push_completion(c, cycle + 2);
        end
        4: begin
          c.op = OP_COPIES;
          c.copies = EGRESS ? NCOPIES_W'(0) : NCOPIES_W'(2);
          push_completion(c, cycle + 2);
        end
        5: begin
          c.queues[0] = EGRESS ? QUEUE_W'(200) : QUEUE_W'(64);
          c.retag = 1'b1;
          c.retag_domain = DOMAIN_W'(999);
          push_completion(c, cycle + 2);
        end
        6: begin
          push_expiry(packets[seq].thread, seq, cycle + 2);
          push_completion(c, cycle + 6);
          push_completion(c, cycle + 9);
        end
        default: begin
          // A free thread
          for (int t = 0; t < PORT_THREADS; t++) begin
            if (pool[t]) begin
              c.thread = thread_t'(t);
              break;
            end
          end
          push_completion(c, cycle + 2);
          complete_at(seq, cycle + 5);
        end
      endcase
      run_cycles(12);
    end
    drain(1'b1);
    check_quiet(1'b1);
    check(
        err_seen[ERR_DUPLICATE] != 0 && err_seen[ERR_UNKNOWN] != 0 &&
          err_seen[ERR_WRONG_PORT] != 0 && err_seen[ERR_LATE] != 0 &&
          err_seen[ERR_MALFORMED] != 0,
        "an error kind was never raised");
  endtask

  // A whole flow moves from A to B while B receives dispatches
  task automatic test_retag();
    int unsigned seq[4];
    int when;
    reset_dut(1'b0);

    // A re-tag held behind a running packet of its new domain: 11 and 14 in A, 10 and 15
    // in B. 11 moves into B between 10 and 15 while 10 runs, and 15 waits for it.
    dispatch(DOMAIN_W'(501), seq[0]);
    dispatch(DOMAIN_W'(500), seq[1]);
    dispatch(DOMAIN_W'(500), seq[2]);
    dispatch(DOMAIN_W'(501), seq[3]);
    run_cycles(2);
    retag_at(seq[1], DOMAIN_W'(501), cycle + 4);
    complete_at(seq[3], cycle + 8);
    run_cycles(30);
    check(!packets[seq[3]].released, "younger packet overtook a pending re-tag");
    check(!packets[seq[1]].released, "re-tagged packet overtook an older running packet");
    complete_at(seq[0], cycle + 2);
    complete_at(seq[2], cycle + 3);
    wait_release(seq[3], 40, when);
    check(
        packets[seq[0]].rel_cycle < packets[seq[1]].rel_cycle &&
          packets[seq[1]].rel_cycle < packets[seq[3]].rel_cycle,
        "records not in the order 10, 11, 15");

    // Flow A re-tagged to B under load
    domain_base = DOMAIN_W'(520);
    domain_count = 2;
    auto_links = 1'b1;
    link_percent = 100;
    retag_percent = 50;
    run_min = 1;
    run_max = 60;
    run_cycles(4000);

    // Many domains with random re-tags and hangs
    domain_base = DOMAIN_W'(600);
    domain_count = 8;
    retag_percent = 30;
    hang_percent = 2;
    wdog_limit = 200;
    ready_percent = 85;
    run_max = 200;
    run_cycles(6000);
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // A chain gives way to other heads after the chain limit
  task automatic test_chain_limit();
    int unsigned chain[LIMIT_CHAIN];
    int unsigned other;
    int start;
    int when;
    reset_dut(1'b0);
    for (int i = 0; i < LIMIT_CHAIN; i++) dispatch(DOMAIN_W'(700), chain[i]);
    dispatch(DOMAIN_W'(701), other);
    run_cycles(2);
    for (int i = 1; i < LIMIT_CHAIN; i++) complete_at(chain[i], cycle + 2 + i / 2);
    run_cycles(40);
    start = cycle + 2;
    complete_at(chain[0], start);
    complete_at(other, start + 3);
    wait_release(other, 100, when);
    check((when > 0) && (when <= start + 3 + DIRECT_CYCLES + CHAIN_LIMIT + 4), $sformatf(
          "other head waited %0d cycles behind a chain", when - start - 3));
    check(!packets[chain[LIMIT_CHAIN-1]].released ||
          (packets[chain[LIMIT_CHAIN-1]].rel_cycle > when),
          "chain was not interrupted");
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // Parity error on the record of a head found done by the chain, running entries behind it
  task automatic test_parity_head();
    int unsigned seq[6];
    int when;
    reset_dut(1'b0);
    for (int i = 0; i < 6; i++) dispatch(DOMAIN_W'(800), seq[i]);
    for (int i = 1; i < 6; i++) packets[seq[i]].flush_ok = 1'b1;
    run_cycles(2);
    complete_at(seq[1], cycle + 2);
    complete_at(seq[3], cycle + 3);
    run_cycles(10);
    corrupt_record(packets[seq[1]].thread);
    err_expected[ERR_PARITY_RECORD]++;
    err_expected[ERR_FLUSH]++;
    complete_at(seq[0], cycle + 2);
    wait_release(seq[0], 20, when);
    check(when > 0, "head in front of the bad record not released");
    run_cycles(60);
    for (int i = 1; i < 6; i++) begin
      check(packets[seq[i]].released, $sformatf("entry %0d of the flushed domain left", i));
    end
    // The revoked entries complete late
    for (int i = 1; i < 6; i++) begin
      if (!packets[seq[i]].completed) complete_at(seq[i], cycle + 2 + i);
    end
    run_cycles(20);
    // The domain works again
    dispatch(DOMAIN_W'(800), seq[0]);
    complete_at(seq[0], cycle + 2);
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // Parity error on a domain-table entry, found by the next link
  task automatic test_parity_domain();
    int unsigned seq[4];
    reset_dut(1'b0);
    for (int i = 0; i < 3; i++) dispatch(DOMAIN_W'(901), seq[i]);
    for (int i = 0; i < 3; i++) packets[seq[i]].flush_ok = 1'b1;
    complete_at(seq[1], cycle + 2);
    run_cycles(6);
    corrupt_domain(DOMAIN_W'(901));
    err_expected[ERR_PARITY_DOMAIN]++;
    err_expected[ERR_FLUSH]++;
    dispatch(DOMAIN_W'(901), seq[3]);
    run_cycles(40);
    for (int i = 0; i < 3; i++) begin
      check(packets[seq[i]].released, $sformatf("entry %0d of the flushed domain left", i));
    end
    complete_at(seq[3], cycle + 2);
    complete_at(seq[0], cycle + 3);
    complete_at(seq[2], cycle + 4);
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // Parity error on the context RAM during a synthesized drop
  task automatic test_parity_context();
    int unsigned seq[2];
    int when;
    reset_dut(1'b0);
    dispatch(DOMAIN_W'(950), seq[0]);
    dispatch(DOMAIN_W'(950), seq[1]);
    complete_at(seq[1], cycle + 2);
    run_cycles(6);
    corrupt_context(packets[seq[0]].thread);
    packets[seq[0]].context_bad = 1'b1;
    err_expected[ERR_PARITY_CONTEXT]++;
    push_expiry(packets[seq[0]].thread, seq[0], cycle + 2);
    wait_release(seq[1], 40, when);
    check(when > 0, "successor of a drop with a bad context not released");
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // Skips move the ordered turn along each domain
  task automatic test_turn();
    reset_dut(1'b0);
    domain_count = 4;
    auto_links = 1'b1;
    link_percent = 60;
    skip_percent = 60;
    run_min = 20;
    run_max = 300;
    inflight_limit = NUM_THREADS * 25 / 32;
    run_cycles(5000);
    // Let the turn settle, then every running thread must hold it exactly when due
    auto_links = 1'b0;
    run_cycles(400);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_state[t] == M_RUN) begin
        bit due = 1'b1;
        int seq;
        seq = thread_seq[t];
        for (int i = 0; i < domain_list[packets[seq].domain].size(); i++) begin
          int unsigned other;
          other = domain_list[packets[seq].domain][i];
          if (stamp_older(stamp_of(other), stamp_of(seq)) && !packets[other].passed) due = 1'b0;
        end
        check(thr_turn[t] == due, $sformatf(
              "turn of thread %0d is %0b, expected %0b", t, thr_turn[t], due));
        check(thr_passed[t] == packets[seq].passed, $sformatf("passed flag of thread %0d", t));
      end
    end
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // Reset under traffic, with offers in the first cycle after it
  task automatic test_reset();
    reset_dut(1'b0);
    domain_count = 8;
    auto_links = 1'b1;
    retag_percent = 10;
    hang_percent = 2;
    ready_percent = 80;
    run_cycles(1500);
    // Offers are held through reset and initialization
    rst_n = 1'b0;
    run_cycles(3);
    clear_model();
    quiet_traffic();
    begin
      completion_t c;
      c = '0;
      c.thread = thread_t'(5);
      c.seq = 32'd77;
      push_completion(c, cycle + 1);
    end
    quiet_outputs_checked = 1'b1;
    rst_n = 1'b1;
    run_cycles(2);
    check(cmp_valid[0] && !cmp_ready[0], "completion not held during initialization");
    wait_init();
    run_cycles(3);
    quiet_outputs_checked = 1'b0;
    auto_links = 1'b1;
    domain_count = 8;
    run_cycles(2000);
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // ---------------------------------------------------------------------
  // Link pipeline cases. A link taken at edge h is checked in the cycle that ends at edge
  // h + 1 (L1) and written into the thread table in the cycle that ends at edge h + 2 (L2).
  // ---------------------------------------------------------------------

  // Offer a link now, so that its handshake is at the next edge
  function automatic int unsigned offer_link(domain_t domain);
    link_item_t item;
    item.domain = domain;
    item.cls = class_e'(rand32() % 3);
    item.auto_core = 1'b0;
    link_queue.push_back(item);
    return next_seq + link_queue.size() - 1;
  endfunction

  task automatic wait_running(int unsigned seq);
    int unsigned waited = 0;
    while (!(packets.exists(
        seq
    ) && (thread_seq[packets[seq].thread] == int'(seq)) &&
             (thread_state[packets[seq].thread] == M_RUN)) && (waited < 100)) begin
      run_cycles(1);
      waited++;
    end
    check(waited < 100, $sformatf("packet %0d never ran", seq));
  endtask

  // The only entry of a domain is released while the next dispatch into it is in L1 or L2,
  // and a second dispatch follows back to back
  task automatic test_link_head_gone();
    int unsigned hits_l1 = 0;
    int unsigned hits_l2 = 0;
    reset_dut(1'b0);
    for (int k = 1; k <= 7; k++) begin
      int unsigned first;
      int unsigned second;
      int unsigned third;
      domain_t domain;
      int start;
      int when;
      domain = DOMAIN_W'(1000 + k);
      dispatch(domain, first);
      run_cycles(3);
      start = cycle;
      complete_at(first, start + 3);
      if (k > 1) run_cycles(k - 1);
      second = offer_link(domain);
      third = offer_link(domain);
      wait_running(third);
      wait_release(first, 20, when);
      check(packets[second].link_cycle == start + k, $sformatf(
            "link taken at edge %0d, planned %0d", packets[second].link_cycle, start + k));
      check(packets[third].link_cycle == packets[second].link_cycle + 1,
            "second dispatch not back to back");
      if (when == packets[second].link_cycle + 1) hits_l1++;
      if (when == packets[second].link_cycle + 2) hits_l2++;

      // The younger entry finishes first and must wait for the new head
      complete_at(third, cycle + 2);
      run_cycles(8);
      check(!packets[third].released, $sformatf("offset %0d: entry overtook the new head", k));
      complete_at(second, cycle + 2);
      wait_release(third, 20, when);
      check(when > 0, $sformatf("offset %0d: domain hung after its head left", k));
    end
    check(hits_l1 != 0, "no release of the tail in the L1 cycle");
    check(hits_l2 != 0, "no release of the tail in the L2 cycle");
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // Links in consecutive cycles into an empty and into a busy domain, released as a chain
  task automatic test_link_back_to_back();
    int unsigned seq[8];
    int when;
    int start;
    reset_dut(1'b0);
    for (int round = 0; round < 2; round++) begin
      domain_t domain;
      domain = DOMAIN_W'(1100 + round);
      if (round == 1) dispatch(domain, seq[0]);
      for (int i = round; i < 8; i++) seq[i] = offer_link(domain);
      wait_running(seq[7]);
      for (int i = round + 1; i < 8; i++) begin
        check(packets[seq[i]].link_cycle == packets[seq[i-1]].link_cycle + 1, $sformatf(
              "round %0d: link %0d not back to back", round, i));
      end
      run_cycles(4);
      check(thr_turn[packets[seq[0]].thread], "head of the new list without the turn");
      for (int i = 1; i < 8; i++) begin
        check(!thr_turn[packets[seq[i]].thread], $sformatf("entry %0d holds the turn", i));
      end
      for (int i = 7; i >= 1; i--) complete_at(seq[i], cycle + 9 - i);
      run_cycles(12);
      start = cycle + 2;
      complete_at(seq[0], start);
      for (int i = 0; i < 8; i++) begin
        wait_release(seq[i], 20, when);
        check(when == start + DIRECT_CYCLES + i, $sformatf(
              "round %0d: entry %0d released in %0d, head completed in %0d", round, i, when,
              start));
      end
    end
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // A re-tag insertion into B matches B while a link into B is in L2. In the first sweep B's
  // only older packet leaves as the re-tag is handed over, so the link in L2 is B's head. In
  // the second the older packet stays and the link goes behind it.
  int unsigned flight_seen;
  int unsigned flight_head_seen;

  always @(posedge clk) begin
    if (rst_n && (u_dut.u_rtg.state_q == u_dut.u_rtg.INSERT_MATCH) &&
        u_dut.link_flight.valid && (u_dut.link_flight.domain == u_dut.u_rtg.domain_q)) begin
      flight_seen++;
      if (u_dut.link_flight.head) flight_head_seen++;
    end
  end

  task automatic test_link_retag();
    reset_dut(1'b0);
    flight_seen = 0;
    flight_head_seen = 0;
    for (int sweep = 0; sweep < 2; sweep++) begin
      for (int k = 1; k <= 7; k++) begin
        int unsigned older;
        int unsigned moved;
        int unsigned linked;
        domain_t a;
        domain_t b;
        int start;
        int when;
        a = DOMAIN_W'(1200 + 16 * sweep + 2 * k);
        b = a + 1'b1;
        dispatch(b, older);
        dispatch(a, moved);
        run_cycles(3);
        start = cycle;
        if (sweep == 0) complete_at(older, start + 2);
        retag_at(moved, b, start + 3);
        if (k > 1) run_cycles(k - 1);
        linked = offer_link(b);
        wait_running(linked);
        check(packets[linked].link_cycle == start + k, $sformatf(
              "link taken at edge %0d, planned %0d", packets[linked].link_cycle, start + k));
        run_cycles(10);
        complete_at(linked, cycle + 2);
        if (sweep == 1) complete_at(older, cycle + 4);
        wait_release(linked, 40, when);
        check(when > 0, $sformatf("sweep %0d offset %0d: link behind the insertion hung", sweep, k));
        check(packets[moved].released && (packets[moved].rel_cycle < when), $sformatf(
              "sweep %0d offset %0d: re-tagged packet not released first", sweep, k));
      end
    end
    check(flight_head_seen != 0, "no insertion met a link in L2 that becomes head");
    check(flight_seen > flight_head_seen, "no insertion met a link in L2 behind a tail");
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // A flush of a domain starts while a link into that domain is in L2
  int unsigned flush_flight_seen;

  always @(posedge clk) begin
    if (rst_n && u_dut.hold_flush.valid && u_dut.u_dom.l2_valid_q &&
        (u_dut.u_dom.l2_q.domain == u_dut.hold_flush.domain)) begin
      flush_flight_seen++;
    end
  end

  task automatic test_link_flush();
    reset_dut(1'b0);
    flush_flight_seen = 0;
    for (int k = 0; k <= 6; k++) begin
      int unsigned seq[3];
      int unsigned linked;
      domain_t domain;
      int start;
      domain = DOMAIN_W'(1300 + k);
      for (int i = 0; i < 3; i++) dispatch(domain, seq[i]);
      for (int i = 1; i < 3; i++) packets[seq[i]].flush_ok = 1'b1;
      complete_at(seq[1], cycle + 2);
      run_cycles(8);
      corrupt_record(packets[seq[1]].thread);
      err_expected[ERR_PARITY_RECORD]++;
      err_expected[ERR_FLUSH]++;
      start = cycle;
      complete_at(seq[0], start + 1);
      if (k > 0) run_cycles(k);
      linked = offer_link(domain);
      run_cycles(1);
      packets[linked].flush_ok = 1'b1;
      run_cycles(60);
      check(packets[seq[0]].released, $sformatf("offset %0d: head not released", k));
      check(packets[seq[1]].released && packets[seq[2]].released, $sformatf(
            "offset %0d: flushed entries left behind", k));
      for (int i = 1; i < 3; i++) begin
        if (!packets[seq[i]].completed) complete_at(seq[i], cycle + 2 + i);
      end
      if (!packets[linked].completed) complete_at(linked, cycle + 6);
      run_cycles(30);
      check(packets[linked].released, $sformatf("offset %0d: link during the flush lost", k));
    end
    check(flush_flight_seen != 0, "no flush hold began with a link of its domain in L2");
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // Expiries around a link: the linking thread itself, and the tail it links behind
  task automatic test_link_expiry();
    int unsigned seq;
    int when;
    reset_dut(1'b0);

    // The linking thread, with another packet's stamp in L1 and with its own in L2. Neither
    // may touch the new entry.
    for (int k = 0; k < 2; k++) begin
      thread_t t;
      seq = offer_link(DOMAIN_W'(1400 + k));
      while (!(packets.exists(seq) && (packets[seq].link_cycle != 0))) run_cycles(1);
      t = packets[seq].thread;
      if (k == 0) push_expiry(t, seq + 1000, cycle + 1);
      else push_expiry(t, seq, cycle + 1);
      wait_running(seq);
      run_cycles(6);
      check(!packets[seq].expired && (thread_state[t] == M_RUN), $sformatf(
            "case %0d: expiry took the thread that was being linked", k));
      complete_at(seq, cycle + 2);
      wait_release(seq, 20, when);
      check(when > 0, $sformatf("case %0d: packet not released", k));
    end

    // The tail expires, and its drop leaves, while the link behind it is in L1 or L2
    begin
      int unsigned applied_l1 = 0;
      int unsigned applied_l2 = 0;
      int unsigned left_l1 = 0;
      int unsigned left_l2 = 0;
      for (int j = 0; j <= 5; j++) begin
        int unsigned tail;
        int unsigned linked;
        domain_t domain;
        int start;
        int l1_end;
        domain = DOMAIN_W'(1410 + j);
        dispatch(domain, tail);
        run_cycles(3);
        start = cycle;
        push_expiry(packets[tail].thread, tail, start + 1 + j);
        run_cycles(2);
        linked = offer_link(domain);
        wait_running(linked);
        run_cycles(8);
        l1_end = packets[linked].link_cycle + 1;
        check(packets[linked].link_cycle == start + 3, "link not taken at once");
        check(packets[tail].expired && packets[tail].released, $sformatf(
              "offset %0d: expired tail not released", j));
        if (packets[tail].exp_cycle + 1 == l1_end) applied_l1++;
        if (packets[tail].exp_cycle + 1 == l1_end + 1) applied_l2++;
        if (packets[tail].rel_cycle == l1_end) left_l1++;
        if (packets[tail].rel_cycle == l1_end + 1) left_l2++;
        complete_at(linked, cycle + 2);
        wait_release(linked, 20, when);
        check(when > 0, $sformatf("offset %0d: link behind an expired tail hung", j));
      end
      check((applied_l1 != 0) && (applied_l2 != 0), "expiry not applied in both link stages");
      check((left_l1 != 0) && (left_l2 != 0), "expired tail did not leave in both link stages");
    end
    drain(1'b1);
    check_quiet(1'b1);
  endtask

  // The tail skips its turn while the link behind it is in L1 or L2
  task automatic test_link_turn();
    reset_dut(1'b0);
    for (int k = -1; k <= 4; k++) begin
      int unsigned head;
      int unsigned linked;
      domain_t domain;
      int start;
      thread_item_t item;
      domain = DOMAIN_W'(1500 + k + 1);
      dispatch(domain, head);
      run_cycles(2);
      start = cycle;
      item.thread = packets[head].thread;
      item.due = start + 1 + k;
      if (k >= 0) pass_queue.push_back(item);
      linked = offer_link(domain);
      if (k < 0) begin
        item.due = start;
        pass_queue.push_back(item);
      end
      wait_running(linked);
      check(packets[linked].link_cycle == start + 1, "link not taken at once");
      run_cycles(8);
      check(packets[head].passed, $sformatf("offset %0d: skip not applied", k));
      check(thr_turn[packets[linked].thread], $sformatf(
            "offset %0d: turn did not reach the entry behind a skipped tail", k));
      complete_at(linked, cycle + 2);
      complete_at(head, cycle + 3);
      run_cycles(10);
    end
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // A completion and an expiry with the stamp that a thread's entry still holds, while a new
  // link of that thread is in L1, L2 or L3. Both are stale: the completion is unknown, the
  // expiry is ignored, and the new packet runs on.
  int unsigned stale_cmp_l2;
  int unsigned stale_expiry_l2;

  always @(posedge clk) begin
    if (rst_n && u_dut.link_event.valid) begin
      for (int port = 0; port < 2; port++) begin
        if (cmp_valid[port] && cmp_ready[port] && (cmp_data[port].thread == u_dut.link_event.thread)
            && (stamp_t'(cmp_data[port].seq) != u_dut.link_event.stamp)) begin
          stale_cmp_l2++;
        end
      end
      if (expire_valid && (expire_thread == u_dut.link_event.thread) &&
          (expire_stamp != u_dut.link_event.stamp)) begin
        stale_expiry_l2++;
      end
    end
  end

  task automatic test_link_stale();
    int unsigned first;
    int when;
    reset_dut(1'b0);
    stale_cmp_l2 = 0;
    stale_expiry_l2 = 0;

    // Sequence numbers from 1 on, so that no new stamp equals the reset value of an entry
    dispatch(DOMAIN_W'(1600), first);
    complete_at(first, cycle + 2);
    wait_release(first, 20, when);

    for (int k = 0; k < 6; k++) begin
      int unsigned seq;
      int unsigned stale;
      thread_t t;
      completion_t c;
      seq = offer_link(DOMAIN_W'(1601 + k));
      while (!(packets.exists(seq) && (packets[seq].link_cycle != 0))) run_cycles(1);
      t = packets[seq].thread;
      stale = int'(thr_stamp[t]);
      if (k % 2 == 0) begin
        c = simple_completion(seq);
        c.seq = stale;
        push_completion(c, cycle + 1 + k / 2);
      end else begin
        push_expiry(t, stale, cycle + 1 + k / 2);
      end
      wait_running(seq);
      run_cycles(6);
      check(!packets[seq].completed && !packets[seq].expired && (thread_state[t] == M_RUN),
            $sformatf("case %0d: a stale stamp took the new packet", k));
      complete_at(seq, cycle + 2);
      wait_release(seq, 20, when);
      check(when > 0, $sformatf("case %0d: packet not released", k));
    end
    check(stale_cmp_l2 != 0, "no stale completion met the link of its thread in L2");
    check(stale_expiry_l2 != 0, "no stale expiry met the link of its thread in L2");
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // ---------------------------------------------------------------------
  // Retry of a lost shared-path candidate. Each test fills the releasable mask with lone
  // finished heads of other domains, so that the shared path and the direct ports compete
  // for the slot, and counts the cycles in which the case under test was reached.
  // ---------------------------------------------------------------------

  localparam int unsigned FILL_HEADS = (NUM_THREADS - 16 < 64) ? NUM_THREADS - 16 : 64;
  localparam int unsigned HEAD_BOUND = 2 * NUM_THREADS + 8;

  int unsigned fill[FILL_HEADS];
  int unsigned seen_retry_pick;
  int unsigned seen_skid_loss;
  int unsigned seen_insert_refused;
  int unsigned seen_retry_expiry;
  int unsigned seen_retry_flush;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_rel.u_pick.pick_take && u_dut.u_rel.retry_valid_q) seen_retry_pick++;
      if (u_dut.u_rel.slow_lost && u_dut.u_rel.skid_busy) seen_skid_loss++;
      if (u_dut.u_rel.c_q.cand.valid && u_dut.u_rel.u_commit.slow_to_ins &&
          !u_dut.u_rel.insert_ready_i) begin
        seen_insert_refused++;
      end
      if (u_dut.u_rel.retry_valid_q && u_dut.u_rel.expire_i.valid) seen_retry_expiry++;
      if (u_dut.u_rel.retry_valid_q && u_dut.u_rel.u_pick.flush_take) seen_retry_flush++;
    end
  end

  function automatic void clear_seen();
    seen_retry_pick = 0;
    seen_skid_loss = 0;
    seen_insert_refused = 0;
    seen_retry_expiry = 0;
    seen_retry_flush = 0;
  endfunction

  // Lone heads, one domain each, all completing from cycle start on
  task automatic fill_heads(domain_t base, output int start);
    for (int i = 0; i < FILL_HEADS; i++) dispatch(base + DOMAIN_W'(i), fill[i]);
    start = cycle + 2;
    for (int i = 0; i < FILL_HEADS; i++) complete_at(fill[i], start);
  endtask

  // Every filler leaves within the bound, stretched by the cycles given
  function automatic void check_fill_bound(int extra, string what);
    for (int i = 0; i < FILL_HEADS; i++) begin
      packet_t p;
      p = packets[fill[i]];
      check(p.released && (p.rel_cycle - p.cmp_cycle <= int'(HEAD_BOUND) + extra), $sformatf(
            "%s: head %0d released %0d cycles after its completion", what, i,
            p.rel_cycle - p.cmp_cycle));
    end
  endfunction

  // Flush of a waiting retry's domain. A link into the head's domain finds its domain entry
  // corrupted and flushes the domain while the mask is full, at a different offset each round.
  task automatic test_retry_flush();
    int unsigned head;
    int unsigned late;
    reset_dut(1'b0);
    clear_seen();
    for (int offset = 0; offset < 8; offset++) begin
      int start;
      domain_t domain;
      domain = DOMAIN_W'(1300 + offset);
      dispatch(domain, head);
      packets[head].flush_ok = 1'b1;
      fill_heads(DOMAIN_W'(1400), start);
      complete_at(head, start);
      run_cycles(2 + offset);
      corrupt_domain(domain);
      err_expected[ERR_PARITY_DOMAIN]++;
      err_expected[ERR_FLUSH]++;
      late = offer_link(domain);
      run_cycles(HEAD_BOUND + 40);
      check(packets[head].released, $sformatf("offset %0d: head of the flushed domain", offset));
      wait_running(late);
      complete_at(late, cycle + 2);
      drain(1'b1);
      check_fill_bound(40, $sformatf("offset %0d", offset));
    end
    check(seen_retry_flush != 0, "no flush step came while a retry waited");
    check_quiet(1'b1);
  endtask

  // Skid full under a full mask, for two and for five cycles, with an expiry in the stretch
  task automatic test_retry_skid();
    int unsigned lone;
    reset_dut(1'b0);
    clear_seen();
    for (int round = 0; round < 2; round++) begin
      int low;
      int start;
      low = (round == 0) ? 2 : 5;
      dispatch(DOMAIN_W'(1000 + round), lone);
      fill_heads(DOMAIN_W'(1010 + round * FILL_HEADS), start);
      run_cycles(8);
      for (int stretch = 0; stretch < 8; stretch++) begin
        if (stretch == 3) push_expiry(packets[lone].thread, lone, cycle + 2);
        ready_low = 1'b1;
        run_cycles(low);
        ready_low = 1'b0;
        run_cycles(3);
      end
      drain(1'b1);
      check_fill_bound(8 * low + 1, $sformatf("skid low for %0d", low));
      check(packets[lone].expired, "expired head not dropped");
    end
    check(seen_skid_loss != 0, "no shared-path candidate met a full skid");
    check(seen_retry_pick != 0, "no retry was picked");
    check_quiet(1'b1);
  endtask

  // Re-tag heads whose commit finds the inserter busy. An older running packet in the target
  // domain sends every one of them to the inserter.
  task automatic test_retry_insert_busy();
    int unsigned target;
    int unsigned movers[8];
    int start;
    int when;
    reset_dut(1'b0);
    clear_seen();
    dispatch(DOMAIN_W'(1100), target);
    for (int i = 0; i < 8; i++) dispatch(DOMAIN_W'(1101 + i), movers[i]);
    fill_heads(DOMAIN_W'(1120), start);
    for (int i = 0; i < 8; i++) retag_at(movers[i], DOMAIN_W'(1100), start + 1 + i / 4);
    run_cycles(4 * HEAD_BOUND);
    check_fill_bound(8, "beside re-tags");
    for (int i = 0; i < 8; i++) begin
      check(!packets[movers[i]].released, $sformatf(
            "re-tag %0d released ahead of the running packet of its target", i));
    end
    start = cycle + 2;
    complete_at(target, start);
    for (int i = 0; i < 8; i++) begin
      wait_release(movers[i], HEAD_BOUND, when);
      check(when > 0, $sformatf("re-tag %0d not released behind its target's head", i));
    end
    drain(1'b0);
    check(seen_insert_refused != 0, "no re-tag head found the inserter busy");
    check_quiet(1'b1);
  endtask

  // Completion in the expiry cycle of a head with a finished successor, mask full
  task automatic test_expire_vs_completion_busy();
    int unsigned head;
    int unsigned next;
    for (int round = 0; round < 4; round++) begin
      int start;
      int expiry;
      int when;
      if (round == 0) reset_dut(1'b0);
      dispatch(DOMAIN_W'(1200 + round), head);
      dispatch(DOMAIN_W'(1200 + round), next);
      fill_heads(DOMAIN_W'(1210 + round * FILL_HEADS), start);
      complete_at(next, start);
      while ((cmp_queue[0].size() != 0) || (cmp_queue[1].size() != 0)) run_cycles(1);
      expiry = cycle + 2 + round;
      push_expiry(packets[head].thread, head, expiry);
      complete_at(head, expiry);
      wait_release(next, 3 * HEAD_BOUND, when);
      check(packets[head].completed && !packets[head].expired, $sformatf(
            "round %0d: the completion lost to the expiry", round));
      check((when > 0) && (when - expiry <= int'(HEAD_BOUND) + DIRECT_CYCLES + 2), $sformatf(
            "round %0d: successor released %0d cycles after the expiry input", round,
            when - expiry));
      drain(1'b0);
      check_fill_bound(2, $sformatf("round %0d", round));
    end
    check_quiet(1'b1);
  endtask

  // Expiries applied while a retry waits: of other heads with finished successors, one per
  // cycle from a different offset each round
  task automatic test_retry_expiry();
    int unsigned heads[8];
    int unsigned nexts[8];
    reset_dut(1'b0);
    clear_seen();
    for (int round = 0; round < 4; round++) begin
      int start;
      int expiry;
      for (int i = 0; i < 8; i++) begin
        dispatch(DOMAIN_W'(1500 + i), heads[i]);
        dispatch(DOMAIN_W'(1500 + i), nexts[i]);
      end
      for (int i = 0; i < 8; i++) complete_at(nexts[i], cycle + 2);
      fill_heads(DOMAIN_W'(1520), start);
      expiry = start + FILL_HEADS / 4 + round;
      for (int i = 0; i < 8; i++) push_expiry(packets[heads[i]].thread, heads[i], expiry + i);
      run_cycles(HEAD_BOUND + 40);
      for (int i = 0; i < 8; i++) begin
        packet_t p;
        p = packets[nexts[i]];
        check(p.released && (p.rel_cycle <= expiry + i + int'(EXPIRY_CYCLES)), $sformatf(
              "round %0d: successor %0d released %0d cycles after its head's expiry", round, i,
              p.rel_cycle - expiry - i));
      end
      drain(1'b1);
      check_fill_bound(8, $sformatf("round %0d", round));
    end
    check(seen_retry_expiry != 0, "no expiry was applied while a retry waited");
    check_quiet(1'b1);
  endtask

  // Insertions into the domain of a waiting retry, counted at the retry's pick, query and
  // commit stage, and insertions that land ahead of the retried head
  int unsigned seen_insert_at_pick;
  int unsigned seen_insert_at_query;
  int unsigned seen_insert_at_commit;
  int unsigned seen_insert_ahead;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_rel.insert_written_i.valid) begin
      bit      at_pick;
      bit      at_query;
      bit      at_commit;
      thread_t old_head;
      at_pick = u_dut.u_rel.retry_valid_q &&
          ((u_dut.u_rel.u_pick.written_mask & u_dut.u_rel.retry_onehot_q) != '0);
      at_query = u_dut.u_rel.a_q.valid && u_dut.u_rel.a_retry_q &&
          (u_dut.u_rel.a_q.domain == u_dut.u_rel.insert_written_i.domain);
      at_commit = u_dut.u_rel.c_q.cand.valid && u_dut.u_rel.c_q.retry &&
          (u_dut.u_rel.c_q.cand.domain == u_dut.u_rel.insert_written_i.domain);
      if (at_pick) seen_insert_at_pick++;
      if (at_query) seen_insert_at_query++;
      if (at_commit) seen_insert_at_commit++;
      old_head = u_dut.insert_event.old_head;
      if (u_dut.insert_event.valid && !u_dut.insert_event.has_pred &&
          u_dut.insert_event.has_old_head &&
          ((at_pick && u_dut.u_rel.retry_onehot_q[old_head]) ||
           (at_query && (u_dut.u_rel.a_q.thread == old_head)) ||
           (at_commit && (u_dut.u_rel.c_q.cand.thread == old_head)))) begin
        seen_insert_ahead++;
      end
    end
  end

  // Random mix. Younger packets of other domains re-tag into the domains of the filler heads,
  // which are older, so every one of them goes to the inserter while the heads compete for the
  // slot. A run of expiries keeps a waiting retry in its register for several cycles.
  task automatic retry_insert_mix(int round);
    int unsigned movers[FILL_HEADS / 2];
    int unsigned expiring[6];
    int start;
    for (int i = 0; i < FILL_HEADS; i++) dispatch(DOMAIN_W'(1810 + i), fill[i]);
    for (int i = 0; i < FILL_HEADS / 2; i++) dispatch(DOMAIN_W'(1900 + i), movers[i]);
    for (int i = 0; i < 6; i++) dispatch(DOMAIN_W'(1950 + i), expiring[i]);
    start = cycle + 2;
    for (int i = 0; i < FILL_HEADS; i++) complete_at(fill[i], start);
    for (int i = 0; i < FILL_HEADS / 2; i++) begin
      retag_at(movers[i], DOMAIN_W'(1810 + 2 * i + round % 2), start + round / 2 + i / 2);
    end
    for (int i = 0; i < 6; i++) begin
      push_expiry(packets[expiring[i]].thread, expiring[i], start + 4 + round / 2 + i);
    end
    drain(1'b1);
    for (int i = 0; i < FILL_HEADS / 2; i++) begin
      check(packets[movers[i]].released &&
            (packets[fill[2*i+round%2]].rel_cycle < packets[movers[i]].rel_cycle), $sformatf(
            "round %0d: re-tag %0d released ahead of the older head", round, i));
    end
    check_fill_bound(8, $sformatf("round %0d", round));
  endtask

  // Directed case. Head H of domain B finishes behind a running G, and a packet Y of another
  // domain, younger than H and behind a running packet, is done with a re-tag to B. The expiry
  // of a lone head W sits in the shared path's query stage when G commits, so that H is not
  // chained. H is picked from the mask alone, in the cycle after G's commit, and would commit
  // two cycles later. A younger X re-tags from its own domain into
  // B, finds H older in B and commits directly in that cycle, so that H loses. H waits for its
  // retry while X is inserted behind it two cycles later, at the retry's query (stage 0). A
  // lone head Z that commits directly a cycle before X moves the insertion to the retry's
  // commit (stage 1), and expiries of lone heads applied in the cycles after X's commit keep
  // the retry at its pick (stage 2).
  localparam int unsigned DIRECTED_ROUNDS = 12;
  localparam int unsigned DIRECTED_STAGES = 3;

  int unsigned directed_reached[DIRECTED_STAGES];

  function automatic string stage_name(int unsigned stage);
    case (stage)
      0: return "query";
      1: return "commit";
      default: return "pick";
    endcase
  endfunction

  function automatic int unsigned stage_count(int unsigned stage);
    case (stage)
      0: return seen_insert_at_query;
      1: return seen_insert_at_commit;
      default: return seen_insert_at_pick;
    endcase
  endfunction

  task automatic retry_insert_directed(int round);
    int unsigned g;
    int unsigned h;
    int unsigned x;
    int unsigned y;
    int unsigned y_head;
    int unsigned z;
    int unsigned w;
    int unsigned expiring[3];
    int unsigned older[$];
    int unsigned younger[$];
    int unsigned stage;
    int unsigned counts[DIRECTED_STAGES];
    int lose;
    domain_t base;
    stage = round % DIRECTED_STAGES;
    base = DOMAIN_W'(between(0, NUM_DOMAINS - 8));
    for (int k = 0; k < DIRECTED_STAGES; k++) counts[k] = stage_count(k);

    // B holds G, H and running packets older and younger than X
    dispatch(base, g);
    dispatch(base, h);
    repeat (between(0, 2)) begin
      int unsigned seq;
      dispatch(base, seq);
      older.push_back(seq);
    end
    dispatch(base + DOMAIN_W'(1), x);
    repeat (between(0, 2)) begin
      int unsigned seq;
      dispatch(base, seq);
      younger.push_back(seq);
    end
    dispatch(base + DOMAIN_W'(2), y_head);
    dispatch(base + DOMAIN_W'(2), y);
    dispatch(base + DOMAIN_W'(3), z);
    for (int i = 0; i < 3; i++) dispatch(base + DOMAIN_W'(4 + i), expiring[i]);
    dispatch(base + DOMAIN_W'(7), w);

    complete_at(h, cycle + 2);
    retag_at(y, base, cycle + 2 + between(0, 3));
    run_cycles(between(8, 16));

    // G's handshake, its C1 and commit, then H's pick, query and lost commit
    lose = cycle + 8 + 5;
    complete_at(g, lose - 5);
    push_expiry(packets[w].thread, w, lose - 5);
    if (stage == 1) begin
      complete_at(z, lose - 2);
      retag_at(x, base, lose - 1);
    end else begin
      retag_at(x, base, lose - 2);
    end
    if (stage == 2) begin
      for (int i = 0; i < 3; i++) push_expiry(packets[expiring[i]].thread, expiring[i], lose + i);
    end
    run_cycles(40);
    if (stage_count(stage) != counts[stage]) directed_reached[stage]++;
    check(stage_count(stage) != counts[stage], $sformatf(
          "directed round %0d: the insertion did not meet the retry at its %s", round,
          stage_name(stage)));

    if (stage != 1) complete_at(z, cycle + 2);
    if (stage != 2) foreach (expiring[i]) complete_at(expiring[i], cycle + 2 + i);
    foreach (older[i]) complete_at(older[i], cycle + 2 + between(0, 6));
    foreach (younger[i]) complete_at(younger[i], cycle + 2 + between(0, 6));
    complete_at(y_head, cycle + 2 + between(0, 6));
    drain(1'b1);
    check(packets[x].released && (packets[h].rel_cycle < packets[x].rel_cycle), $sformatf(
          "directed round %0d: re-tag released ahead of the older head", round));
    check(packets[h].released && (packets[h].rel_cycle - packets[g].rel_cycle <=
          int'(HEAD_BOUND) + 8), $sformatf(
          "directed round %0d: head released %0d cycles after its predecessor", round,
          packets[h].rel_cycle - packets[g].rel_cycle));
  endtask

  task automatic test_retry_insert();
    seen_insert_at_pick = 0;
    seen_insert_at_query = 0;
    seen_insert_at_commit = 0;
    seen_insert_ahead = 0;
    directed_reached = '{default: 0};
    reset_dut(1'b0);
    for (int round = 0; round < 16; round++) retry_insert_mix(round);
    for (int round = 0; round < DIRECTED_ROUNDS; round++) retry_insert_directed(round);
    $display("tb_trk: retry_insert: insertions at the retry pick %0d, query %0d, commit %0d",
             seen_insert_at_pick, seen_insert_at_query, seen_insert_at_commit);
    $display("tb_trk: retry_insert: %s %0d, commit %0d, pick %0d, of %0d each",
             "directed rounds reaching the query", directed_reached[0], directed_reached[1],
             directed_reached[2], DIRECTED_ROUNDS / DIRECTED_STAGES);
    $display("tb_trk: retry_insert: insertions ahead of the retried head %0d", seen_insert_ahead);
    check(seen_insert_at_pick + seen_insert_at_query + seen_insert_at_commit != 0,
          "no insertion met a retry");
    check_quiet(1'b1);
  endtask

  // A chain on one record port while lone heads of other domains on that port finish. The
  // threads of the other port are parked in running packets first, so that every new packet
  // gets a thread of port 0. Slots left empty while a finished head waits are counted against
  // the throughput target of 0.95 per cycle.
  localparam int unsigned COLLIDE_RUN = (NUM_THREADS / 2 - 8 < 40) ? NUM_THREADS / 2 - 8 : 40;
  localparam int unsigned COLLIDE_LONE = (NUM_THREADS / 2 - COLLIDE_RUN - 2 < 40) ?
      NUM_THREADS / 2 - COLLIDE_RUN - 2 : 40;

  int unsigned collide_busy;
  int unsigned collide_empty;
  int unsigned collide_reads;
  bit          collide_count = 1'b0;

  always @(posedge clk) begin
    if (collide_count && rel_ready) begin
      bit waiting;
      waiting = 1'b0;
      for (int d = 1600; d < 1600 + COLLIDE_LONE + 1; d++) begin
        domain_t domain;
        domain = DOMAIN_W'(d);
        if (domain_list[domain].size() != 0) begin
          int unsigned head;
          head = domain_list[domain][0];
          if (packets[head].completed && (cycle - packets[head].cmp_cycle > DIRECT_CYCLES)) begin
            waiting = 1'b1;
          end
        end
      end
      if (waiting) begin
        collide_busy++;
        if (rel_valid == 2'b00) collide_empty++;
      end
      if (u_dut.u_rel.predicted_valid && u_dut.u_rel.chain_next_collide) collide_reads++;
    end
  end

  task automatic test_chain_collide();
    int unsigned parked[$];
    int unsigned freed[$];
    int unsigned run[COLLIDE_RUN];
    int unsigned lone[COLLIDE_LONE];
    int unsigned seq;
    int start;
    int when;
    reset_dut(1'b0);

    // Park port 1, release what landed on port 0
    for (int i = 0; i < 16 * NUM_THREADS; i++) begin
      dispatch(DOMAIN_W'(1700 + parked.size()), seq);
      if (packets[seq].thread[THREAD_W-1]) begin
        parked.push_back(seq);
      end else begin
        freed.push_back(seq);
        complete_at(seq, cycle + 2);
      end
      if (parked.size() == NUM_THREADS / 2) break;
    end
    foreach (freed[i]) wait_release(freed[i], HEAD_BOUND, when);
    run_cycles(8);
    check(parked.size() == NUM_THREADS / 2, "port 1 not parked");
    foreach (parked[i]) check(!packets[parked[i]].released, "parked packet released");

    collide_busy  = 0;
    collide_empty = 0;
    collide_reads = 0;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < COLLIDE_RUN; i++) dispatch(DOMAIN_W'(1600), run[i]);
      for (int i = 0; i < COLLIDE_LONE; i++) dispatch(DOMAIN_W'(1601 + i), lone[i]);
      foreach (run[i]) check(!packets[run[i]].thread[THREAD_W-1], "chain packet on port 1");
      foreach (lone[i]) check(!packets[lone[i]].thread[THREAD_W-1], "lone head on port 1");
      for (int i = 1; i < COLLIDE_RUN; i++) complete_at(run[i], cycle + 2 + i);
      run_cycles(COLLIDE_RUN + 10);

      start = cycle + 2;
      complete_at(run[0], start);
      for (int i = 0; i < COLLIDE_LONE; i++) complete_at(lone[i], start + 2 + i + round);
      run_cycles(2);
      collide_count = 1'b1;
      wait_release(run[COLLIDE_RUN-1], 4 * HEAD_BOUND, when);
      check(when > 0, "chain not released");
      foreach (lone[i]) begin
        wait_release(lone[i], 4 * HEAD_BOUND, when);
        check(when > 0, "lone head not released");
      end
      collide_count = 1'b0;
      run_cycles(8);
    end
    $display("tb_trk: chain_collide: %0d empty slots in %0d cycles with a head waiting, %0d %s",
             collide_empty, collide_busy, collide_reads, "chain reads given up");
    check(collide_busy != 0, "no cycle with a finished head waiting");
    check(collide_reads != 0, "no chain read met a shared-path read");
    check(collide_empty * 100 <= collide_busy * 5, $sformatf(
          "%0d empty slots in %0d cycles with a finished head waiting", collide_empty,
          collide_busy));

    foreach (parked[i]) complete_at(parked[i], cycle + 2 + i / 2);
    drain(1'b0);
    check_quiet(1'b1);
  endtask

  // A finished successor that re-tags and would be released at once is the second packet
  // released by its head's completion, so it leaves one cycle after the head. So does a plain
  // successor while only a younger re-tag into its domain is pending. A successor whose target
  // holds an older packet must wait for the inserter.
  task automatic test_chain_retag();
    int unsigned head;
    int unsigned next;
    int unsigned blocker;
    int unsigned younger;
    int unsigned older;
    int start;
    int when;
    reset_dut(1'b0);
    for (int variant = 0; variant < 5; variant++) begin
      domain_t domain;
      domain_t target;
      domain = DOMAIN_W'(60 + 4 * variant);
      target = (variant == 1) ? domain : DOMAIN_W'(61 + 4 * variant);
      if (variant == 4) dispatch(target, older);
      dispatch(domain, head);
      dispatch(domain, next);
      if (variant == 3) begin
        dispatch(DOMAIN_W'(62 + 4 * variant), blocker);
        dispatch(DOMAIN_W'(62 + 4 * variant), younger);
      end
      run_cycles(3);
      start = cycle + 10;
      case (variant)
        // Re-tag into an empty domain, into its own domain, completing with the head
        0, 1: retag_at(next, target, cycle + 2);
        2: ;
        // Plain successor, younger re-tag into its domain pending behind a running head
        3: begin
          complete_at(next, cycle + 2);
          retag_at(younger, domain, cycle + 4);
        end
        // Re-tag into a domain with an older packet in flight
        default: retag_at(next, target, cycle + 2);
      endcase
      complete_at(head, start);
      if (variant == 2) retag_at(next, target, start);
      wait_release(head, 20, when);
      start = packets[head].cmp_cycle;
      check(when == start + DIRECT_CYCLES, $sformatf(
            "variant %0d: head released %0d cycles after its completion", variant, when - start));
      if (variant < 4) begin
        int due;
        wait_release(next, 20, when);
        due = start + DIRECT_CYCLES + 1;
        if (packets[next].cmp_cycle + DIRECT_CYCLES > due) begin
          due = packets[next].cmp_cycle + DIRECT_CYCLES;
        end
        check(when == due, $sformatf(
              "variant %0d: successor released %0d cycles after its head's completion", variant,
              when - start));
      end else begin
        run_cycles(20);
        check(!packets[next].released, "re-tag released ahead of an older packet of its target");
        complete_at(older, cycle + 2);
      end
      if (variant == 3) complete_at(blocker, cycle + 2);
      drain(1'b0);
    end
    check_quiet(1'b1);
  endtask

  // An expired head and its finished successor S, a younger packet X that re-tags into their
  // domain, and a load of finished heads in the mask. S must leave within the expiry budget,
  // because X is younger. X waits behind a running head of its own domain, so that it stays
  // pending and the inserter never holds the domain.
  localparam int unsigned YOUNGER_LOAD = (NUM_THREADS - 8 < 64) ? NUM_THREADS - 8 : 64;

  task automatic test_expiry_younger_retag();
    int unsigned expired;
    int unsigned next;
    int unsigned blocker;
    int unsigned younger;
    int unsigned load[YOUNGER_LOAD];
    int expiry;
    int when;
    int worst;
    reset_dut(1'b0);
    worst = 0;
    for (int round = 0; round < 16; round++) begin
      int offset;
      offset = (round % 8) - 6;
      dispatch(DOMAIN_W'(130), expired);
      dispatch(DOMAIN_W'(130), next);
      dispatch(DOMAIN_W'(131), blocker);
      dispatch(DOMAIN_W'(131), younger);
      for (int i = 0; i < YOUNGER_LOAD; i++) dispatch(DOMAIN_W'(140 + i), load[i]);
      complete_at(next, cycle + 2);
      run_cycles(8);
      expiry = cycle + 10;
      push_expiry(packets[expired].thread, expired, expiry);
      retag_at(younger, DOMAIN_W'(130), expiry + offset);
      for (int i = 0; i < YOUNGER_LOAD; i++) complete_at(load[i], expiry - 3 + i / 2);
      wait_release(next, 4 * HEAD_BOUND, when);
      check((when > 0) && (when <= expiry + EXPIRY_CYCLES), $sformatf(
            "re-tag at offset %0d: successor %0d cycles after the expiry", offset, when - expiry));
      if (when - expiry > worst) worst = when - expiry;
      complete_at(blocker, cycle + 2);
      drain(1'b1);
    end
    $display("tb_trk: expiry_younger_retag: successor at most %0d cycles after the expiry",
             worst);
    check_quiet(1'b1);
  endtask

  // ---------------------------------------------------------------------
  // A re-tag head whose target has an older pending re-tag. G and X are in domain H, P and Z
  // in domain D. G runs, X re-tags to T and waits behind G, then P re-tags to T and Z
  // completes. Z must leave within the bound, since its only older packet of D moved, while
  // P waits in T for X. The other rounds take P through the mask, re-tag P to its own
  // domain, send two such heads at once, and give T a younger running packet that must keep
  // its turn.
  // ---------------------------------------------------------------------

  task automatic retag_pending_round(int round);
    domain_t hold;
    domain_t old;
    domain_t target;
    domain_t second;
    int unsigned g;
    int unsigned x;
    int unsigned p[2];
    int unsigned z[2];
    int unsigned q;
    int unsigned heads;
    int start;
    int when;
    hold   = DOMAIN_W'(1300 + 8 * round);
    old    = DOMAIN_W'(1301 + 8 * round);
    second = DOMAIN_W'(1302 + 8 * round);
    target = (round == 2) ? old : DOMAIN_W'(1303 + 8 * round);
    heads  = (round == 3) ? 2 : 1;

    dispatch(hold, g);
    dispatch(hold, x);
    dispatch(old, p[0]);
    dispatch(old, z[0]);
    if (heads == 2) begin
      dispatch(second, p[1]);
      dispatch(second, z[1]);
    end
    if (round == 4) dispatch(target, q);
    if (round == 1) fill_heads(DOMAIN_W'(1400), start);
    run_cycles(2);

    retag_at(x, target, cycle + 2);
    run_cycles(12);
    start = cycle + 2;
    for (int i = 0; i < heads; i++) retag_at(p[i], target, start);
    for (int i = 0; i < heads; i++) complete_at(z[i], start + 3);

    if (round == 2) begin
      // Z waits for X, which re-tags into Z's own domain and completed first
      run_cycles(4 * HEAD_BOUND);
      check(!packets[p[0]].released && !packets[z[0]].released, $sformatf(
            "round %0d: packet of D released ahead of the pending re-tag into D", round));
    end else begin
      for (int i = 0; i < heads; i++) begin
        wait_release(z[i], 2 * HEAD_BOUND, when);
        check((when > 0) && (when - packets[z[i]].cmp_cycle <= int'(HEAD_BOUND)), $sformatf(
              "round %0d: packet behind a re-tag head released %0d cycles after its %s", round,
              (when > 0) ? when - packets[z[i]].cmp_cycle : -1, "completion"));
        check(!packets[p[i]].released, $sformatf(
              "round %0d: re-tag head released ahead of an older pending re-tag", round));
      end
    end
    check(!packets[g].released && !packets[x].released, $sformatf(
          "round %0d: packet of H released while its head runs", round));
    if (round == 4) begin
      check(thr_turn[packets[q].thread], $sformatf(
            "round %0d: running packet of T lost its turn", round));
    end

    complete_at(g, cycle + 2);
    if (round == 4) complete_at(q, cycle + 3);
    drain(1'b0);
    for (int i = 0; i < heads; i++) begin
      check(packets[g].rel_cycle < packets[x].rel_cycle &&
            packets[x].rel_cycle < packets[p[i]].rel_cycle, $sformatf(
            "round %0d: records not in the order G, X, P", round));
    end
    if (round == 2) begin
      check(packets[p[0]].rel_cycle < packets[z[0]].rel_cycle, $sformatf(
            "round %0d: records of D out of order", round));
    end
  endtask

  task automatic test_retag_pending_target();
    reset_dut(1'b0);
    for (int round = 0; round < 5; round++) retag_pending_round(round);
    check_quiet(1'b1);
  endtask

  // ---------------------------------------------------------------------
  // Expiry of a head E with a finished successor S while a younger packet X of another
  // domain re-tags into E's domain, and the mask is full. In expiry_insert_hold the other
  // heads complete well before, so that X goes straight to the inserter and its hold meets
  // the expiry. In expiry_retag_load they complete two per cycle from X's completion on, as
  // in the specification's case, so that X may still be pending when the pair is formed.
  // S must leave with E either way.
  // ---------------------------------------------------------------------

  localparam int unsigned HOLD_OTHERS = (NUM_THREADS - 8 < 64) ? NUM_THREADS - 8 : 64;

  int unsigned seen_expiry_lost;
  int unsigned seen_expiry_dropped;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_rel.c_q.cand.valid && u_dut.u_rel.c_q.cand.expiry && !u_dut.u_rel.c_q.blocked &&
          (u_dut.u_rel.source != adc_trk_pkg::SRC_SLOW)) begin
        seen_expiry_lost++;
      end
      if (u_dut.u_rel.a_q.valid && u_dut.u_rel.a_q.expiry && u_dut.u_rel.a_leave) begin
        seen_expiry_dropped++;
      end
      if (u_dut.u_rel.u_pick.expiry_take && !u_dut.u_rel.a_d.valid) seen_expiry_dropped++;
    end
  end

  task automatic expiry_retag_rounds(bit backlog);
    int unsigned others[HOLD_OTHERS];
    seen_expiry_lost = 0;
    seen_expiry_dropped = 0;
    reset_dut(1'b0);
    for (int round = 0; round < 8; round++) begin
      domain_t domain;
      int unsigned e;
      int unsigned s;
      int unsigned x;
      int expiry;
      int lead;
      int when;
      domain = DOMAIN_W'(130 + 2 * round);
      lead = backlog ? 1 + round % 4 : 1 + round % 6;
      dispatch(domain, e);
      dispatch(domain, s);
      dispatch(domain + DOMAIN_W'(1), x);
      for (int i = 0; i < HOLD_OTHERS; i++) dispatch(DOMAIN_W'(1500 + i), others[i]);
      complete_at(s, cycle + 2);
      run_cycles(8);

      if (backlog) begin
        for (int i = 0; i < HOLD_OTHERS; i++) complete_at(others[i], cycle + 2);
        while ((cmp_queue[0].size() != 0) || (cmp_queue[1].size() != 0)) run_cycles(1);
        expiry = cycle + 8;
        retag_at(x, domain, expiry - lead);
      end else begin
        expiry = cycle + 8;
        retag_at(x, domain, expiry - lead);
        for (int i = 0; i < HOLD_OTHERS; i++) complete_at(others[i], expiry - lead + i / 2);
      end
      push_expiry(packets[e].thread, e, expiry);
      wait_release(s, 4 * HEAD_BOUND, when);
      check((when > 0) && (when - expiry <= int'(EXPIRY_CYCLES)), $sformatf(
            "round %0d: successor of the expiry released %0d cycles after it, re-tag %0d %s",
            round, (when > 0) ? when - expiry : -1, lead, "cycles before"));
      drain(1'b1);
    end
    $display("tb_trk: %s: expiries refused at commit %0d, dropped before %0d",
             test_name[current], seen_expiry_lost, seen_expiry_dropped);
    if (backlog) check(seen_expiry_lost + seen_expiry_dropped != 0, "no expiry met the insertion");
    check_quiet(1'b1);
  endtask

  task automatic test_expiry_insert_hold();
    expiry_retag_rounds(1'b1);
  endtask

  task automatic test_expiry_retag_load();
    expiry_retag_rounds(1'b0);
  endtask

  // ---------------------------------------------------------------------
  // Expiries that meet insertions into their own domain. The losses are counted from the
  // release engine's stages: an applied expiry whose domain is written in its pick cycle, an
  // expiry dropped in the query stage, and one that misses its slot at commit.
  // ---------------------------------------------------------------------

  int unsigned seen_loss_pick;
  int unsigned seen_loss_query;
  int unsigned seen_loss_commit;
  bit          lost_thread     [NUM_THREADS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_rel.expire_i.valid && u_dut.u_rel.insert_written_i.valid &&
          (u_dut.u_rel.insert_written_i.domain ==
           u_dut.u_rel.table_i[u_dut.u_rel.expire_i.thread].domain)) begin
        seen_loss_pick++;
        lost_thread[u_dut.u_rel.expire_i.thread] = 1'b1;
      end
      if (u_dut.u_rel.a_q.valid && u_dut.u_rel.a_q.expiry && u_dut.u_rel.a_leave) begin
        seen_loss_query++;
        lost_thread[u_dut.u_rel.a_q.thread] = 1'b1;
      end
      if (u_dut.u_rel.c_q.cand.valid && u_dut.u_rel.c_q.cand.expiry && !u_dut.u_rel.c_q.blocked &&
          (u_dut.u_rel.source != adc_trk_pkg::SRC_SLOW)) begin
        seen_loss_commit++;
        lost_thread[u_dut.u_rel.c_q.cand.thread] = 1'b1;
      end
    end
  end

  function automatic void clear_losses();
    seen_loss_pick   = 0;
    seen_loss_query  = 0;
    seen_loss_commit = 0;
    lost_thread      = '{default: 1'b0};
  endfunction

  // Released within the limit after a cycle, and the cycle of the release
  function automatic int released_after(int unsigned seq, int from);
    return packets[seq].released ? packets[seq].rel_cycle - from : -1;
  endfunction

  // E runs at the head of D, X is the head of D + 1 and S is E's finished successor, in the
  // stamp order E, X, S. X completes with a re-tag into D a few cycles around E's expiry, so
  // that its insertion lands between E and S while the expiry is in the pick, in the query
  // stage or at commit. E must then leave with X, and S after X.
  task automatic test_expiry_keep_between();
    clear_losses();
    reset_dut(1'b0);
    for (int round = 0; round < 12; round++) begin
      domain_t domain;
      int unsigned e;
      int unsigned x;
      int unsigned s;
      int expiry;
      int lead;
      int when;
      domain = DOMAIN_W'(600 + 2 * round);
      lead = round % 6;
      dispatch(domain, e);
      dispatch(domain + DOMAIN_W'(1), x);
      dispatch(domain, s);
      complete_at(s, cycle + 2);
      run_cycles(8);
      expiry = cycle + 8;
      retag_at(x, domain, expiry - lead);
      push_expiry(packets[e].thread, e, expiry);
      wait_release(s, 4 * HEAD_BOUND, when);
      check(packets[x].released, $sformatf(
            "round %0d: re-tag %0d cycles before the expiry not released ahead of the successor",
            round, lead));
      check(!packets[x].released || !packets[s].released ||
            (packets[x].rel_cycle <= packets[s].rel_cycle), $sformatf(
            "round %0d: successor released ahead of the older re-tag inserted in front of it",
            round));
      check(packets[e].released && packets[x].released &&
            (packets[e].rel_cycle <= packets[x].rel_cycle), $sformatf(
            "round %0d: expired head not released ahead of the inserted packet", round));
      drain(1'b1);
    end
    $display("tb_trk: %s: expiries lost in the pick %0d, in the query stage %0d, at commit %0d",
             test_name[current], seen_loss_pick, seen_loss_query, seen_loss_commit);
    check(seen_loss_pick != 0, "no expiry lost in its pick");
    check(seen_loss_query != 0, "no expiry lost in the query stage");
    check(seen_loss_commit != 0, "no expiry lost at commit");
    check_quiet(1'b1);
  endtask

  // E and its finished successor S in D, and six younger heads of their own domains that
  // complete with a re-tag into D one every three cycles around the expiry, so that the
  // inserter holds D in most cycles. S must leave within the expiry bound.
  localparam int unsigned STREAM_RETAGS = 6;

  task automatic test_expiry_insert_stream();
    clear_losses();
    reset_dut(1'b0);
    for (int round = 0; round < 6; round++) begin
      domain_t domain;
      int unsigned e;
      int unsigned s;
      int unsigned x[STREAM_RETAGS];
      int expiry;
      int first;
      int when;
      domain = DOMAIN_W'(700 + 8 * round);
      dispatch(domain, e);
      dispatch(domain, s);
      for (int i = 0; i < STREAM_RETAGS; i++) dispatch(domain + DOMAIN_W'(1 + i), x[i]);
      complete_at(s, cycle + 2);
      run_cycles(8);
      expiry = cycle + 10;
      first = expiry - 5 + round;
      for (int i = 0; i < STREAM_RETAGS; i++) retag_at(x[i], domain, first + 3 * i);
      push_expiry(packets[e].thread, e, expiry);
      wait_release(s, 4 * HEAD_BOUND, when);
      check((when > 0) && (when - expiry <= int'(EXPIRY_CYCLES)), $sformatf(
            "round %0d: successor released %0d cycles after the expiry, re-tags from %0d %s",
            round, released_after(s, expiry), first - expiry, "cycles after it"));
      drain(1'b1);
    end
    $display("tb_trk: %s: expiries lost in the pick %0d, in the query stage %0d, at commit %0d",
             test_name[current], seen_loss_pick, seen_loss_query, seen_loss_commit);
    check(seen_loss_pick + seen_loss_query + seen_loss_commit != 0, "no expiry met an insertion");
    check_quiet(1'b1);
  endtask

  // A run of back-to-back expiries, as one write of a lower limit makes them due together.
  // Every head has a finished successor. The first head's domain is written by an insertion
  // in its pick cycle, and an insertion into a later head's domain meets that expiry at a
  // different stage in each round. Every successor must leave within the expiry bound of its
  // own expiry.
  localparam int unsigned KEEP_RUN = (NUM_THREADS / 2 - 1 < 15) ? NUM_THREADS / 2 - 1 : 15;
  localparam int unsigned KEEP_RUN_LATER = 4;

  task automatic test_expiry_keep_run();
    int unsigned first_lost;
    int unsigned later_lost;
    first_lost = 0;
    later_lost = 0;
    clear_losses();
    reset_dut(1'b0);
    for (int round = 0; round < 6; round++) begin
      int unsigned heads[KEEP_RUN];
      int unsigned nexts[KEEP_RUN];
      int unsigned x;
      int unsigned y;
      domain_t base;
      int expiry;
      int when;
      base = DOMAIN_W'(800 + 32 * round);
      for (int i = 0; i < KEEP_RUN; i++) begin
        dispatch(base + DOMAIN_W'(i), heads[i]);
        dispatch(base + DOMAIN_W'(i), nexts[i]);
      end
      dispatch(base + DOMAIN_W'(KEEP_RUN), x);
      dispatch(base + DOMAIN_W'(KEEP_RUN + 1), y);
      for (int i = 0; i < KEEP_RUN; i++) complete_at(nexts[i], cycle + 2 + i / 2);
      run_cycles(12);
      expiry = cycle + 10;
      lost_thread = '{default: 1'b0};
      retag_at(x, base, expiry - 3 + round % 2);
      retag_at(y, base + DOMAIN_W'(KEEP_RUN_LATER), expiry + KEEP_RUN_LATER - 3 + round);
      for (int i = 0; i < KEEP_RUN; i++) push_expiry(packets[heads[i]].thread, heads[i], expiry + i);
      for (int i = 0; i < KEEP_RUN; i++) begin
        wait_release(nexts[i], 4 * HEAD_BOUND, when);
        check((when > 0) && (when - expiry - i <= int'(EXPIRY_CYCLES)), $sformatf(
              "round %0d: successor %0d of the run released %0d cycles after its expiry", round,
              i, released_after(nexts[i], expiry + i)));
      end
      if (lost_thread[packets[heads[0]].thread]) first_lost++;
      if (lost_thread[packets[heads[KEEP_RUN_LATER]].thread]) later_lost++;
      drain(1'b1);
    end
    $display("tb_trk: %s: expiries lost in the pick %0d, in the query stage %0d, at commit %0d",
             test_name[current], seen_loss_pick, seen_loss_query, seen_loss_commit);
    $display("tb_trk: %s: first expiry lost in %0d rounds, later expiry in %0d rounds",
             test_name[current], first_lost, later_lost);
    check(first_lost != 0, "the first expiry of the run never met the insertion");
    check(later_lost != 0, "the later expiry of the run never met the insertion");
    check_quiet(1'b1);
  endtask


  // ---------------------------------------------------------------------
  // Keep overflow. A run of back-to-back expiries meets a full skid, so every expiry misses
  // its slot at commit and comes back through the keep three cycles later. From the fifth
  // expiry of the run on, one entry moves up, one loss comes back from commit and a new expiry
  // is applied in the same cycle, and that expiry finds both entries full and goes to the mask.
  // Once the skid drains, every head must leave ahead of its finished successor within the
  // release bound of a finished head, which grows by a cycle for every cycle with a kept
  // expiry (two for each expiry of the run are allowed).
  // ---------------------------------------------------------------------

  localparam int unsigned OVERFLOW_RUN = (NUM_THREADS / 2 - 2 < 12) ? NUM_THREADS / 2 - 2 : 12;

  int unsigned seen_keep_overflow;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_rel.u_pick.keep_overflow) seen_keep_overflow++;
  end

  task automatic test_expiry_keep_overflow();
    seen_keep_overflow = 0;
    reset_dut(1'b0);
    for (int round = 0; round < 4; round++) begin
      int unsigned heads[OVERFLOW_RUN];
      int unsigned nexts[OVERFLOW_RUN];
      int unsigned blocker;
      domain_t base;
      int expiry;
      int open;
      int waited;
      int when;
      base = DOMAIN_W'(900 + 32 * round);
      for (int i = 0; i < OVERFLOW_RUN; i++) begin
        dispatch(base + DOMAIN_W'(i), heads[i]);
        dispatch(base + DOMAIN_W'(i), nexts[i]);
      end
      dispatch(base + DOMAIN_W'(OVERFLOW_RUN), blocker);
      for (int i = 0; i < OVERFLOW_RUN; i++) complete_at(nexts[i], cycle + 2 + i / 2);
      run_cycles(12);

      // The blocker's release fills the skid while the ready is low
      ready_low = 1'b1;
      complete_at(blocker, cycle + 2);
      waited = 0;
      while ((rel_valid == 2'b00) && (waited < 40)) begin
        run_cycles(1);
        waited++;
      end
      check(rel_valid != 2'b00, $sformatf("round %0d: blocker never presented", round));

      expiry = cycle + 3 + round;
      for (int i = 0; i < OVERFLOW_RUN; i++) begin
        push_expiry(packets[heads[i]].thread, heads[i], expiry + i);
      end
      run_cycles(OVERFLOW_RUN + 6 + 4 * round);
      ready_low = 1'b0;
      open = cycle;

      for (int i = 0; i < OVERFLOW_RUN; i++) begin
        wait_release(nexts[i], 4 * HEAD_BOUND, when);
        check((when > 0) && (when - open <= int'(HEAD_BOUND) + 2 * int'(OVERFLOW_RUN)),
              $sformatf("round %0d: successor %0d released %0d cycles after the skid opened",
                        round, i, (when > 0) ? when - open : -1));
        check(packets[heads[i]].expired && packets[heads[i]].released &&
              (packets[heads[i]].rel_cycle <= packets[nexts[i]].rel_cycle), $sformatf(
              "round %0d: expired head %0d not released ahead of its successor", round, i));
      end
      drain(1'b1);
    end
    $display("tb_trk: %s: cycles with an expiry lost to a full keep %0d", test_name[current],
             seen_keep_overflow);
    check(seen_keep_overflow != 0, "no expiry found both keep entries full");
    check_quiet(1'b1);
  endtask


  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    int unsigned passed;
    int unsigned failed;
    int unsigned seed;
    string       only;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", only)) only = "all";
    verbose   = $test$plusargs("VERBOSE");
    rng_state = 32'h1d2c_3b4a ^ seed;
    if (rng_state == 0) rng_state = 1;
    $display("tb_trk: build %s, seed %0d", EGRESS ? "egress" : "ingress", seed);
    clear_model();
    cmp_valid[0] = 1'b0;
    cmp_valid[1] = 1'b0;
    cmp_data[0] = '0;
    cmp_data[1] = '0;
    quiet_outputs_checked = 1'b0;

    for (int k = 0; k < T_COUNT; k++) begin
      test_e test;
      test = test_e'(k);
      if ((only != "all") && (only != "unit") && (only != test_name[k])) continue;
      current = test;
      test_run[k] = 1'b1;
      test_start = cycle;
      case (test)
        T_INIT: test_init();
        T_ONE_DOMAIN: test_one_domain();
        T_RANDOM: test_random();
        T_LATENCY: test_latency();
        T_LINK_RACE: test_link_race();
        T_EXPIRE_VS_COMPLETION: test_expire_vs_completion();
        T_EXPIRY_LATENCY: test_expiry_latency();
        T_QUARANTINE: test_quarantine();
        T_BAD_COMPLETIONS: test_bad_completions();
        T_RETAG: test_retag();
        T_CHAIN_LIMIT: test_chain_limit();
        T_PARITY_HEAD: test_parity_head();
        T_PARITY_DOMAIN: test_parity_domain();
        T_PARITY_CONTEXT: test_parity_context();
        T_TURN: test_turn();
        T_LINK_HEAD_GONE: test_link_head_gone();
        T_LINK_BACK_TO_BACK: test_link_back_to_back();
        T_LINK_RETAG: test_link_retag();
        T_LINK_FLUSH: test_link_flush();
        T_LINK_EXPIRY: test_link_expiry();
        T_LINK_TURN: test_link_turn();
        T_LINK_STALE: test_link_stale();
        T_RETRY_FLUSH: test_retry_flush();
        T_RETRY_SKID: test_retry_skid();
        T_RETRY_INSERT_BUSY: test_retry_insert_busy();
        T_EXPIRE_VS_COMPLETION_BUSY: test_expire_vs_completion_busy();
        T_RETRY_EXPIRY: test_retry_expiry();
        T_CHAIN_COLLIDE: test_chain_collide();
        T_RETRY_INSERT: test_retry_insert();
        T_RETAG_PENDING_TARGET: test_retag_pending_target();
        T_EXPIRY_INSERT_HOLD: test_expiry_insert_hold();
        T_EXPIRY_RETAG_LOAD: test_expiry_retag_load();
        T_EXPIRY_KEEP_BETWEEN: test_expiry_keep_between();
        T_EXPIRY_INSERT_STREAM: test_expiry_insert_stream();
        T_EXPIRY_KEEP_RUN: test_expiry_keep_run();
        T_CHAIN_RETAG: test_chain_retag();
        T_EXPIRY_YOUNGER_RETAG: test_expiry_younger_retag();
        T_EXPIRY_KEEP_OVERFLOW: test_expiry_keep_overflow();
        default: test_reset();
      endcase
      $display("tb_trk: %s done, %0d checks, %0d errors, %0d packets, %0d cycles", test_name[k],
               test_checks[k], test_errors[k], released_total, cycle - test_start);
    end

    passed = 0;
    failed = 0;
    for (int k = 0; k < T_COUNT; k++) begin
      if (!test_run[k]) continue;
      if ((test_errors[k] != 0) || (test_checks[k] == 0)) begin
        failed++;
        $display("tb_trk: FAIL %s (%0d of %0d checks)", test_name[k], test_errors[k],
                 test_checks[k]);
      end else begin
        passed++;
      end
    end
    $display("tb_trk: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_trk: failed");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
