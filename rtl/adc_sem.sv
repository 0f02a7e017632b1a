// Ordered semaphore unit
//
// Requests and releases are registered and checked one cycle after their handshake against the
// thread state from the tracker. An accepted request joins its semaphore's waiter queue at once,
// or, if it is ordered and its thread lacks the turn, waits in the thread's slot and joins when
// the turn arrives. The join and append, the grant stages, the unlink of cancelled nodes and the
// logs are modules of their own, and this one keeps the per-thread state that they all read.
module adc_sem
  import adc_pkg::*;
  import adc_sem_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic accept_i,

    // Requests
    input  logic     sem_req_valid_i,
    output logic     sem_req_ready_o,
    input  sem_req_t sem_req_data_i,

    // Releases and skips
    input  logic     sem_rel_valid_i,
    output logic     sem_rel_ready_o,
    input  sem_rel_t sem_rel_data_i,

    // Grants
    output logic     sem_gnt_valid_o,
    input  logic     sem_gnt_ready_i,
    output sem_gnt_t sem_gnt_data_o,

    // Thread state from the tracker
    input thread_mask_t thr_running_i,
    input thread_mask_t thr_turn_i,
    input thread_mask_t thr_passed_i,
    input stamp_t       thr_stamp_i  [NUM_THREADS],

    // Checked skips to the tracker
    output logic    pass_valid_o,
    output thread_t pass_thread_o,

    // Thread ends from the tracker
    input thread_end_t thread_end_i[END_SLOTS],

    // Error events and counter pulses
    output err_event_t err_o               [2],
    output logic       grant_count_o,
    output logic       auto_release_count_o
);

  `include "adc_assert.svh"

  // Input registers
  logic                          req_hold_q;
  logic                          rel_hold_q;
  logic                          report_lost;
  logic        [ERR_COUNT_W-1:0] reject_count;

  // Check registers
  logic                          req_valid_q;
  sem_req_t                      req_q;
  logic                          rel_valid_q;
  thread_t                       rel_thread_q;
  sem_t                          rel_sem_q;
  sem_op_e                       rel_op_q;
  thread_end_t                   end_q        [END_SLOTS];
  logic                          join_lost;
  logic                          req_held_q;
  logic                          req_held_d;
  logic                          req_stall;

  // A request taken now is checked in the next cycle, behind the one checked now, and either may
  // add an error grant. A request of a thread with held error grants may have to wait in the
  // check register, so nothing is taken while one is checked.
  assign sem_req_ready_o = accept_i && !req_hold_q && !(req_valid_q && req_held_q)
      && ((reject_count + ERR_COUNT_W'(req_valid_q)) < ERR_COUNT_W'(ERR_GRANTS));

  // The release channel closes with it, so that no release or skip falls between the handshake
  // of a waiting request and its final check. A skip in the wait would pass the turn before an
  // ordered request that had it could join its queue.
  assign sem_rel_ready_o = accept_i && !rel_hold_q && !(req_valid_q && req_held_q);

  // A join or log entry that lost its slot gets it back by holding its channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_held_q  <= 1'b0;
      rel_valid_q <= 1'b0;
      end_q       <= '{default: thread_end_t'('0)};
      req_hold_q  <= 1'b0;
      rel_hold_q  <= 1'b0;
    end else begin
      req_valid_q <= (sem_req_valid_i && sem_req_ready_o) || req_stall;
      req_held_q  <= req_held_d;
      rel_valid_q <= sem_rel_valid_i && sem_rel_ready_o;
      end_q       <= thread_end_i;
      req_hold_q  <= join_lost;
      rel_hold_q  <= report_lost;
    end
  end

  // Thread state of the handshake cycle, so that no check starts from an input port
  logic         req_match_in;
  logic         req_match_q;
  logic         req_waited_q;
  logic         req_ended_q;
  logic         req_owned_q;
  logic         req_match;
  logic         req_ended;
  logic         req_turn_q;
  logic         req_passed_q;
  logic         rel_match_in;
  logic         rel_match_q;
  logic         rel_passed_q;

  // Thread state of the message ports
  thread_mask_t req_hot_in;
  logic         req_turn_in;
  logic         req_passed_in;
  thread_mask_t rel_hot_in;
  logic         rel_passed_in;

  adc_sem_lookup u_lookup (
      .req_thread_i (sem_req_data_i.thread),
      .req_stamp_i  (sem_req_data_i.seq[STAMP_W-1:0]),
      .rel_thread_i (sem_rel_data_i.thread),
      .rel_stamp_i  (sem_rel_data_i.seq[STAMP_W-1:0]),
      .thr_running_i(thr_running_i),
      .thr_turn_i   (thr_turn_i),
      .thr_passed_i (thr_passed_i),
      .thr_stamp_i  (thr_stamp_i),
      .req_hot_o    (req_hot_in),
      .req_match_o  (req_match_in),
      .req_turn_o   (req_turn_in),
      .req_passed_o (req_passed_in),
      .rel_hot_o    (rel_hot_in),
      .rel_match_o  (rel_match_in),
      .rel_passed_o (rel_passed_in)
  );

  // The thread and semaphore of a message are also kept one-hot, so that the checks and the
  // per-thread updates read them without a decoder behind the register.
  thread_mask_t                req_hot_q;
  logic         [NUM_SEMS-1:0] req_sem_hot_q;
  thread_mask_t                rel_hot_q;
  logic         [NUM_SEMS-1:0] rel_sem_hot_q;

  // Copies of the port threads for the owner compares, one per half of the semaphores. Each
  // original fed 64 compares and the other thread reads, and its slew lay ahead of the release
  // error slot and the revoke log.
  (* dont_touch = "true" *)
  thread_t                     req_owner_low_q;
  (* dont_touch = "true" *)
  thread_t                     req_owner_high_q;
  (* dont_touch = "true" *)
  thread_t                     rel_owner_low_q;
  (* dont_touch = "true" *)
  thread_t                     rel_owner_high_q;

  // Copies of the request's thread for the read of its held count, which needs the one-hot
  // select of every count bit and had the original's slew ahead of a 256-way read
  (* dont_touch = "true" *)
  thread_mask_t                held_hot_q;
  (* dont_touch = "true" *)
  thread_t                     held_thread_q;

  // A request that waits keeps its place, so a stall in this cycle means the same request in the
  // next one
  always_ff @(posedge clk_i) begin
    req_waited_q <= req_stall;
    req_ended_q  <= req_stall && req_ended;
    if (sem_req_valid_i && sem_req_ready_o) begin
      req_q            <= sem_req_data_i;
      req_owner_low_q  <= sem_req_data_i.thread;
      req_owner_high_q <= sem_req_data_i.thread;
      req_hot_q        <= req_hot_in;
      held_hot_q       <= req_hot_in;
      held_thread_q    <= sem_req_data_i.thread;
      req_sem_hot_q    <= NUM_SEMS'(1) << sem_req_data_i.sem;
      req_match_q      <= req_match_in;
      req_turn_q       <= req_turn_in;
      req_passed_q     <= req_passed_in;
    end else if (req_stall) begin
      req_match_q <= req_match;
    end
    if (sem_rel_valid_i && sem_rel_ready_o) begin
      rel_thread_q     <= sem_rel_data_i.thread;
      rel_owner_low_q  <= sem_rel_data_i.thread;
      rel_owner_high_q <= sem_rel_data_i.thread;
      rel_hot_q        <= rel_hot_in;
      rel_sem_q        <= sem_rel_data_i.sem;
      rel_sem_hot_q    <= NUM_SEMS'(1) << sem_rel_data_i.sem;
      rel_op_q         <= sem_rel_data_i.op;
      rel_match_q      <= rel_match_in;
      rel_passed_q     <= rel_passed_in;
    end
  end

  // Threads whose end applies in this cycle
  thread_mask_t ending;

  always_comb begin
    ending = '0;
    for (int i = 0; i < END_SLOTS; i++) begin
      if (end_q[i].valid) begin
        ending[end_q[i].thread] = 1'b1;
      end
    end
  end

  // Per-thread state, read with the last cycle's outcomes applied, and the semaphore table
  pend_e                       pend              [NUM_THREADS];
  sem_t                        pend_sem          [NUM_THREADS];
  thread_mask_t                pend_parity;
  thread_mask_t                skipped;

  logic         [NUM_SEMS-1:0] owned;
  thread_t                     owner             [   NUM_SEMS];
  logic         [NUM_SEMS-1:0] waiting;
  thread_t                     head              [   NUM_SEMS];
  logic         [NUM_SEMS-1:0] parity_fail;
  logic         [NUM_SEMS-1:0] head_moved;
  thread_mask_t                held;
  thread_mask_t                held_full;
  thread_mask_t                linked;
  sem_t                        link_sem          [NUM_THREADS];

  logic                        pop_try;
  logic                        pop_valid;
  sem_t                        pop_sem;
  logic         [NUM_SEMS-1:0] pop_sem_hot;
  thread_t                     pop_head;
  thread_mask_t                pop_head_sel;
  logic                        pop_own;
  logic                        pop_gated;
  logic                        unlink_go;
  thread_t                     unlink_thread;
  thread_mask_t                unlink_thread_hot;
  logic                        unlink_queued;
  sem_t                        unlink_sem;
  logic         [NUM_SEMS-1:0] unlink_sem_hot;
  logic                        append_valid;
  thread_t                     append_thread;
  sem_t                        append_sem;
  logic         [NUM_SEMS-1:0] append_sem_hot;
  logic                        append_try;
  logic                        append_go;
  logic                        append_to_parity;
  logic         [NUM_SEMS-1:0] free_mask;
  logic                        clear_valid;
  sem_t                        clear_sem;
  logic         [NUM_SEMS-1:0] clear_hot;
  thread_mask_t                cleared;

  adc_sem_table u_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .owned_o            (owned),
      .owner_o            (owner),
      .waiting_o          (waiting),
      .head_o             (head),
      .parity_fail_o      (parity_fail),
      .head_moved_o       (head_moved),
      .linked_o           (linked),
      .link_sem_o         (link_sem),
      .pop_try_i          (pop_try),
      .pop_valid_i        (pop_valid),
      .pop_sem_i          (pop_sem),
      .pop_sem_hot_i      (pop_sem_hot),
      .pop_head_i         (pop_head),
      .pop_head_sel_i     (pop_head_sel),
      .pop_own_i          (pop_own),
      .pop_gated_i        (pop_gated),
      .unlink_valid_i     (unlink_go),
      .unlink_thread_i    (unlink_thread),
      .unlink_thread_hot_i(unlink_thread_hot),
      .unlink_sem_i       (unlink_sem),
      .unlink_sem_hot_i   (unlink_sem_hot),
      .append_valid_i     (append_go),
      .append_try_i       (append_try),
      .append_thread_i    (append_thread),
      .append_sem_i       (append_sem),
      .append_sem_hot_i   (append_sem_hot),
      .free_i             (free_mask),
      .clear_valid_i      (clear_valid),
      .clear_sem_i        (clear_sem),
      .clear_hot_i        (clear_hot),
      .cleared_o          (cleared)
  );

  thread_mask_t ready;
  thread_mask_t queued;
  thread_mask_t owed;
  thread_mask_t pending;
  thread_mask_t appending;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready[t]     = pend[t] == PEND_READY;
      queued[t]    = pend[t] == PEND_QUEUED;
      owed[t]      = pend[t] == PEND_OWED;
      pending[t]   = pend[t] != PEND_NONE;
      appending[t] = append_valid && (append_thread == thread_t'(t));
    end
  end

  // Release and skip check
  thread_t                     rel_thread;
  sem_t                        rel_sem;
  logic                        rel_not_held;
  logic                        rel_stale;
  logic         [NUM_SEMS-1:0] rel_free_hot;
  logic                        skip_go;
  logic                        skip_cancel;
  thread_mask_t                skip_here;
  thread_mask_t                cancel_here;

  assign rel_thread = rel_thread_q;
  assign rel_sem = rel_sem_q;

  adc_sem_release u_release (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (rel_valid_q),
      .match_i      (rel_match_q),
      .passed_i     (rel_passed_q),
      .op_i         (rel_op_q),
      .thread_i     (rel_thread),
      .thread_hot_i (rel_hot_q),
      .sem_hot_i    (rel_sem_hot_q),
      .owner_low_i  (rel_owner_low_q),
      .owner_high_i (rel_owner_high_q),
      .end_i        (end_q),
      .ending_i     (ending),
      .owned_i      (owned),
      .owner_i      (owner),
      .parity_fail_i(parity_fail),
      .pend_i       (pend),
      .skipped_i    (skipped),
      .stale_o      (rel_stale),
      .not_held_o   (rel_not_held),
      .free_hot_o   (rel_free_hot),
      .skip_here_o  (skip_here),
      .cancel_here_o(cancel_here),
      .skip_go_o    (skip_go),
      .skip_cancel_o(skip_cancel)
  );

  // Request check. The thread checks are made per thread and only their OR is global. The
  // semaphore checks are the only global terms of a thread's next state, and they start at the
  // table.
  thread_t                     req_thread;
  sem_t                        req_sem;
  logic                        req_ordered;
  logic                        req_may_join;
  thread_mask_t                req_free;
  logic         [NUM_SEMS-1:0] req_owner_is;
  logic                        req_sem_fail;
  logic                        req_sem_held;
  logic                        req_sem_clear;
  logic                        req_ok;
  logic                        req_to_parity;
  logic                        req_append;
  logic                        req_defer;
  logic                        req_wait;
  logic                        req_reject;
  logic                        req_behind;
  logic                        req_held_add;
  logic                        req_push;
  reject_t                     reject_entry;

  assign req_thread = req_q.thread;
  assign req_sem = req_q.sem;
  assign req_ordered = req_q.mode == SEM_ORDERED;
  assign req_may_join = !req_ordered || req_turn_q;

  // A request that waits for the held error grants of its thread keeps the thread checks of its
  // first check cycle. An end applied in that cycle was due before the handshake, so it rejects
  // the request. One applied later, up to the final check, cancels it as a pending request
  // without a grant. The owner check is registered too, because a release checked with the
  // first check frees the semaphore before the final one.
  assign req_match = req_match_q && (req_waited_q || !ends_now(req_thread, end_q));
  assign req_ended = req_waited_q && (req_ended_q || ends_now(req_thread, end_q));

  // A skip checked in the same cycle counts first. A thread without a pending request but with
  // held error grants takes no request until they have been performed, because they read the
  // thread's semaphore and sequence number.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      req_free[t] = req_valid_q && req_hot_q[t] && req_match_q && !req_ended_q && !ending[t]
          && (pend[t] == PEND_NONE) && !req_held_q && !req_owned_q
          && !(req_ordered && (req_passed_q || skipped[t] || skip_here[t]));
    end
    for (int s = 0; s < NUM_SEMS; s++) begin
      req_owner_is[s] = owned[s]
          && (owner[s] == ((s < NUM_SEMS / 2) ? req_owner_low_q : req_owner_high_q));
    end
  end

  assign req_sem_fail  = (parity_fail & req_sem_hot_q) != '0;
  assign req_sem_held  = (req_owner_is & req_sem_hot_q) != '0;
  assign req_sem_clear = !req_sem_fail && !req_sem_held;

  // Owner check of a waiting request, kept from its first check cycle
  always_ff @(posedge clk_i) begin
    req_owned_q <= req_stall && (req_waited_q ? req_owned_q : (req_sem_held && !req_sem_fail));
  end

  assign req_ok = (req_free != '0) && (req_sem_fail || !req_sem_held);
  assign req_to_parity = (req_free != '0) && req_sem_fail;
  assign req_append = ((req_free & ~linked) != '0) && req_sem_clear && req_may_join;
  assign req_defer = ((req_free & linked) != '0) && req_sem_clear && req_may_join;
  assign req_wait = (req_free != '0) && req_sem_clear && !req_may_join;
  assign req_stall = req_valid_q && req_held_q && ((req_hot_q & pending) == '0);
  assign req_reject = req_valid_q && !req_ok && !req_stall && !(req_match && req_ended);

  // A second request for the semaphore of the pending request is answered after that request.
  // Its error grant is counted for the thread and goes into the buffer only once the count is
  // full.
  assign req_behind = req_match && pending[req_thread] && (pend_sem[req_thread] == req_sem);
  assign req_held_add = req_valid_q && req_behind && !held_full[req_thread];
  assign req_push = req_reject && !req_held_add;

  // Whether the thread of the next request in the check register has held error grants. The
  // count added now is folded in after the thread reads, so that the late add does not reach
  // every thread ahead of a 256-wide OR.
  logic held_in;
  logic held_here;
  logic req_same_in;

  assign held_in     = (held & req_hot_in) != '0;
  assign held_here   = (held & req_hot_q) != '0;
  assign req_same_in = req_thread == sem_req_data_i.thread;

  always_comb begin
    if (sem_req_valid_i && sem_req_ready_o) begin
      req_held_d = held_in || (req_held_add && req_same_in);
    end else begin
      req_held_d = held_here || req_held_add;
    end
  end

`ifndef SYNTHESIS
  thread_mask_t held_next;
  logic         req_held_ref;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      held_next[t] = held[t] || (req_held_add && req_hot_q[t]);
    end
    req_held_ref = ((held_next & ((sem_req_valid_i && sem_req_ready_o) ? req_hot_in : req_hot_q))
        != '0);
  end

  `ADC_ASSERT(HeldFlagSame, req_held_d == req_held_ref)
`endif

  always_comb begin
    reject_entry.behind = req_behind;
    reject_entry.grant.status = req_match ? GNT_ERR_REQUEST : GNT_ERR_THREAD;
    reject_entry.grant.sem = req_sem;
    reject_entry.grant.seq = req_q.seq;
    reject_entry.grant.thread = req_thread;
  end

  // Join of waiting requests whose turn has come, and the append to the table
  thread_mask_t join_here;
  logic         join_fail;

  adc_sem_join u_join (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (ready),
      .linked_i          (linked),
      .pend_sem_i        (pend_sem),
      .ending_i          (ending),
      .cancel_i          (cancel_here),
      .parity_fail_i     (parity_fail),
      .end_i             (end_q),
      .req_append_i      (req_append),
      .req_thread_i      (req_thread),
      .req_sem_i         (req_sem),
      .join_here_o       (join_here),
      .join_fail_o       (join_fail),
      .join_lost_o       (join_lost),
      .append_valid_o    (append_valid),
      .append_thread_o   (append_thread),
      .append_sem_o      (append_sem),
      .append_sem_hot_o  (append_sem_hot),
      .append_try_o      (append_try),
      .append_go_o       (append_go),
      .append_to_parity_o(append_to_parity)
  );

  // Unlink of cancelled nodes
  adc_sem_unlink u_unlink (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .linked_i           (linked),
      .link_sem_i         (link_sem),
      .queued_i           (queued),
      .unlink_queued_i    (unlink_queued),
      .pop_valid_i        (pop_valid),
      .pop_head_i         (pop_head),
      .clear_valid_i      (clear_valid),
      .clear_sem_i        (clear_sem),
      .append_valid_i     (append_valid),
      .append_sem_i       (append_sem),
      .unlink_valid_o     (unlink_go),
      .unlink_thread_o    (unlink_thread),
      .unlink_thread_hot_o(unlink_thread_hot),
      .unlink_sem_o       (unlink_sem),
      .unlink_sem_hot_o   (unlink_sem_hot)
  );

  // Grant stages
  logic    [NUM_SEMS-1:0] revoke_pend;
  logic                   grant_live;
  logic                   owed_live;
  logic                   due_live;
  thread_t                owed_thread;
  logic                   late_own;
  sem_t                   late_sem;
  thread_t                late_thread;
  logic                   seq_fail;

  adc_sem_grant u_grant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .owned_i        (owned),
      .waiting_i      (waiting),
      .head_i         (head),
      .parity_fail_i  (parity_fail),
      .head_moved_i   (head_moved),
      .revoke_pend_i  (revoke_pend),
      .queued_i       (queued),
      .owed_i         (owed),
      .pending_i      (pending),
      .due_i          (held & ~pending),
      .pend_parity_i  (pend_parity),
      .pend_sem_i     (pend_sem),
      .end_i          (end_q),
      .ending_i       (ending),
      .seq_write_i    (req_ok),
      .seq_thread_i   (req_thread),
      .seq_i          (req_q.seq),
      .reject_push_i  (req_push),
      .reject_i       (reject_entry),
      .reject_count_o (reject_count),
      .accept_valid_i (req_ok),
      .accept_thread_i(req_thread),
      .pop_try_o      (pop_try),
      .pop_valid_o    (pop_valid),
      .pop_sem_o      (pop_sem),
      .pop_sem_hot_o  (pop_sem_hot),
      .pop_head_o     (pop_head),
      .pop_head_sel_o (pop_head_sel),
      .pop_own_o      (pop_own),
      .pop_gated_o    (pop_gated),
      .grant_live_o   (grant_live),
      .owed_live_o    (owed_live),
      .owed_thread_o  (owed_thread),
      .due_live_o     (due_live),
      .late_own_o     (late_own),
      .late_sem_o     (late_sem),
      .late_thread_o  (late_thread),
      .seq_fail_o     (seq_fail),
      .sem_gnt_valid_o(sem_gnt_valid_o),
      .sem_gnt_ready_i(sem_gnt_ready_i),
      .sem_gnt_data_o (sem_gnt_data_o),
      .grant_count_o  (grant_count_o)
  );

  // Per-thread state
  adc_sem_state u_state (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ending_i          (ending),
      .turn_i            (thr_turn_i),
      .linked_i          (linked),
      .cleared_i         (cleared),
      .req_free_i        (req_free),
      .req_sem_i         (req_sem),
      .skip_i            (skip_here),
      .cancel_i          (cancel_here),
      .join_here_i       (join_here),
      .grant_live_i      (grant_live),
      .pop_head_sel_i    (pop_head_sel),
      .owed_live_i       (owed_live),
      .owed_thread_i     (owed_thread),
      .append_to_parity_i(append_to_parity),
      .append_thread_i   (append_thread),
      .held_add_i        (req_held_add),
      .held_hot_i        (held_hot_q),
      .held_thread_i     (held_thread_q),
      .held_live_i       (due_live),
      .req_sem_fail_i    (req_sem_fail),
      .req_sem_held_i    (req_sem_held),
      .req_may_join_i    (req_may_join),
      .join_fail_i       (join_fail),
      .req_append_i      (req_append),
      .pend_o            (pend),
      .pend_parity_o     (pend_parity),
      .skipped_o         (skipped),
      .pend_sem_o        (pend_sem),
      .read_hot_i        (unlink_thread_hot),
      .read_queued_o     (unlink_queued),
      .held_o            (held),
      .held_full_o       (held_full)
  );

  // Error events, frees and counts
  err_event_t req_event;
  err_event_t rel_event;

  always_comb begin
    req_event = '0;
    if (req_reject) begin
      req_event = make_event(req_match ? ERR_SEM_REQUEST : ERR_SEM_THREAD, req_thread, req_sem);
    end
    rel_event = '0;
    if (rel_stale) begin
      rel_event = make_event(ERR_SEM_STALE, rel_thread, rel_sem);
    end else if (rel_not_held) begin
      rel_event = make_event(ERR_SEM_REQUEST, rel_thread, rel_sem);
    end else if (skip_cancel) begin
      rel_event = make_event(ERR_SEM_REQUEST, rel_thread, pend_sem[rel_thread]);
    end
  end

  adc_sem_log u_log (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .owned_i             (owned),
      .owner_i             (owner),
      .parity_fail_i       (parity_fail),
      .end_i               (end_q),
      .rel_free_i          (rel_free_hot),
      .late_own_i          (late_own),
      .late_sem_i          (late_sem),
      .late_thread_i       (late_thread),
      .seq_fail_i          (seq_fail),
      .free_o              (free_mask),
      .clear_valid_o       (clear_valid),
      .clear_sem_o         (clear_sem),
      .clear_hot_o         (clear_hot),
      .revoke_pend_o       (revoke_pend),
      .req_event_i         (req_event),
      .rel_event_i         (rel_event),
      .report_lost_o       (report_lost),
      .err_o               (err_o),
      .auto_release_count_o(auto_release_count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_o  <= 1'b0;
      pass_thread_o <= '0;
    end else begin
      pass_valid_o <= skip_go;
      if (skip_go) begin
        pass_thread_o <= rel_thread;
      end
    end
  end

  `ADC_HANDSHAKE(RequestHeld, sem_req_valid_i, sem_req_ready_o, sem_req_data_i)
  `ADC_HANDSHAKE(ReleaseHeld, sem_rel_valid_i, sem_rel_ready_o, sem_rel_data_i)
  `ADC_KNOWN(RequestKnown, sem_req_valid_i && sem_req_ready_o, sem_req_data_i)
  `ADC_KNOWN(ReleaseKnown, sem_rel_valid_i && sem_rel_ready_o, sem_rel_data_i)
  `ADC_NEVER(TakenWithoutAccept, !accept_i && (sem_req_ready_o || sem_rel_ready_o))
  `ADC_ASSERT(OneRequestOutcome, req_ok |-> $onehot
                                 ({req_to_parity, req_append, req_defer, req_wait}))
  `ADC_NEVER(QueuedNotLinked, (queued & ~linked & ~appending) != '0)
  `ADC_ASSERT(RequestHot, req_valid_q |-> (req_hot_q == (NUM_THREADS'(1) << req_thread)))
  `ADC_ASSERT(RequestSemHot, req_valid_q |-> (req_sem_hot_q == (NUM_SEMS'(1) << req_sem)))
  `ADC_ASSERT(ReleaseHot, rel_valid_q |-> (rel_hot_q == (NUM_THREADS'(1) << rel_thread)))
  `ADC_ASSERT(ReleaseSemHot, rel_valid_q |-> (rel_sem_hot_q == (NUM_SEMS'(1) << rel_sem)))
  `ADC_ASSERT(HeldCopies,
              req_valid_q |-> ((held_hot_q == req_hot_q) && (held_thread_q == req_thread)))
  `ADC_ASSERT(RequestOwnerCopies,
              req_valid_q |-> ((req_owner_low_q == req_thread) && (req_owner_high_q == req_thread)))
  `ADC_ASSERT(ReleaseOwnerCopies,
              rel_valid_q |-> ((rel_owner_low_q == rel_thread) && (rel_owner_high_q == rel_thread)))
  `ADC_NEVER(PassTwice, skip_go && (rel_passed_q || skipped[rel_thread]))

  // A request that waits for the held error grants of its thread is never overwritten, and no
  // request is accepted while its thread has some
  `ADC_NEVER(StalledRequestTaken, req_stall && sem_req_ready_o)
  `ADC_NEVER(AcceptedWithHeld, req_ok && held[req_thread])
  `ADC_NEVER(HeldPushedWithRoom, req_push && req_behind && !held_full[req_thread])
  `ADC_ASSERT(HeldCheckFlag, req_valid_q |-> (req_held_q || !held[req_thread]))

  // A request that waited finds its thread without a pending request, so it is never a second
  // request, and one that is dropped adds no held error grant
  `ADC_NEVER(WaitedBehind, req_valid_q && req_waited_q && req_behind)

  // A waiting thread has no pending request, so it gains no semaphore before its final check,
  // and no release or skip is checked during the wait
  `ADC_NEVER(WaitedGainsOwner,
             req_valid_q && req_waited_q && req_sem_held && !req_sem_fail && !req_owned_q)
  `ADC_NEVER(ReleaseDuringWait, req_valid_q && req_waited_q && rel_valid_q)
  `ADC_COVER(RequestWaitsForHeld, req_stall)
  `ADC_COVER(WaitingRequestEnds, req_valid_q && !req_stall && req_match && req_ended)
  `ADC_COVER(WaitingOwnerReleased, req_valid_q && !req_stall && req_owned_q && !req_sem_held)
  `ADC_COVER(HeldPushedFull, req_push && req_behind)
  `ADC_COVER(SkipCancels, skip_cancel)
  `ADC_COVER(FourEnds, end_q[0].valid && end_q[1].valid && end_q[2].valid && end_q[3].valid)
  `ADC_COVER(DeferredJoin, req_defer)

endmodule
