// Formal harness of the order tracker
module fv_trk
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 8,
    parameter int unsigned EXPIRY_BOUND   = 16
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        link_valid_i,
    input link_req_t   link_i,
    input logic        cmp0_valid_i,
    input completion_t cmp0_data_i,
    input logic        cmp1_valid_i,
    input completion_t cmp1_data_i,
    input logic        expire_valid_i,
    input thread_t     expire_thread_i,
    input stamp_t      expire_stamp_i,
    input logic        rel_ready_i,
    input logic        pass_valid_i,
    input thread_t     pass_thread_i,
    input logic        qrel_valid_i,
    input thread_t     qrel_thread_i
);

  localparam int unsigned WAIT_W = $clog2(PROGRESS_BOUND + 2);
  localparam int unsigned AGE_W = $clog2(EXPIRY_BOUND + 2);

  logic                     init_done;
  logic                     link_ready;
  logic                     linked_valid;
  thread_t                  linked_thread;
  logic        [EPOCHS-1:0] epoch_live;
  logic                     cmp0_ready;
  logic                     cmp1_ready;
  logic        [       1:0] rel_valid;
  release_t                 rel                 [          2];
  thread_mask_t             free_set;
  thread_mask_t             thr_running;
  thread_mask_t             thr_turn;
  thread_mask_t             thr_passed;
  stamp_t                   thr_stamp           [NUM_THREADS];
  thread_end_t              thread_end          [  END_SLOTS];
  err_event_t               trk_err             [          4];
  logic        [THREAD_W:0] inflight_count;
  logic        [THREAD_W:0] quar_count;
  thread_mask_t             quar_mask;
  logic                     retag_count;

  adc_trk u_trk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done),
      .link_valid_i    (link_valid_i),
      .link_ready_o    (link_ready),
      .link_i          (link_i),
      .linked_valid_o  (linked_valid),
      .linked_thread_o (linked_thread),
      .epoch_live_o    (epoch_live),
      .cmp0_valid_i    (cmp0_valid_i),
      .cmp0_ready_o    (cmp0_ready),
      .cmp0_data_i     (cmp0_data_i),
      .cmp1_valid_i    (cmp1_valid_i),
      .cmp1_ready_o    (cmp1_ready),
      .cmp1_data_i     (cmp1_data_i),
      .expire_valid_i  (expire_valid_i),
      .expire_thread_i (expire_thread_i),
      .expire_stamp_i  (expire_stamp_i),
      .rel_valid_o     (rel_valid),
      .rel_ready_i     (rel_ready_i),
      .rel_o           (rel),
      .free_set_o      (free_set),
      .thr_running_o   (thr_running),
      .thr_turn_o      (thr_turn),
      .thr_passed_o    (thr_passed),
      .thr_stamp_o     (thr_stamp),
      .pass_valid_i    (pass_valid_i),
      .pass_thread_i   (pass_thread_i),
      .thread_end_o    (thread_end),
      .qrel_valid_i    (qrel_valid_i),
      .qrel_thread_i   (qrel_thread_i),
      .err_o           (trk_err),
      .inflight_count_o(inflight_count),
      .quar_count_o    (quar_count),
      .quar_mask_o     (quar_mask),
      .retag_count_o   (retag_count)
  );

  // Thread table, the one internal state the properties read
  entry_t table_view[NUM_THREADS];

  assign table_view = u_trk.table_q;

  // Reset in the first cycle only
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Dispatcher: stamps count up by one per link, and a waiting request is held. They start
  // four below the wrap so that every trace of useful length crosses it. A free start value
  // made the solver reason about 18-bit differences and stalled it at the first commit.
  localparam stamp_t FIRST_STAMP = stamp_t'(-4);

  stamp_t    next_stamp_q;
  logic      link_wait_q;
  link_req_t link_held_q;
  logic      link_take;

  assign link_take = link_valid_i && link_ready;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      next_stamp_q <= FIRST_STAMP;
      link_wait_q  <= 1'b0;
      link_held_q  <= '0;
    end else begin
      if (link_take) begin
        next_stamp_q <= next_stamp_q + 1'b1;
      end
      link_wait_q <= link_valid_i && !link_ready;
      link_held_q <= link_i;
    end
  end

  // Thread sets seen at the ports: the free pool, in flight (dispatched, not yet released),
  // listed (in flight and reported linked) and released (waiting to return to the pool)
  thread_mask_t pool_q;
  thread_mask_t flight_q;
  thread_mask_t listed_q;
  thread_mask_t left_q;

  // A release is new in the first cycle it is presented, which is its commit cycle
  logic         present_q;
  logic         taken_q;
  logic         fresh;
  logic         released   [2];
  thread_t      rel_thread [2];

  assign fresh = !present_q || taken_q;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      released[slot]   = fresh && rel_valid[slot];
      rel_thread[slot] = rel[slot].handle[THREAD_W-1:0];
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pool_q    <= '1;
      flight_q  <= '0;
      listed_q  <= '0;
      left_q    <= '0;
      present_q <= 1'b0;
      taken_q   <= 1'b0;
    end else begin
      present_q <= rel_valid != 2'b00;
      taken_q   <= rel_ready_i;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (link_take && (link_i.thread == thread_t'(t))) begin
          pool_q[t]   <= 1'b0;
          flight_q[t] <= 1'b1;
        end
        if (linked_valid && (linked_thread == thread_t'(t))) begin
          listed_q[t] <= 1'b1;
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (released[slot] && (rel_thread[slot] == thread_t'(t))) begin
            flight_q[t] <= 1'b0;
            listed_q[t] <= 1'b0;
            left_q[t]   <= 1'b1;
          end
        end
        if (free_set[t]) begin
          left_q[t] <= 1'b0;
          pool_q[t] <= 1'b1;
        end
      end
    end
  end

  // Threads that came back to the pool at least once, and those dispatched again since
  thread_mask_t returned_q;
  thread_mask_t reused_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      returned_q <= '0;
      reused_q   <= '0;
    end else begin
      returned_q <= returned_q | free_set;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (link_take && (link_i.thread == thread_t'(t)) && returned_q[t]) begin
          reused_q[t] <= 1'b1;
        end
      end
    end
  end

  // Environment
  always_comb begin
    if (rst_ni) begin
      if (link_wait_q) begin
        assume (link_valid_i && (link_i == link_held_q));
      end
      if (link_valid_i) begin
        assume (pool_q[link_i.thread]);
        assume (link_i.stamp == next_stamp_q);
        assume (link_i.handle[THREAD_W-1:0] == link_i.thread);
        assume (link_i.cls != class_e'(2'd3));
      end
      // A core gets its packet only after linked_valid_o, so no completion of a thread comes
      // while it is being linked. The completion stage reads the thread's domain in its first
      // cycle and would take a stale one.
      if (cmp0_valid_i) begin
        assume (cmp0_data_i.handle[THREAD_W-1:0] == cmp0_data_i.thread);
        assume (!(flight_q[cmp0_data_i.thread] && !listed_q[cmp0_data_i.thread]));
      end
      if (cmp1_valid_i) begin
        assume (cmp1_data_i.handle[THREAD_W-1:0] == cmp1_data_i.thread);
        assume (!(flight_q[cmp1_data_i.thread] && !listed_q[cmp1_data_i.thread]));
      end
    end
  end

  // Effective domain, and whether an entry still counts as in flight
  function automatic domain_t effective_domain(entry_t entry);
    return entry.retag ? entry.retag_domain : entry.domain;
  endfunction

  // Cycle in which each thread finished (left the running state), from the table. Both ports
  // and the expiry reach the table after the same latency, so this orders the completion
  // handshakes as the re-tag hold rule needs.
  localparam int unsigned TIME_W = 8;

  logic         [TIME_W-1:0] now_q;
  logic         [TIME_W-1:0] finish_q   [NUM_THREADS];
  logic         [TIME_W-1:0] finish_time[NUM_THREADS];
  thread_mask_t              running_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      finish_time[t] = (running_q[t] && (table_view[t].state != THR_RUNNING)) ? now_q : finish_q[t];
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q     <= '0;
      running_q <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        finish_q[t] <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        running_q[t] <= table_view[t].state == THR_RUNNING;
        finish_q[t]  <= finish_time[t];
      end
    end
  end

  // An older packet that the released one must not overtake: one linked in its effective
  // domain without a re-tag of its own, or one that finished in an earlier cycle with a re-tag
  // into that domain still pending
  logic older_in_flight[2];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      entry_t  own;
      thread_t other;
      own   = table_view[rel_thread[slot]];
      other = rel_thread[1-slot];
      older_in_flight[slot] = 1'b0;
      for (int p = 0; p < NUM_THREADS; p++) begin
        entry_t entry;
        entry = table_view[p];
        if ((thread_t'(p) != rel_thread[slot]) && !(rel_valid[1-slot] && (thread_t'(p) == other))
            && stamp_older(entry.stamp, own.stamp)) begin
          if (entry.linked && !entry_pending(entry) &&
              (entry.domain == effective_domain(own))) begin
            older_in_flight[slot] = 1'b1;
          end
          if (entry_pending(entry) && (entry.retag_domain == effective_domain(own)) &&
              (finish_time[p] < finish_time[rel_thread[slot]])) begin
            older_in_flight[slot] = 1'b1;
          end
        end
      end
    end
  end

  // Finished heads, and those without a re-tag held back by an older pending re-tag into their
  // domain
  thread_mask_t finished_head;
  thread_mask_t held_back;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      finished_head[t] = table_view[t].linked && table_view[t].head &&
          ((table_view[t].state == THR_DONE) || (table_view[t].state == THR_QUAR));
      held_back[t] = 1'b0;
      for (int p = 0; p < NUM_THREADS; p++) begin
        if ((p != t) && !table_view[t].retag && entry_pending(table_view[p])
            && (table_view[p].retag_domain == table_view[t].domain)
            && stamp_older(table_view[p].stamp, table_view[t].stamp)) begin
          held_back[t] = 1'b1;
        end
      end
    end
  end

  // Heads whose commit waits for the inserter: a re-tag that will be handed to it (an older
  // packet without a pending re-tag is linked in the target domain, as the release query
  // counts it, or an older re-tag into the target is pending), or a head whose list the
  // inserter holds. The hold is read inside the tracker because no port shows it.
  hold_t        insert_hold;
  hold_t        flush_hold;
  thread_mask_t via_inserter;

  assign insert_hold = u_trk.hold_insert;
  assign flush_hold  = u_trk.hold_flush;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      via_inserter[t] = insert_hold.valid && ((insert_hold.domain == table_view[t].domain) ||
          (insert_hold.domain == effective_domain(table_view[t])));
      for (int p = 0; p < NUM_THREADS; p++) begin
        if ((p != t) && table_view[t].retag && table_view[p].linked
            && !entry_pending(table_view[p]) && (table_view[p].domain == table_view[t].retag_domain)
            && stamp_older(table_view[p].stamp, table_view[t].stamp)) begin
          via_inserter[t] = 1'b1;
        end
        if ((p != t) && table_view[t].retag && entry_pending(table_view[p])
            && (table_view[p].retag_domain == table_view[t].retag_domain)
            && stamp_older(table_view[p].stamp, table_view[t].stamp)) begin
          via_inserter[t] = 1'b1;
        end
      end
    end
  end

  // Cycles each releasable head has waited with the output ready. A flush or an inserter wait
  // starts the count again, and a cycle with an expiry input or a kept expiry is not counted,
  // because the bound allows one cycle for each. The keep is read inside the tracker because
  // no port shows it.
  logic [WAIT_W-1:0] wait_q[NUM_THREADS];
  logic              keep_cycle;

  assign keep_cycle = u_trk.u_rel.u_pick.keep_valid_q[0];

  always @(posedge clk_i) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!rst_ni || !(finished_head[t] && !held_back[t] && !via_inserter[t] && rel_ready_i)
          || flush_hold.valid) begin
        wait_q[t] <= '0;
      end else if (expire_valid_i || keep_cycle) begin
        wait_q[t] <= wait_q[t];
      end else if (wait_q[t] <= WAIT_W'(PROGRESS_BOUND)) begin
        wait_q[t] <= wait_q[t] + 1'b1;
      end
    end
  end

  // Expiry of a head whose successor is done and has no re-tag
  logic              expiry_armed_q;
  logic              expiry_spoiled_q;
  thread_t           expiry_successor_q;
  logic [AGE_W-1:0]  expiry_age_q;
  logic              expiry_start;
  thread_t           expiry_successor;
  logic              expiry_done;

  always_comb begin
    entry_t head;
    head             = table_view[expire_thread_i];
    expiry_successor = head.next;
    expiry_start = init_done && expire_valid_i && !expiry_armed_q && head.linked && head.head &&
        (head.state == THR_RUNNING) && (head.stamp == expire_stamp_i) && head.next_valid &&
        (table_view[head.next].state == THR_DONE) && !table_view[head.next].retag;
    expiry_done = (released[0] && (rel_thread[0] == expiry_successor_q)) ||
        (released[1] && (rel_thread[1] == expiry_successor_q));
  end

  // The expiry bound holds with the release engine otherwise idle
  logic busy_elsewhere;

  always_comb begin
    busy_elsewhere = 1'b0;
    for (int u = 0; u < NUM_THREADS; u++) begin
      if (finished_head[u] && (table_view[u].domain != table_view[expiry_successor_q].domain)) begin
        busy_elsewhere = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expiry_armed_q     <= 1'b0;
      expiry_spoiled_q   <= 1'b0;
      expiry_successor_q <= '0;
      expiry_age_q       <= '0;
    end else if (expiry_start) begin
      expiry_armed_q     <= 1'b1;
      expiry_spoiled_q   <= !rel_ready_i;
      expiry_successor_q <= expiry_successor;
      expiry_age_q       <= AGE_W'(1);
    end else if (expiry_armed_q) begin
      if (expiry_done) begin
        expiry_armed_q <= 1'b0;
      end
      if (!rel_ready_i || held_back[expiry_successor_q] || busy_elsewhere) begin
        expiry_spoiled_q <= 1'b1;
      end
      if (expiry_age_q <= AGE_W'(EXPIRY_BOUND)) begin
        expiry_age_q <= expiry_age_q + 1'b1;
      end
    end
  end

  // Narrowed environment of the deep tasks. The output is always ready, no register release
  // or second completion port is used, data fields are zero, a completion names a running
  // thread, and an expiry comes only where it arms the expiry check. Every trace of it is also
  // a trace of the full environment, so a cover reached here is reachable there too.
`ifdef FV_NARROW
  always_comb begin
    if (rst_ni) begin
      assume (rel_ready_i);
      assume (!qrel_valid_i && !cmp1_valid_i);
      assume (link_i.length == '0);
      assume (link_i.handle[HANDLE_W-1:THREAD_W] == '0);
      assume (cmp0_data_i.op == OP_ENQUEUE);
      assume (cmp0_data_i.queues == '0);
      assume (cmp0_data_i.copies == '0);
      assume (cmp0_data_i.length == '0);
      assume (cmp0_data_i.handle[HANDLE_W-1:THREAD_W] == '0);
      if (cmp0_valid_i) begin
        assume (listed_q[cmp0_data_i.thread] &&
                (table_view[cmp0_data_i.thread].state == THR_RUNNING));
      end
      if (expire_valid_i) begin
        assume (expiry_start);
      end
    end
  end
`endif

  // Threads 0 to 3 only
`ifdef FV_FEW_THREADS
  always_comb begin
    if (rst_ni) begin
      assume (link_i.thread[THREAD_W-1:2] == '0);
      assume (cmp0_data_i.thread[THREAD_W-1:2] == '0);
      assume (cmp1_data_i.thread[THREAD_W-1:2] == '0);
      assume (expire_thread_i[THREAD_W-1:2] == '0);
      assume (pass_thread_i[THREAD_W-1:2] == '0);
      assume (qrel_thread_i[THREAD_W-1:2] == '0);
    end
  end
`endif

  // One domain, no re-tag and no pass
`ifdef FV_ONE_DOMAIN
  always_comb begin
    if (rst_ni) begin
      assume (link_i.domain == '0);
      assume (!cmp0_data_i.retag);
      assume (!pass_valid_i);
    end
  end
`endif

  // Properties, one group per proof
  logic checking;

  assign checking = rst_ni && started_q;

`ifdef FV_ORDER
  always_comb begin
    if (checking) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (released[slot] && (rel[slot].status != REC_DROP_FLUSH)) begin
          assert (!older_in_flight[slot]);
        end
      end
    end
  end
`endif

`ifdef FV_LOSS
  // Per-thread checks folded into one flag each, so that the solver sees few outputs
  thread_mask_t return_bad;
  thread_mask_t pool_bad;
  thread_mask_t free_bad;
  thread_mask_t listed_bad;
  thread_mask_t left_bad;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      return_bad[t] = free_set[t] && !left_q[t];
      pool_bad[t] = pool_q[t] && ((table_view[t].state != THR_FREE) || table_view[t].linked);
      free_bad[t] = (table_view[t].state == THR_FREE) && !pool_q[t] && !free_set[t] &&
          !(flight_q[t] && !listed_q[t]);
      listed_bad[t] = listed_q[t] && (table_view[t].state == THR_FREE);
      left_bad[t] = left_q[t] && table_view[t].linked;
    end
  end

  always_comb begin
    if (checking) begin
      assert (!(released[0] && !flight_q[rel_thread[0]]));
      assert (!(released[1] && !flight_q[rel_thread[1]]));
      assert (!(rel_valid[1] && !rel_valid[0]));
      assert (!(released[0] && released[1] && (rel_thread[0] == rel_thread[1])));
      assert (!(linked_valid && (!flight_q[linked_thread] || listed_q[linked_thread])));
      assert (return_bad == '0);
      assert (pool_bad == '0);
      assert (free_bad == '0);
      assert (listed_bad == '0);
      assert (left_bad == '0);
    end
  end
`endif

`ifdef FV_TURN
  thread_mask_t turn_bad;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      turn_bad[t] = 1'b0;
      for (int p = 0; p < NUM_THREADS; p++) begin
        if (thr_turn[t] && table_view[p].linked &&
            (table_view[p].domain == table_view[t].domain) &&
            stamp_older(table_view[p].stamp, table_view[t].stamp) &&
            (table_view[p].state == THR_RUNNING) && !table_view[p].passed) begin
          turn_bad[t] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      assert (turn_bad == '0);
    end
  end
`endif

`ifdef FV_PROGRESS
  thread_mask_t wait_bad;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      wait_bad[t] = wait_q[t] > WAIT_W'(PROGRESS_BOUND);
    end
  end

  always_comb begin
    if (checking) begin
      assert (wait_bad == '0);
    end
  end
`endif

`ifdef FV_EXPIRY
  always_comb begin
    if (checking) begin
      if (expiry_armed_q && !expiry_spoiled_q && !expiry_done) begin
        assert (expiry_age_q < AGE_W'(EXPIRY_BOUND));
      end
    end
  end
`endif

  // Antecedents of the turn and progress checks
  thread_mask_t turn_after_older;
  thread_mask_t waited;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      turn_after_older[t] = 1'b0;
      waited[t] = wait_q[t] != '0;
      for (int p = 0; p < NUM_THREADS; p++) begin
        if (thr_turn[t] && table_view[p].linked && (table_view[p].domain == table_view[t].domain)
            && stamp_older(table_view[p].stamp, table_view[t].stamp)) begin
          turn_after_older[t] = 1'b1;
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (checking) begin
`ifdef FV_COVER_RETAG
      cover (retag_count);
      cover ((finished_head & held_back) != '0);
      cover (waited != '0);
`elsif FV_COVER_RESPONSE
      cover (waited != '0);
      cover (expiry_start);
      cover (expiry_armed_q && !expiry_spoiled_q && expiry_done);
`else
      cover (linked_valid);
      cover (released[0]);
      cover (released[0] && released[1]);
      cover (free_set != '0);
      cover (turn_after_older != '0);
`ifdef FV_COVER_REUSE
      cover (link_take && returned_q[link_i.thread]);
      cover (linked_valid && reused_q[linked_thread]);
`endif
`endif
    end
  end

endmodule
