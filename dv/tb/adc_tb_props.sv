// Ordering, ownership, accounting and progress properties, bound into the tracker and the
// semaphore unit of every simulation that compiles this file

// Tracker properties. They read the ports and the thread table (table_q) only.
module adc_trk_props
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 2 * NUM_THREADS + 8,
    parameter int unsigned EXPIRY_BOUND   = 16
) (
    input logic         clk_i,
    input logic         rst_ni,
    input entry_t       table_i          [NUM_THREADS],
    input logic         init_done_i,
    input logic         link_valid_i,
    input logic         link_ready_i,
    input link_req_t    link_i,
    input logic         linked_valid_i,
    input thread_t      linked_thread_i,
    input logic   [1:0] rel_valid_i,
    input logic         rel_ready_i,
    input release_t     rel_i            [           2],
    input thread_mask_t free_set_i,
    input thread_mask_t thr_turn_i,
    input thread_ref_t  expire_apply_i,
    input hold_t        flush_hold_i
);

  function automatic domain_t effective_domain(entry_t entry);
    return entry.retag ? entry.retag_domain : entry.domain;
  endfunction

  // The table one cycle back. A thread whose entry left its list and is not waiting for the
  // inserter was committed in that cycle.
  entry_t       table_q    [NUM_THREADS];
  logic         present_q;
  logic         taken_q;
  logic         flush_q;
  thread_mask_t leaving;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        table_q[t] <= '0;
      end
      present_q <= 1'b0;
      taken_q   <= 1'b0;
      flush_q   <= 1'b0;
    end else begin
      table_q   <= table_i;
      present_q <= rel_valid_i != 2'b00;
      taken_q   <= rel_ready_i;
      flush_q   <= ((rel_valid_i != 2'b00) && (!present_q || taken_q)) &&
          ((rel_i[0].status == REC_DROP_FLUSH) ||
           (rel_valid_i[1] && (rel_i[1].status == REC_DROP_FLUSH)));
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      leaving[t] = table_q[t].linked && !table_i[t].linked && !entry_pending(table_i[t]);
    end
  end

  // Cycle in which each thread finished, from the table. Completions of both ports and expiries
  // reach it after the same latency, so these times order the handshakes.
  logic [31:0] now_q;
  logic [31:0] finish_q[NUM_THREADS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        finish_q[t] <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((table_q[t].state == THR_RUNNING) && (table_i[t].state != THR_RUNNING)) begin
          finish_q[t] <= now_q;
        end
      end
    end
  end

  // Order: when a packet was committed, an older one was linked in its effective domain without
  // a re-tag of its own, or had finished in an earlier cycle with a re-tag into that domain
  // still pending
  logic    order_bad;
  thread_t order_thread;
  thread_t order_older;

  always_comb begin
    order_bad    = 1'b0;
    order_thread = '0;
    order_older  = '0;
    for (int x = 0; x < NUM_THREADS; x++) begin
      if (leaving[x]) begin
        for (int p = 0; p < NUM_THREADS; p++) begin
          if (!leaving[p] && stamp_older(table_q[p].stamp, table_q[x].stamp) &&
              ((table_q[p].linked && !entry_pending(table_q[p]) &&
                (table_q[p].domain == effective_domain(table_q[x]))) ||
               (entry_pending(table_q[p]) &&
                (table_q[p].retag_domain == effective_domain(table_q[x])) &&
                (finish_q[p] < finish_q[x])))) begin
            order_bad    = 1'b1;
            order_thread = thread_t'(x);
            order_older  = thread_t'(p);
          end
        end
      end
    end
  end

  // Flush drops may overtake a packet re-tagged into the flushed domain
  Order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((leaving != '0) && !flush_q) |-> !order_bad)
  else
    $error(
        "%m: thread %0d (stamp %0d, domain %0d) left its list before thread %0d (stamp %0d, domain %0d)",
        $sampled(order_thread), $sampled(table_q[order_thread].stamp),
        $sampled(effective_domain(table_q[order_thread])), $sampled(order_older),
        $sampled(table_q[order_older].stamp), $sampled(effective_domain(table_q[order_older])));

  // Thread sets: the free pool, in flight, reported linked, released and not yet returned
  thread_mask_t pool_q;
  thread_mask_t flight_q;
  thread_mask_t listed_q;
  thread_mask_t left_q;
  logic         link_take;

  assign link_take = link_valid_i && link_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q   <= '1;
      flight_q <= '0;
      listed_q <= '0;
      left_q   <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (link_take && (link_i.thread == thread_t'(t))) begin
          pool_q[t]   <= 1'b0;
          flight_q[t] <= 1'b1;
        end
        if (linked_valid_i && (linked_thread_i == thread_t'(t))) begin
          listed_q[t] <= 1'b1;
        end
        if (leaving[t]) begin
          flight_q[t] <= 1'b0;
          listed_q[t] <= 1'b0;
          left_q[t]   <= 1'b1;
        end
        if (free_set_i[t]) begin
          left_q[t] <= 1'b0;
          pool_q[t] <= 1'b1;
        end
      end
    end
  end

  thread_mask_t pool_busy;
  thread_mask_t free_lost;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pool_busy[t] = pool_q[t] && ((table_i[t].state != THR_FREE) || table_i[t].linked);
      free_lost[t] = (table_i[t].state == THR_FREE) && !pool_q[t] && !free_set_i[t] &&
          !(flight_q[t] && !listed_q[t]);
    end
  end

  LeaveOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (leaving != '0) |-> ((leaving & ~flight_q) == '0))
  else $error("%m: a thread left its list without being in flight");

  LinkFromPool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_take |=> !pool_q[$past(link_i.thread)])
  else $error("%m: a linked thread stayed in the free pool");

  LinkedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      linked_valid_i |-> (flight_q[linked_thread_i] && !listed_q[linked_thread_i]))
  else $error("%m: thread %0d reported linked twice or not in flight", linked_thread_i);

  ReturnReleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_set_i != '0) |-> ((free_set_i & ~(left_q | leaving)) == '0))
  else $error("%m: a thread returned to the pool before it was released");

  PoolFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pool_busy == '0))
  else $error("%m: a thread of the free pool is busy in the thread table");

  FreeAccounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_lost == '0))
  else $error("%m: a free thread is neither in the pool nor being linked");

  // Ordered turn: checked when a thread gets it, because an older thread of the domain never
  // loses its passed flag and a thread that joins later is younger or has passed
  thread_mask_t turn_q;
  thread_mask_t turn_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= thr_turn_i;
    end
  end

  always_comb begin
    turn_bad = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thr_turn_i[t] && !turn_q[t]) begin
        for (int p = 0; p < NUM_THREADS; p++) begin
          if (table_i[p].linked && (table_i[p].domain == table_i[t].domain) &&
              (table_i[p].state == THR_RUNNING) && !table_i[p].passed &&
              stamp_older(table_i[p].stamp, table_i[t].stamp)) begin
            turn_bad[t] = 1'b1;
          end
        end
      end
    end
  end

  TurnAfterOlderPassed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (thr_turn_i != turn_q) |-> (turn_bad == '0))
  else $error("%m: a thread got the turn before an older thread of its domain passed");

  // Progress: finished heads that no older pending re-tag holds back, and the finished
  // successor of an expired head
  thread_mask_t finished_head;
  thread_mask_t watched_q;
  thread_mask_t held_back;
  thread_mask_t expiry_start;
  thread_mask_t eligible;

  // The successor is armed in the cycle the tracker applies the expiry. An expiry input that
  // loses to a completion of the same thread in that cycle is never applied and arms nothing.
  always_comb begin
    entry_t head;
    head          = table_i[expire_apply_i.thread];
    expiry_start  = '0;
    finished_head = '0;
    held_back     = '0;
    eligible      = '0;
    if (init_done_i && expire_apply_i.valid) begin
      if (head.linked && head.head && head.next_valid &&
          (table_i[head.next].state == THR_DONE) && !table_i[head.next].retag) begin
        expiry_start[head.next] = 1'b1;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      finished_head[t] = table_i[t].linked && table_i[t].head &&
          ((table_i[t].state == THR_DONE) || (table_i[t].state == THR_QUAR));
      held_back[t] = 1'b0;
      if (finished_head[t] || watched_q[t] || expiry_start[t]) begin
        for (int p = 0; p < NUM_THREADS; p++) begin
          if ((p != t) && entry_pending(table_i[p]) &&
              (table_i[p].retag_domain == effective_domain(table_i[t]))) begin
            held_back[t] = 1'b1;
          end
        end
      end
      eligible[t] = rel_ready_i && !held_back[t];
    end
  end

  // Cycles that each eligible finished head has waited. Cycles with an applied expiry and
  // cycles while any domain is flushed are not counted.
  logic [31:0] wait_q[NUM_THREADS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        wait_q[t] <= '0;
      end
    end else begin
      watched_q <= (watched_q | expiry_start) & ~leaving;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!(finished_head[t] && eligible[t])) begin
          wait_q[t] <= '0;
        end else if (!expire_apply_i.valid && !flush_hold_i.valid) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_progress
    HeadProgress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(finished_head[t] && eligible[t] && (wait_q[t] >= PROGRESS_BOUND)))
    else $error("%m: finished head %0d waited %0d cycles", t, wait_q[t]);

    // The commit is seen one cycle later, when the entry has left its list
    ExpiryProgress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        expiry_start[t] |-> ##[1:EXPIRY_BOUND] (leaving[t] || !$past(eligible[t])))
    else
      $error(
          "%m: successor %0d of an expired head not released in %0d cycles (linked %0d, head %0d, state %0d, domain %0d)",
          t, EXPIRY_BOUND, table_i[t].linked, table_i[t].head, table_i[t].state, table_i[t].domain);
  end

endmodule

// Semaphore unit properties, at its ports only
module adc_sem_props
  import adc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         sem_req_valid_i,
    input logic         sem_req_ready_i,
    input sem_req_t     sem_req_data_i,
    input logic         sem_rel_valid_i,
    input logic         sem_rel_ready_i,
    input sem_rel_t     sem_rel_data_i,
    input logic         sem_gnt_valid_i,
    input logic         sem_gnt_ready_i,
    input sem_gnt_t     sem_gnt_data_i,
    input thread_mask_t thr_turn_i,
    input thread_end_t  thread_end_i     [END_SLOTS],
    input err_event_t   err_i            [        2]
);

  logic         req_take;
  logic         rel_take;
  logic         gnt_ok;
  thread_mask_t ending;

  assign req_take = sem_req_valid_i && sem_req_ready_i;
  assign rel_take = sem_rel_valid_i && sem_rel_ready_i;
  assign gnt_ok   = sem_gnt_valid_i && sem_gnt_ready_i && (sem_gnt_data_i.status == GNT_OK);

  // A parity failure resets the semaphore, and its log entry tells the cores that the holder
  // lost it
  logic [NUM_SEMS-1:0] reset_sems;

  always_comb begin
    ending = '0;
    for (int i = 0; i < END_SLOTS; i++) begin
      if (thread_end_i[i].valid) begin
        ending[thread_end_i[i].thread] = 1'b1;
      end
    end
    reset_sems = '0;
    for (int i = 0; i < 2; i++) begin
      if (err_i[i].valid && (err_i[i].kind == ERR_PARITY_SEM)) begin
        reset_sems[sem_t'(err_i[i].aux)] = 1'b1;
      end
    end
  end

  // Request of each thread, as in the formal harness. A thread that sends a second request
  // before the answer to the first, releases the semaphore it waits for, or sends an old sequence
  // number after an end is not followed until it ends, because its grants can no longer be told
  // apart.
  thread_mask_t open_q;
  thread_mask_t live_q;
  thread_mask_t ordered_q;
  thread_mask_t turn_seen_q;
  thread_mask_t lost_q;
  thread_mask_t seen_q;
  seq_t         req_seq_q   [NUM_THREADS];
  sem_t         req_sem_q   [NUM_THREADS];
  logic         [NUM_SEMS-1:0] held_q;
  thread_t      holder_q    [   NUM_SEMS];
  thread_t      gnt_thread;
  logic         gnt_current;

  assign gnt_thread  = sem_gnt_data_i.thread;
  assign gnt_current = live_q[gnt_thread] && !lost_q[gnt_thread] &&
      (sem_gnt_data_i.seq == req_seq_q[gnt_thread]) && (sem_gnt_data_i.sem == req_sem_q[gnt_thread]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      live_q      <= '0;
      ordered_q   <= '0;
      turn_seen_q <= '0;
      lost_q      <= '0;
      seen_q      <= '0;
      held_q      <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        req_seq_q[t] <= '0;
        req_sem_q[t] <= '0;
      end
      for (int s = 0; s < NUM_SEMS; s++) begin
        holder_q[s] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic open;
        logic live;
        logic lost;
        logic turn_seen;
        open      = open_q[t];
        live      = live_q[t];
        lost      = lost_q[t];
        turn_seen = turn_seen_q[t] || thr_turn_i[t];
        if (sem_gnt_valid_i && sem_gnt_ready_i && (gnt_thread == thread_t'(t)) &&
            (sem_gnt_data_i.seq == req_seq_q[t])) begin
          open = 1'b0;
        end
        if (req_take && (sem_req_data_i.thread == thread_t'(t))) begin
          if (open_q[t] || (seen_q[t] && !live_q[t] && (sem_req_data_i.seq <= req_seq_q[t]))) begin
            lost = 1'b1;
          end else begin
            open         = 1'b1;
            live         = 1'b1;
            seen_q[t]    <= 1'b1;
            turn_seen    = thr_turn_i[t];
            ordered_q[t] <= sem_req_data_i.mode == SEM_ORDERED;
            req_seq_q[t] <= sem_req_data_i.seq;
            req_sem_q[t] <= sem_req_data_i.sem;
          end
        end
        if (rel_take && (sem_rel_data_i.thread == thread_t'(t)) && open_q[t] &&
            (req_sem_q[t] == sem_rel_data_i.sem)) begin
          lost = 1'b1;
        end
        if (ending[t]) begin
          open = 1'b0;
          live = 1'b0;
          lost = 1'b0;
        end
        open_q[t]      <= open;
        live_q[t]      <= live;
        lost_q[t]      <= lost;
        turn_seen_q[t] <= turn_seen;
      end
      for (int s = 0; s < NUM_SEMS; s++) begin
        logic    held;
        thread_t holder;
        held   = held_q[s];
        holder = holder_q[s];
        if (gnt_ok && gnt_current && (sem_gnt_data_i.sem == sem_t'(s))) begin
          held   = 1'b1;
          holder = gnt_thread;
        end
        if ((rel_take && (sem_rel_data_i.op == SEM_RELEASE) && (sem_rel_data_i.sem == sem_t'(s)) &&
             (sem_rel_data_i.thread == holder)) || ending[holder] || reset_sems[s]) begin
          held = 1'b0;
        end
        held_q[s]   <= held;
        holder_q[s] <= holder;
      end
    end
  end

  OneHolder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (gnt_ok && gnt_current) |-> !held_q[sem_gnt_data_i.sem])
  else
    $error(
        "%m: semaphore %0d granted to thread %0d while thread %0d holds it",
        $sampled(sem_gnt_data_i.sem), $sampled(gnt_thread), $sampled(holder_q[sem_gnt_data_i.sem]));

  OrderedAfterTurn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (gnt_ok && gnt_current && ordered_q[gnt_thread]) |-> turn_seen_q[gnt_thread])
  else $error("%m: ordered grant to thread %0d, which never had the turn", $sampled(gnt_thread));

endmodule

bind adc_trk adc_trk_props u_trk_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .table_i        (table_q),
    .init_done_i    (init_done_o),
    .link_valid_i   (link_valid_i),
    .link_ready_i   (link_ready_o),
    .link_i         (link_i),
    .linked_valid_i (linked_valid_o),
    .linked_thread_i(linked_thread_o),
    .rel_valid_i    (rel_valid_o),
    .rel_ready_i    (rel_ready_i),
    .rel_i          (rel_o),
    .free_set_i     (free_set_o),
    .thr_turn_i     (thr_turn_o),
    .expire_apply_i (expire_apply),
    .flush_hold_i   (hold_flush)
);

bind adc_sem adc_sem_props u_sem_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sem_req_valid_i(sem_req_valid_i),
    .sem_req_ready_i(sem_req_ready_o),
    .sem_req_data_i (sem_req_data_i),
    .sem_rel_valid_i(sem_rel_valid_i),
    .sem_rel_ready_i(sem_rel_ready_o),
    .sem_rel_data_i (sem_rel_data_i),
    .sem_gnt_valid_i(sem_gnt_valid_o),
    .sem_gnt_ready_i(sem_gnt_ready_i),
    .sem_gnt_data_i (sem_gnt_data_o),
    .thr_turn_i     (thr_turn_i),
    .thread_end_i   (thread_end_i),
    .err_i          (err_o)
);
