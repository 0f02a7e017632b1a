// Thread table of the order tracker. Each thread's entry lives in flops and is updated
// from the events of the link, completion, release, insertion and turn pipelines, which
// never touch the same field of one thread in one cycle. A thread returns to the pool in
// the cycle after its state becomes free.
module adc_trk_tab
  import adc_pkg::*;
  import adc_trk_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  link_event_t   link_i,
    input  cmp_event_t    cmp_i        [          2],
    input  thread_mask_t  cmp_accept_i [          2],
    input  thread_mask_t  cmp_late_i   [          2],
    input  thread_ref_t   expire_i,
    input  thread_ref_t   pass_i,
    input  thread_ref_t   qrel_i,
    input  thread_mask_t  unlink_i,
    input  thread_mask_t  retag_clear_i,
    input  thread_mask_t  head_i,
    input  thread_ref_t   revoke_i,
    input  thread_mask_t  retire_i,
    input  insert_event_t insert_i,
    input  thread_ref_t   turn_set_i,
    input  thread_mask_t  turn_taken_i,
    input  thread_mask_t  park_i,
    input  logic          unpark_i,
    output entry_t        table_o      [NUM_THREADS],
    output thread_mask_t  free_set_o
);

  `include "adc_assert.svh"

  entry_t       table_q    [NUM_THREADS];
  entry_t       table_d    [NUM_THREADS];
  thread_mask_t was_busy_q;

  always_comb begin
    for (int i = 0; i < NUM_THREADS; i++) begin
      thread_t       t;
      entry_t        old_entry;
      entry_t        entry;
      logic          old_ready;
      logic          still_pending;
      logic          revoke_hit;
      logic          insert_hit;
      logic          turn_set_hit;
      logic          link_hit;
      logic          early_passed;
      thread_state_e state_kept;
      thread_state_e state_retired;
      logic          pending_by_late[8];
      t            = thread_t'(i);
      old_entry    = table_q[i];
      entry        = old_entry;
      revoke_hit   = revoke_i.valid && (revoke_i.thread == t);
      insert_hit   = insert_i.valid && (insert_i.thread == t);
      turn_set_hit = turn_set_i.valid && (turn_set_i.thread == t);
      link_hit     = link_i.valid && (link_i.thread == t);

      // Completions
      for (int port = 0; port < 2; port++) begin
        if (cmp_accept_i[port][i]) begin
          entry.state        = THR_DONE;
          entry.passed       = 1'b1;
          entry.retag        = cmp_i[port].retag;
          entry.retag_domain = cmp_i[port].retag_domain;
        end
        if (cmp_late_i[port][i]) begin
          entry.freed = 1'b1;
        end
      end

      // Expiry, skip and register release
      if (expire_i.valid && (expire_i.thread == t)) begin
        entry.state   = THR_QUAR;
        entry.passed  = 1'b1;
        entry.synth   = 1'b1;
        entry.dropped = 1'b0;
        entry.freed   = 1'b0;
      end
      if (pass_i.valid && (pass_i.thread == t) && (old_entry.state == THR_RUNNING)) begin
        entry.passed = 1'b1;
      end
      if (qrel_i.valid && (qrel_i.thread == t) && (old_entry.state == THR_QUAR)) begin
        entry.freed = 1'b1;
      end

      // Commit of a release or a move to the inserter. Its events come as thread masks,
      // because the commit decides them late in the cycle. The revoke and the retirement
      // select the state and the dropped flag last, from values formed beforehand. A revoke
      // leaves the thread quarantined and not freed, so a retirement in the same cycle only
      // marks it dropped.
      early_passed = entry.passed;
      state_kept    = ((entry.state == THR_QUAR) && entry.dropped && entry.freed) ?
          THR_FREE : entry.state;
      state_retired = ((entry.state == THR_QUAR) && !entry.freed) ? THR_QUAR : THR_FREE;
      if (revoke_hit) begin
        entry.state   = THR_QUAR;
        entry.dropped = retire_i[i];
      end else if (retire_i[i]) begin
        entry.dropped = entry.dropped || (entry.state == THR_QUAR);
        entry.state   = state_retired;
      end else begin
        entry.state = state_kept;
      end
      if (revoke_hit) begin
        entry.passed = 1'b1;
        entry.synth  = 1'b1;
        entry.freed  = 1'b0;
        entry.retag  = 1'b0;
      end
      if (unlink_i[i]) begin
        entry.linked = 1'b0;
        entry.head   = 1'b0;
        entry.tail   = 1'b0;
        entry.turn   = 1'b0;
        entry.parked = 1'b0;
      end
      if (retag_clear_i[i]) begin
        entry.retag = 1'b0;
      end
      if (head_i[i]) begin
        entry.head = 1'b1;
        entry.turn = 1'b1;
      end

      // Re-tag insertion, the entry and its neighbours
      if (insert_hit) begin
        entry.domain     = insert_i.domain;
        entry.linked     = 1'b1;
        entry.next       = insert_i.next;
        entry.next_valid = insert_i.next_valid;
        entry.succ_stamp = insert_i.succ_stamp;
        entry.head       = insert_i.head;
        entry.tail       = insert_i.tail;
        entry.turn       = insert_i.turn;
        entry.retag      = 1'b0;
      end
      if (insert_i.valid && insert_i.has_pred && (insert_i.pred == t)) begin
        entry.next       = insert_i.thread;
        entry.next_valid = 1'b1;
        entry.succ_stamp = insert_i.stamp;
        entry.tail       = 1'b0;
      end
      if (insert_i.valid && insert_i.has_old_head && (insert_i.old_head == t)) begin
        entry.head = 1'b0;
      end

      // Turn engine and parking
      if (turn_set_hit && entry.linked) begin
        entry.turn = 1'b1;
      end
      if (park_i[i] && entry.linked) begin
        entry.parked = 1'b1;
      end
      if (unpark_i) begin
        entry.parked = 1'b0;
      end

      // Link of a new entry, and its predecessor. It comes last because the link decision
      // is late in its cycle, and no other event touches these fields of these threads.
      if (link_hit) begin
        entry.state        = THR_RUNNING;
        entry.linked       = 1'b1;
        entry.domain       = link_i.domain;
        entry.stamp        = link_i.stamp;
        entry.cls          = link_i.cls;
        entry.next_valid   = 1'b0;
        entry.head         = link_i.head;
        entry.tail         = 1'b1;
        entry.passed       = 1'b0;
        entry.turn         = link_i.turn;
        entry.turn_pending = 1'b0;
        entry.retag        = 1'b0;
        entry.synth        = 1'b0;
        entry.dropped      = 1'b0;
        entry.freed        = 1'b0;
        entry.parked       = 1'b0;
      end
      if (link_i.valid && link_i.has_tail && (link_i.tail == t)) begin
        entry.next       = link_i.thread;
        entry.next_valid = 1'b1;
        entry.succ_stamp = link_i.stamp;
        entry.tail       = 1'b0;
      end

      // A turn step is owed whenever a listed entry newly holds the turn and has passed. It is
      // worked out for every value of the unlink, head and revoke bits, which then select it.
      // A new link has not passed, so it only keeps a step still owed.
      old_ready     = old_entry.linked && old_entry.turn && old_entry.passed;
      still_pending = old_entry.turn_pending && !turn_taken_i[i];
      for (int late = 0; late < 8; late++) begin
        logic unlink;
        logic head;
        logic revoke;
        logic linked;
        logic turn;
        {unlink, head, revoke} = 3'(late);
        linked = insert_hit || (old_entry.linked && !unlink);
        turn = (turn_set_hit && linked) ||
            (insert_hit ? insert_i.turn : (head || (old_entry.turn && !unlink)));
        pending_by_late[late] = linked &&
            (still_pending || (turn && (revoke || early_passed) && !old_ready));
      end
      if (link_hit) begin
        entry.turn_pending = still_pending;
      end else begin
        entry.turn_pending = pending_by_late[{unlink_i[i], head_i[i], revoke_hit}];
      end

      table_d[i] = entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_THREADS; i++) begin
        table_q[i] <= '0;
      end
      was_busy_q <= '0;
    end else begin
      for (int i = 0; i < NUM_THREADS; i++) begin
        table_q[i] <= table_d[i];
        was_busy_q[i] <= table_q[i].state != THR_FREE;
      end
    end
  end

  // A thread returns to the pool in the cycle after its state became free. The edge is found
  // from the state and a copy of it one cycle older, both registers, so that the late
  // updates of the state do not have to pass another gate before a register.
  always_comb begin
    for (int i = 0; i < NUM_THREADS; i++) begin
      free_set_o[i] = was_busy_q[i] && (table_q[i].state == THR_FREE);
    end
  end

  assign table_o = table_q;

`ifndef SYNTHESIS
  // List integrity, checked on every linked entry
  always @(posedge clk_i) begin
    if (rst_ni) begin
      logic seen_head[NUM_DOMAINS];
      int predecessors[NUM_THREADS];
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        seen_head[d] = 1'b0;
      end
      for (int i = 0; i < NUM_THREADS; i++) begin
        predecessors[i] = 0;
      end
      for (int i = 0; i < NUM_THREADS; i++) begin
        if (table_q[i].linked && table_q[i].next_valid) begin
          predecessors[table_q[i].next]++;
        end
      end
      for (int i = 0; i < NUM_THREADS; i++) begin
        // Only some fields of this entry are read here.
        /* verilator lint_off UNUSEDSIGNAL */
        entry_t entry;
        /* verilator lint_on UNUSEDSIGNAL */
        entry = table_q[i];
        if (entry.linked) begin
          a_linked_state :
          assert (entry.state != THR_FREE && !(entry.state == THR_QUAR && entry.dropped))
          else $error("%m: thread %0d linked in state %0d", i, entry.state);
          if (entry.head) begin
            a_one_head :
            assert (!seen_head[entry.domain])
            else $error("%m: second head %0d in domain %0d", i, entry.domain);
            seen_head[entry.domain] = 1'b1;
          end
          if (entry.next_valid && !entry.tail) begin
            // Only some fields of this entry are read here.
            /* verilator lint_off UNUSEDSIGNAL */
            entry_t next_entry;
            /* verilator lint_on UNUSEDSIGNAL */
            next_entry = table_q[entry.next];
            a_next_linked :
            assert (next_entry.linked && !next_entry.head &&
                    (next_entry.domain == entry.domain) &&
                    (next_entry.stamp == entry.succ_stamp) &&
                    stamp_older(
                entry.stamp, next_entry.stamp
            ))
            else $error("%m: thread %0d has a bad successor %0d", i, entry.next);
          end
          a_tail_last :
          assert (entry.tail == !entry.next_valid)
          else $error("%m: thread %0d tail flag disagrees with its successor", i);
          a_one_predecessor :
          assert (predecessors[i] == (entry.head ? 0 : 1))
          else $error("%m: thread %0d has %0d predecessors", i, predecessors[i]);
          a_head_turn :
          assert (!entry.head || entry.turn)
          else $error("%m: head %0d without the turn", i);
        end
      end
    end
  end
`endif

  thread_mask_t linked_mask;

  always_comb begin
    for (int i = 0; i < NUM_THREADS; i++) begin
      linked_mask[i] = table_q[i].linked || (table_q[i].state != THR_FREE);
    end
  end

  `ADC_NEVER(FreeSetBusy, (free_set_o & linked_mask) != '0)

endmodule
